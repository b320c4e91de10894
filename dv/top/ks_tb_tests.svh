// =============================================================================
// ks_tb_tests.svh
// Top-level test scenarios
// =============================================================================
class ks_tb_tests;

  ks_tb_env env;

  function new(ks_tb_env env);
    this.env = env;
  endfunction

  task automatic run(string name);
    case (name)
      "smoke":         smoke();
      "random":        random_packets();
      "random_wide":   random_wide();
      "header_error":  header_error();
      "overflow":      overflow();
      "timeout":       timeout();
      "reset":         reset_traffic();
      "noise":         noise_only();
      "false_trigger": false_trigger();
      "latency":       latency();
      default:         $fatal(1, "unknown test %s", name);
    endcase
    env.show_counters();
    env.report(name);
  endtask

  // ---------------------------------------------------------------------------
  // Smoke: one QPSK packet at each prefix of N = 64
  // ---------------------------------------------------------------------------
  task automatic smoke();
    ks_tb_packet sent[$];
    bit [31:0] value;
    int prefixes[2] = '{8, 16};

    foreach (prefixes[i]) begin
      int prefix = prefixes[i];
      ks_tb_pkt_cfg pkt;
      env.configure(env.new_cfg(64, prefix, 2, 4, 4));
      pkt = env.new_pkt();
      pkt.modulation = MOD_QPSK;
      pkt.nsym       = 3;
      pkt.flags      = 2'b01;
      pkt.cfo_hz     = 50.0e3;
      env.send('{pkt}, '{EXPECT_OK}, 512, 4096, sent);
      env.drain();
      env.expect_counter(COUNT_PACKETS, i + 1, i + 1, "CNT_PACKETS");
    end

    // A locked write while enabled is refused and leaves the value
    env.programmer.apb.write(REG_FRAME, 32'h0, 1'b1);
    env.programmer.apb.read(REG_FRAME, value);
    if (value != ks_tb_programmer::frame_word(env.cfg)) begin
      env.scoreboard.fail($sformatf("FRAME reads 0x%08h after a refused write", value));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random packets at N = 64, Q = 0
  // ---------------------------------------------------------------------------
  task automatic random_packets();
    ks_tb_packet sent[$];
    for (int batch = 0; batch < 3; batch++) begin
      int prefix = env.rng.coin() ? 16 : 8;
      int backoff = env.rng.integer_in(0, prefix / 2);
      int guard = env.rng.integer_in(0, 3);
      int pilots = env.rng.integer_in(4, 64 - 1 - 2 * guard - 48);
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_pkt_cfg pkt;

      env.configure(env.new_cfg(64, prefix, backoff, pilots, guard));
      env.llr_sink.control.ready_probability    = env.rng.range(0.4, 1.0);
      env.status_sink.control.ready_probability = env.rng.range(0.2, 1.0);
      env.source.gap_probability = batch == 1 ? 0.05 : 0.0;

      // DC offset and IQ imbalance in the last setting, removed by the front end
      if (batch == 2) begin
        env.source.rf.iq_gain  = 0.05;
        env.source.rf.iq_phase = 3.0 * PI / 180.0;
        env.source.rf.dc_i     = 17.0;
        env.source.rf.dc_q     = -9.0;
        env.programmer.correct_front_end(env.source.rf);
      end
      for (int p = 0; p < 6; p++) begin
        pkt = env.new_pkt();
        pkt.nsym_limit = 8;
        if (!pkt.randomize() with {q == 0;}) $fatal(1, "packet settings did not randomize");
        pkt.snr_db       = env.rng.range(25.0, 45.0);
        pkt.pn_bandwidth = env.rng.coin() ? 0.0 : env.rng.range(1.0e3, 30.0e3);
        pkt.cfo_hz       = env.rng.range(-200.0e3, 200.0e3);
        pkt.flat         = env.rng.integer_in(0, 3) == 0;
        pkt.decay        = env.rng.range(0.5, 1.0) * pkt.chan_len;
        pkt.gap          = MIN_GAP + 4 * env.rng.integer_in(0, 512);
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end

      // Unsaturated QPSK for the SINR comparison, and a CPE that crosses +-pi
      pkt = env.new_pkt();
      pkt.modulation = MOD_QPSK;
      pkt.nsym       = 8;
      pkt.llr_scale  = 255;
      pkt.snr_db     = 15.0;
      pkt.cfo_hz     = env.rng.range(-200.0e3, 200.0e3);
      list.push_back(pkt);
      outcomes.push_back(EXPECT_OK);
      pkt = env.new_pkt();
      pkt.modulation = MOD_QPSK;
      pkt.nsym       = 8;
      pkt.drift      = (env.rng.coin() ? 0.6 : -0.6) / env.cfg.period();
      pkt.snr_db     = 40.0;
      list.push_back(pkt);
      outcomes.push_back(EXPECT_OK);

      // The status output stalls for a while in the first setting, short
      // enough that the status FIFO never refuses a confirmation
      fork
        env.send(list, outcomes, 512, 4096, sent);
        if (batch == 0) begin
          wait (env.batch.size() == list.size());
          env.wait_position(env.batch[2].air_start);
          env.status_sink.control.stall = 1'b1;
          repeat (1500) @(posedge env.vif.clk);
          env.status_sink.control.stall = 1'b0;
        end
      join
      env.drain();
    end
    env.source.gap_probability = 0.0;
  endtask

  // ---------------------------------------------------------------------------
  // Random packets at N = 128 to 512 with every Q
  // ---------------------------------------------------------------------------
  task automatic random_wide();
    ks_tb_packet sent[$];
    for (int batch = 0; batch < 3; batch++) begin
      int n = 128 << batch;
      int prefix = env.rng.coin() ? n / 4 : n / 8;
      int backoff = env.rng.integer_in(0, prefix / 4);
      int guard = env.rng.integer_in(1, n / 16);
      int pilots = env.rng.integer_in(4, 32);
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];

      env.configure(env.new_cfg(n, prefix, backoff, pilots, guard));
      env.llr_sink.control.ready_probability    = env.rng.range(0.6, 1.0);
      env.status_sink.control.ready_probability = env.rng.range(0.3, 1.0);
      for (int p = 0; p < 4; p++) begin
        ks_tb_pkt_cfg pkt = env.new_pkt();
        pkt.nsym_limit = 6;
        if (!pkt.randomize()) $fatal(1, "packet settings did not randomize");
        pkt.snr_db       = env.rng.range(28.0, 45.0);
        pkt.pn_bandwidth = env.rng.coin() ? 0.0 : env.rng.range(1.0e3, 20.0e3);
        pkt.cfo_hz       = env.rng.range(-300.0e3, 300.0e3);
        pkt.flat         = env.rng.integer_in(0, 3) == 0;
        pkt.decay        = env.rng.range(0.2, 0.5) * pkt.chan_len;
        pkt.gap          = MIN_GAP + 4 * env.rng.integer_in(0, 512);
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Header errors: CRC, zero length, length above max_nsym
  // ---------------------------------------------------------------------------
  task automatic header_error();
    ks_tb_static_cfg cfg = env.new_cfg(64, 16, 2, 6, 2);
    header_fault_e faults[6] = '{HEADER_GOOD, HEADER_BAD_CRC, HEADER_GOOD, HEADER_NSYM_ZERO,
                                 HEADER_NSYM_OVER, HEADER_GOOD};
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];

    cfg.max_nsym = 20;
    env.configure(cfg);
    foreach (faults[f]) begin
      ks_tb_pkt_cfg pkt = env.new_pkt();
      pkt.modulation = MOD_QAM16;
      pkt.nsym       = 4;
      pkt.flags      = f % 4;
      pkt.fault      = faults[f];
      list.push_back(pkt);
      outcomes.push_back(faults[f] == HEADER_GOOD ? EXPECT_OK : EXPECT_HEADER_ERROR);
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    env.expect_counter(COUNT_HEADER_ERRORS, 3, 3, "CNT_HEADER_ERRORS");
    env.expect_counter(COUNT_PACKETS, 6, 6, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Overflow: the output stalls until the store overflows mid-packet
  // ---------------------------------------------------------------------------
  task automatic overflow();
    ks_tb_pkt_cfg list[$];
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg pkt;

    env.configure(env.new_cfg(64, 8, 1, 4, 4));
    pkt = env.new_pkt();
    pkt.modulation = MOD_QPSK;
    pkt.nsym       = 200;
    pkt.flags      = 2'b11;
    list.push_back(pkt);
    pkt = env.new_pkt();
    pkt.modulation = MOD_QPSK;
    pkt.nsym       = 4;
    list.push_back(pkt);

    env.llr_sink.control.stall = 1'b1;
    fork
      env.send(list, '{EXPECT_OVERFLOW, EXPECT_OK}, 512, 4096, sent);
      begin
        // Released once the long packet has ended in the air
        wait (env.batch.size() == 2);
        env.wait_position(env.batch[0].air_start + env.batch[0].samples.size());
        env.llr_sink.control.stall = 1'b0;
      end
    join
    env.drain();
    env.expect_counter(COUNT_OVERFLOWS, 1, 1, "CNT_OVERFLOWS");
  endtask

  // ---------------------------------------------------------------------------
  // Timeout: the output stalls past the limit without an overflow
  // ---------------------------------------------------------------------------
  task automatic timeout();
    ks_tb_static_cfg cfg = env.new_cfg(64, 16, 2, 4, 4);
    ks_tb_pkt_cfg list[$];
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg pkt;
    int stall_cycles = 800;

    // The stall ends long before the second packet arrives
    cfg.timeout = 300;
    env.configure(cfg);
    pkt = env.new_pkt();
    pkt.modulation = MOD_QPSK;
    pkt.nsym       = 20;
    pkt.flags      = 2'b10;
    pkt.gap        = 4 * MIN_GAP;
    list.push_back(pkt);
    pkt = env.new_pkt();
    pkt.modulation = MOD_QPSK;
    pkt.nsym       = 3;
    list.push_back(pkt);

    fork
      env.send(list, '{EXPECT_TIMEOUT, EXPECT_OK}, 512, 4096, sent);
      begin
        // Stall once the first data symbol has started to leave
        wait (env.batch.size() == 2);
        env.wait_position(env.batch[0].air_data_end(1));
        while (env.llr_sink.last_beat_cycle == 0) @(posedge env.vif.clk);
        env.llr_sink.control.stall = 1'b1;
        repeat (stall_cycles) @(posedge env.vif.clk);
        env.llr_sink.control.stall = 1'b0;
      end
    join
    env.drain();
    env.expect_counter(COUNT_TIMEOUTS, 1, 1, "CNT_TIMEOUTS");
  endtask

  // ---------------------------------------------------------------------------
  // Reset under traffic
  // ---------------------------------------------------------------------------
  task automatic reset_traffic();
    ks_tb_static_cfg cfg = env.new_cfg(64, 16, 2, 4, 4);
    ks_tb_pkt_cfg list[$];
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg pkt;
    int counter;

    env.configure(cfg);
    pkt = env.new_pkt();
    pkt.nsym = 3;
    list.push_back(pkt);
    pkt = env.new_pkt();
    pkt.modulation = MOD_QAM16;
    pkt.nsym       = 40;
    list.push_back(pkt);

    fork
      env.send(list, '{EXPECT_OK, EXPECT_NONE}, 512, 256, sent);
      begin
        wait (env.batch.size() == 2);
        env.wait_position(env.batch[1].air_body(env.batch[1].pkt.fp_count() + 10));
        env.reset(20, 1'b0, 1'b1);
      end
    join

    // Registers are back at reset: program again and receive
    env.programmer.read_counter(COUNT_PACKETS, counter);
    if (counter != 0) env.scoreboard.fail($sformatf("CNT_PACKETS reads %0d after reset", counter));
    env.configure(cfg);
    pkt = env.new_pkt();
    pkt.nsym  = 4;
    pkt.flags = 2'b11;
    env.send('{pkt}, '{EXPECT_OK}, 512, 4096, sent);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Noise only: no record, no beat
  // ---------------------------------------------------------------------------
  task automatic noise_only();
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg none[$];
    expect_e outcomes[$];
    env.configure(env.new_cfg(64, 16, 2, 4, 4));
    env.send(none, outcomes, 0, 160000, sent);
    env.drain(2000);
    if (env.scoreboard.records != 0) begin
      env.scoreboard.fail($sformatf("%0d records from noise", env.scoreboard.records));
    end
    env.expect_counter(COUNT_PACKETS, 0, 0, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // False triggers just before real packets
  // ---------------------------------------------------------------------------
  task automatic false_trigger();
    ks_tb_channel channel = new(env.rng, env.noise_rms);
    ks_tb_packet packet[2];
    int offset;

    env.configure(env.new_cfg(64, 16, 2, 4, 4));

    // Burst, search window runs out in noise, packet; then burst, 20 dB step to a packet
    channel.append_silence(1024);
    channel.append_false_trigger(600, 10.0);
    channel.append_silence(3000);
    for (int p = 0; p < 2; p++) begin
      ks_tb_pkt_cfg pkt = env.new_pkt();
      pkt.modulation = MOD_QAM16;
      pkt.nsym       = 4;
      pkt.flags      = p + 1;
      pkt.snr_db     = 30.0;
      pkt.cfo_hz     = 80.0e3;
      packet[p] = env.tx.build(pkt);
      if (p == 1) begin
        channel.append_false_trigger(600, 10.0);
        channel.append_silence(300);
      end
      channel.append_packet(packet[p]);
      channel.append_silence(MIN_GAP + 2048);
    end
    channel.finish();
    env.packets = env.tx.count;

    env.programmer.write_packet(packet[0].pkt);
    offset = env.source.load(channel);
    foreach (packet[p]) begin
      packet[p].air_start   += offset;
      packet[p].air_fp_body += offset;
      env.scoreboard.add(packet[p], EXPECT_OK);
    end
    while (!env.source.stream_done()) @(posedge env.vif.clk);
    env.drain();
    env.expect_counter(COUNT_FALSE_ALARMS, 2, 65535, "CNT_FALSE_ALARMS");
    env.expect_counter(COUNT_PACKETS, 2, 2, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Latency of every data symbol at N = 512, C = 64
  // ---------------------------------------------------------------------------
  task automatic latency();
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    int target = BUILD_LATENCY[env.buffered];
    int worst = 0;
    int best = 1 << 30;
    int over = 0;

    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    for (int p = 0; p < 2; p++) begin
      ks_tb_pkt_cfg pkt = env.new_pkt();
      pkt.modulation = MOD_QAM64;
      pkt.q          = 2;
      pkt.chan_len   = 48;
      pkt.nsym       = 24;
      pkt.flat       = 1'b0;
      pkt.decay      = 6.0;
      pkt.snr_db     = 40.0;
      list.push_back(pkt);
      outcomes.push_back(EXPECT_OK);
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();

    foreach (env.scoreboard.latency[i]) begin
      int value = env.scoreboard.latency[i];
      $display("latency %s: %0d cycles%s", env.scoreboard.latency_text[i], value,
               value > target ? " (over the target)" : "");
      if (value > worst) worst = value;
      if (value < best) best = value;
      if (value > target) over++;
    end
    $display("latency %s build: worst %0d cycles, best %0d, %0d of %0d symbols over %0d",
             env.buffered ? "buffered" : "no-buffer", worst, best, over,
             env.scoreboard.latency.size(), target);
    if (env.scoreboard.latency.size() == 0) env.scoreboard.fail("no latency measured");
    if (over > 0) env.scoreboard.fail($sformatf("%0d symbols over %0d cycles", over, target));
  endtask

endclass
