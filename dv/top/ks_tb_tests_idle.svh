// =============================================================================
// ks_tb_tests_idle.svh
// Idle listening and clock-gate transparency tests
// =============================================================================

localparam int  SYNC_ENERGY_GATE = 'h1_0000;
localparam int  IRQ_ALL          = 'h1FF;

// Idle of the listening test, in samples (24,000 cycles), and the wake margin
// of its packet over ENERGY_THRESH
localparam int  LISTEN_IDLE      = 96000;
localparam real WAKE_MARGIN_DB   = 4.0;

// Noise before each copy of the listening packet that is copied with it, so
// that the energy detector sees the same history
localparam int  COPY_LEAD        = 2048;

// Idle in which reception is disabled and enabled again
localparam int  REENABLE_IDLE    = 16384;

// First data symbol after the level step of the transparency test, 3,200
// samples after the header at N = 64
localparam int  STEP_SYMBOL      = 40;

class ks_tb_idle_tests extends ks_tb_tests;

  int expected_ok;

  function new(ks_tb_env env);
    super.new(env);
    expected_ok = 0;
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_idle(string name, output bit known);
    known = 1'b1;
    case (name)
      "gating_transparent": gating_transparent();
      "idle_listen":        idle_listen();
      default:              known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function void set_gate(bit on);
    if (on) env.programmer.sync_search |= SYNC_ENERGY_GATE;
    else env.programmer.sync_search &= ~SYNC_ENERGY_GATE;
  endfunction

  // Appends a packet and the noise after it
  function ks_tb_packet place(ks_tb_channel channel, ks_tb_pkt_cfg pkt, expect_e outcome,
                              ref ks_tb_packet sent[$], ref expect_e outcomes[$]);
    ks_tb_packet packet = env.tx.build(pkt);
    channel.append_packet(packet);
    channel.append_silence(pkt.gap);
    sent.push_back(packet);
    outcomes.push_back(outcome);
    if (outcome == EXPECT_OK) expected_ok++;
    return packet;
  endfunction

  task automatic play_channel(ks_tb_channel channel, ks_tb_packet sent[$], expect_e outcomes[$]);
    channel.finish();
    env.packets = env.tx.count;
    env.play(channel, sent, outcomes);
  endtask

  // Echo channels keep the received power at the SNR, where a drawn
  // Rayleigh channel can fade it by several dB
  function ks_tb_pkt_cfg drawn_packet(int modulation, int nsym, real snr_db = 40.0);
    int window = env.cfg.prefix - env.cfg.backoff;
    int length = env.cfg.n > 64 ? env.rng.integer_in(EARLY_LAGS + 1, window) :
        env.rng.integer_in(1, window);
    ks_tb_pkt_cfg pkt = echo_packet(modulation, 2 * env.rng.integer_in(0, 2), length, nsym,
                                    SCENARIO_NONE);
    pkt.snr_db = snr_db;
    return pkt;
  endfunction

  // Signal level step from one air index to another, before the noise is added
  function void step_level(ks_tb_channel channel, int first, int last, real step_db);
    real gain = from_db20(step_db);
    for (int i = first; i < last && i < channel.air.size(); i++) begin
      channel.air[i] = cscale(channel.air[i], gain);
    end
  endfunction

  // Every register, counter and table word, an unaligned and an unmapped
  // address, and the interrupt flags cleared
  task automatic read_all();
    int registers[] = '{REG_CTRL, REG_STATUS, REG_BUILD, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                        REG_FRAME, REG_TIMEOUT, REG_PACKET, REG_SYNC_ENERGY, REG_SYNC_DETECT,
                        REG_SYNC_SEARCH, REG_FE_DC, REG_FE_IQ, REG_FE_GAIN, REG_FE_LOOP,
                        REG_FE_DC_LOOP, REG_FE_IQ_LOOP, REG_FE_AGC_LEVEL, REG_FE_AGC_STEP,
                        REG_FE_AGC_SETTLE, REG_FE_DC_EST, REG_FE_IQ_EST, REG_FE_AGC_EST};
    bit [31:0] value;

    foreach (registers[r]) env.apb.read(registers[r], value);
    for (int c = 0; c < 9; c++) env.apb.read(REG_COUNTERS + 4 * c, value);
    for (int a = 0; a < NMAX / 4; a++) env.apb.read(TABLE_OCC + 4 * a, value);
    for (int a = 0; a < NMAX / 16; a++) env.apb.read(TABLE_FP + 4 * a, value);
    for (int a = 0; a < PILOT_MAX; a++) env.apb.read(TABLE_PILOT + 4 * a, value);
    for (int a = 0; a < SYNC_REF_LEN / 16; a++) env.apb.read(TABLE_SYNC_REF + 4 * a, value);
    env.apb.read(REG_BUILD + 2, value, 1'b1);
    env.apb.read('h000C, value, 1'b1);
    env.apb.write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  // Locked writes while enabled are refused and leave the values
  task automatic refused_writes();
    bit [31:0] kept;
    bit [31:0] readback;
    env.apb.read(TABLE_PILOT, kept);
    env.apb.write(TABLE_PILOT, ~kept, 1'b1);
    env.apb.read(TABLE_PILOT, readback);
    if (readback != kept) begin
      env.scoreboard.fail($sformatf("PILOT_TABLE word 0 reads 0x%08h after a refused write of 0x%08h",
                                    readback, ~kept));
    end
    env.apb.write(TABLE_OCC + 4, 32'h0, 1'b1);
    env.apb.write(REG_FRAME, 32'h0, 1'b1);
    env.apb.read(REG_FRAME, readback);
    if (readback != ks_tb_programmer::frame_word(env.cfg)) begin
      env.scoreboard.fail($sformatf("FRAME reads 0x%08h after a refused write", readback));
    end
  endtask

  task automatic configure_gated(ks_tb_static_cfg cfg);
    set_gate(1'b1);
    env.configure(cfg);
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL);
  endtask

  // ---------------------------------------------------------------------------
  // Two builds, one with test_mode high, run side by side
  // ---------------------------------------------------------------------------
  // The bench compares the outputs of the two every cycle. Here the design
  // is taken through idle listening, packets at both ends of N, a false
  // alarm, a level step, register and table traffic, a gate change and a
  // reset, with random backpressure on both output streams.
  task automatic gating_transparent();
    ks_tb_static_cfg cfg64 = env.new_cfg(64, 16, 2, 4, 4);
    ks_tb_static_cfg cfg512 = env.new_cfg(512, 64, 8, 16, 16);
    ks_tb_channel channel;
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg none[$];
    ks_tb_pkt_cfg list[$];
    ks_tb_pkt_cfg pkt;
    ks_tb_packet stepped;
    expect_e outcomes[$];
    int lost = env.source.lost;
    int counter;

    env.llr_sink.control.ready_probability    = env.rng.range(0.5, 1.0);
    env.status_sink.control.ready_probability = env.rng.range(0.3, 1.0);
    $display("[%0d] ready probability %0.2f for LLRs, %0.2f for records", env.vif.cycle,
             env.llr_sink.control.ready_probability, env.status_sink.control.ready_probability);

    // Configuration and idle listening at N = 64
    configure_gated(cfg64);
    read_all();
    env.send(none, outcomes, 0, 24000, sent);
    env.drain(2000);
    if (env.scoreboard.records != 0) begin
      env.scoreboard.fail($sformatf("%0d records from idle noise", env.scoreboard.records));
    end

    // Training burst over the wake level with no confirming symbol, QPSK
    // and 64-QAM at the minimum gap, then 16-QAM with a 10 dB level step
    // from data symbol STEP_SYMBOL on. The step comes long after the header
    // has passed, because a step while it is pending truncates the packet.
    channel = new(env.rng, env.noise_rms);
    sent.delete();
    outcomes.delete();
    channel.append_silence(1024);
    channel.append_false_trigger(600, 30.0);
    channel.append_silence(3000);
    void'(place(channel, drawn_packet(MOD_QPSK, 3), EXPECT_OK, sent, outcomes));
    void'(place(channel, drawn_packet(MOD_QAM64, 4), EXPECT_OK, sent, outcomes));
    pkt = drawn_packet(MOD_QAM16, STEP_SYMBOL + 7, 30.0);
    pkt.gap = MIN_GAP + 1024;
    stepped = place(channel, pkt, EXPECT_OK, sent, outcomes);
    step_level(channel, stepped.air_body(pkt.fp_count() + STEP_SYMBOL) - env.cfg.prefix,
               stepped.air_start + stepped.samples.size() + stepped.taps.size(), 10.0);
    channel.append_silence(4096);
    play_channel(channel, sent, outcomes);
    env.drain();
    env.expect_counter(COUNT_FALSE_ALARMS, 1, 65535, "CNT_FALSE_ALARMS");
    read_all();
    refused_writes();

    // Disabled, tables rewritten for N = 512, QPSK and 64-QAM at the
    // minimum gap with gaps in the input
    configure_gated(cfg512);
    read_all();
    env.source.gap_probability = 0.03;
    list.delete();
    outcomes.delete();
    list.push_back(drawn_packet(MOD_QPSK, 2));
    list.push_back(drawn_packet(MOD_QAM64, 2));
    foreach (list[p]) begin
      outcomes.push_back(EXPECT_OK);
      expected_ok++;
    end
    env.send(list, outcomes, 2048, 4096, sent);
    env.drain();
    env.source.gap_probability = 0.0;
    read_all();
    refused_writes();

    // One packet with the energy gate clear
    set_gate(1'b0);
    env.apb.write(REG_SYNC_SEARCH, env.programmer.sync_search);
    pkt = drawn_packet(MOD_QAM16, 2);
    expected_ok++;
    env.send('{pkt}, '{EXPECT_OK}, 2048, 4096, sent);
    env.drain();
    set_gate(1'b1);
    env.apb.write(REG_SYNC_SEARCH, env.programmer.sync_search);
    read_all();
    env.programmer.read_counter(COUNT_PACKETS, counter);
    if (counter != expected_ok) begin
      env.scoreboard.fail($sformatf("CNT_PACKETS reads %0d before the reset, %0d packets sent",
                                    counter, expected_ok));
    end

    // Reset in the middle of a long packet, then the N = 64 setting again
    list.delete();
    list.push_back(drawn_packet(MOD_QPSK, 2));
    list.push_back(drawn_packet(MOD_QAM16, 40));
    expected_ok++;
    fork
      env.send(list, '{EXPECT_OK, EXPECT_NONE}, 2048, 256, sent);
      begin
        wait (env.batch.size() == 2);
        env.wait_position(env.batch[1].air_body(env.batch[1].pkt.fp_count() + 6));
        env.reset(20, 1'b0, 1'b1);
      end
    join
    configure_gated(cfg64);
    read_all();
    lost = env.source.lost;
    list.delete();
    outcomes.delete();
    list.push_back(drawn_packet(MOD_QAM64, 3));
    list.push_back(drawn_packet(MOD_QPSK, 2));
    foreach (list[p]) begin
      outcomes.push_back(EXPECT_OK);
      expected_ok++;
    end
    env.send(list, outcomes, 8192, 4096, sent);
    env.drain();
    read_all();

    // Both instances were receiving, not only agreeing
    if (env.scoreboard.packets_ok != expected_ok) begin
      env.scoreboard.fail($sformatf("%0d of %0d packets ok", env.scoreboard.packets_ok,
                                    expected_ok));
    end
    if (env.source.lost != lost) begin
      env.scoreboard.fail($sformatf("%0d samples offered while s_axis_tready was low",
                                    env.source.lost - lost));
    end
  endtask

  // ---------------------------------------------------------------------------
  // A packet after long idle listening against the same packet after a short one
  // ---------------------------------------------------------------------------
  // The energy gate is set and the packet's training lies WAKE_MARGIN_DB over
  // ENERGY_THRESH. The packet and COPY_LEAD samples of noise before it are
  // copied twice, so every copy meets the same input: once after a short
  // idle, and once after reception was disabled and enabled again. The
  // shifts are multiples of 256 samples, which keeps every block boundary.
  task automatic idle_listen();
    ks_tb_static_cfg cfg = env.new_cfg(64, 16, 2, 4, 4);
    real wake = real'(env.programmer.sync_energy[15:0]);
    ks_tb_channel channel = new(env.rng, env.noise_rms);
    ks_tb_pkt_cfg pkt;
    ks_tb_packet original;
    ks_tb_packet copies[3];
    ks_tb_packet sent[$];
    expect_e outcomes[$];
    string names[3] = '{"after the long idle", "after a short idle",
                        "after the disable and enable"};
    ks_tb_expected entries[3];
    int span;
    int shift;
    int lost = env.source.lost;
    int disables;
    bit reenabled = 1'b0;

    configure_gated(cfg);
    pkt = env.new_pkt();
    pkt.modulation = MOD_QAM16;
    pkt.nsym       = 4;
    pkt.flags      = 2'b10;
    pkt.chan_len   = 4;
    pkt.flat       = 1'b0;
    pkt.echo       = 1'b1;
    pkt.echo_db    = -6.0;
    pkt.snr_db     = db10(wake / (env.noise_rms * env.noise_rms)) + WAKE_MARGIN_DB;
    pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
    $display("[%0d] wake level %0.0f LSB^2, noise %0.1f dB under it, packet %0.1f dB over it",
             env.vif.cycle, wake, db10(wake / (env.noise_rms * env.noise_rms)), WAKE_MARGIN_DB);

    // Long idle, the packet, then room for the two copies
    channel.append_silence(LISTEN_IDLE);
    original = env.tx.build(pkt);
    channel.append_packet(original);
    span = original.samples.size() + original.taps.size() - 1;
    shift = ((COPY_LEAD + span + MIN_GAP + 255) / 256) * 256;
    channel.append_silence(LISTEN_IDLE + shift - channel.length());
    channel.append_silence(shift);
    channel.append_silence(REENABLE_IDLE);
    channel.append_silence(shift + 4096);
    channel.finish();
    env.packets = env.tx.count;

    for (int c = 0; c < 3; c++) begin
      int offset = c == 0 ? 0 : c * shift + (c == 2 ? REENABLE_IDLE : 0);
      if (c > 0) begin
        for (int i = -COPY_LEAD; i < span + 256; i++) begin
          channel.air[original.air_start + offset + i] = channel.air[original.air_start + i];
        end
      end
      copies[c] = new original;
      copies[c].air_start   = original.air_start + offset;
      copies[c].air_fp_body = original.air_fp_body + offset;
      sent.push_back(copies[c]);
      outcomes.push_back(EXPECT_OK);
    end

    fork
      env.play(channel, sent, outcomes);
      begin
        wait (env.batch.size() == 3);
        env.wait_position(env.batch[1].air_start + span + MIN_GAP);
        env.programmer.read_counter(COUNT_DISABLES, disables);
        env.programmer.enable(1'b0);
        env.programmer.wait_idle();
        env.programmer.enable(1'b1);
        $display("[%0d] reception disabled and enabled again at air %0d, %0d samples before the last copy",
                 env.vif.cycle, env.source.position, env.batch[2].air_start - env.source.position);
        reenabled = env.source.position + COPY_LEAD < env.batch[2].air_start;
      end
    join
    env.drain();

    // Every copy ok and checked against the reference by the scoreboard
    if (!reenabled) env.scoreboard.fail("reception enabled again too late for the last copy");
    if (env.scoreboard.records != 3) begin
      env.scoreboard.fail($sformatf("%0d records, expected 3", env.scoreboard.records));
    end
    if (env.scoreboard.packets_ok != 3) begin
      env.scoreboard.fail($sformatf("%0d of 3 packets ok", env.scoreboard.packets_ok));
    end
    env.expect_counter(COUNT_FALSE_ALARMS, 0, 0, "CNT_FALSE_ALARMS");
    env.expect_counter(COUNT_DISABLES, disables, disables, "CNT_DISABLES");
    if (env.source.lost != lost) begin
      env.scoreboard.fail($sformatf("%0d samples offered while s_axis_tready was low",
                                    env.source.lost - lost));
    end

    // The copies against each other
    foreach (copies[c]) begin
      foreach (env.scoreboard.expected[e]) begin
        if (env.scoreboard.expected[e].packet == copies[c]) entries[c] = env.scoreboard.expected[e];
      end
    end
    for (int c = 1; c < 3; c++) compare_copies(entries[0], entries[c], names[0], names[c]);
  endtask

  // Record fields and LLRs of two receptions of the same input, printed.
  // Both were checked against the reference, and their LLR counts must agree.
  function void compare_copies(ks_tb_expected first, ks_tb_expected second, string first_name,
                               string second_name);
    status_t a;
    status_t b;
    int differing = 0;
    int worst = 0;
    int count;

    if (first == null || second == null || !first.have_record || !second.have_record) begin
      env.scoreboard.fail($sformatf("no record to compare %s with %s", first_name, second_name));
      return;
    end
    a = first.item.record;
    b = second.item.record;
    $display("record %s: timing %0d, CFO %0d, gain %0d, SNR %0.2f dB, EVM %0.4g", first_name,
             int'(a.timing) - (first.packet.air_fp_body - env.source.reset_base), a.cfo, a.gain,
             $signed(a.snr) / 256.0, a.evm / 65536.0);
    $display("record %s: timing %0d, CFO %0d, gain %0d, SNR %0.2f dB, EVM %0.4g", second_name,
             int'(b.timing) - (second.packet.air_fp_body - env.source.reset_base), b.cfo, b.gain,
             $signed(b.snr) / 256.0, b.evm / 65536.0);
    if (first.beats.size() != second.beats.size()) begin
      env.scoreboard.fail($sformatf("%0d LLR beats %s, %0d %s", first.beats.size(), first_name,
                                    second.beats.size(), second_name));
      return;
    end
    count = first.beats.size() * LLRS_PER_BEAT;
    foreach (first.beats[i]) begin
      for (int l = 0; l < LLRS_PER_BEAT; l++) begin
        int difference = llr_of(first.beats[i].data, l) - llr_of(second.beats[i].data, l);
        if (difference < 0) difference = -difference;
        if (difference != 0) differing++;
        if (difference > worst) worst = difference;
      end
    end
    $display("LLRs %s against %s: %0d of %0d differ, by at most %0d", second_name, first_name,
             differing, count, worst);
  endfunction

endclass
