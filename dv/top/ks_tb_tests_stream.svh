// =============================================================================
// ks_tb_tests_stream.svh
// Short bursts, input pauses and late disables
// =============================================================================

// Short burst, then noise, then the packet
localparam int  SHORT_BURST_LOW       = 260;
localparam int  SHORT_BURST_HIGH      = 340;
localparam int  SHORT_NOISE_LOW       = 5;
localparam int  SHORT_NOISE_HIGH      = 32;
localparam int  SHORT_BURST_PACKETS   = 5;
localparam real SHORT_BURST_CFO       = 20.0e3;

// Input pauses: cycles of each pause and of the runs between them
localparam int  PAUSE_LONGEST         = 40;
localparam int  PAUSE_RUN_LONGEST     = 64;
localparam int  PAUSE_ROUNDS          = 3;
localparam int  PAUSE_PACKETS         = 4;
localparam int  PAUSE_GAP_LONGEST     = 5000;
localparam int  PAUSE_LEAD            = 8192;
localparam real PAUSE_CFO_MAX         = 0.01;

// What a pause may change: nothing, with the front-end loops off
localparam real PAUSE_CFO_SLACK       = 0.0;
localparam int  PAUSE_LLR_SLACK       = 0;

// Disables after the last beat, in cycles
localparam int  LATE_DISABLE_DELAYS[5] = '{5, 60, 120, 185, 240};
localparam int  LATE_NSYM              = 6;
localparam int  LATE_DISABLED_CYCLES   = 600;

class ks_tb_stream_tests extends ks_tb_sync_tests;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_stream(string name, output bit known);
    known = 1'b1;
    watch_records();
    case (name)
      "burst_cfo":          burst_cfo();
      "pause_exact":        pause_exact();
      "disable_after_last": disable_after_last();
      default:              known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Packet right behind a short burst
  // ---------------------------------------------------------------------------
  // A burst of one random 16-sample pattern at the packet's power, 5 to 32
  // samples of noise, then the packet, at N = 64, 128 and 256 on flat
  // channels at 35 dB. The burst and the training can form one plateau, and
  // the packet must still take its own CFO and be received.
  task automatic burst_cfo();
    int sizes[3] = '{64, 128, 256};
    real noise_power = env.noise_rms * env.noise_rms;
    int total = 0;

    env.programmer.sync_energy = {CLOSE_STEP_THRESH, 16'(round_int(4.0 * noise_power))};
    env.programmer.sync_detect = {CLOSE_XCORR_THRESH, CLOSE_AUTO_THRESH};
    env.programmer.sync_search = CLOSE_SEARCH;

    foreach (sizes[s]) begin
      int n = sizes[s];
      int prefix = env.rng.coin() ? n / 4 : n / 8;
      int backoff = env.rng.integer_in(0, prefix / 4);
      int guard = n == 64 ? env.rng.integer_in(0, 2) : env.rng.integer_in(1, n / 16);
      int pilots = n == 64 ? env.rng.integer_in(4, 15 - 2 * guard) : env.rng.integer_in(4, 32);
      ks_tb_channel channel = new(env.rng, env.noise_rms);
      ks_tb_packet sent[$];
      expect_e outcomes[$];
      string notes[$];

      env.configure(env.new_cfg(n, prefix, backoff, pilots, guard));
      channel.append_silence(1024);
      for (int p = 0; p < SHORT_BURST_PACKETS; p++) begin
        cplx_t pattern[] = new[PATTERN_LENGTH];
        int length = env.rng.integer_in(SHORT_BURST_LOW, SHORT_BURST_HIGH);
        int noise = env.rng.integer_in(SHORT_NOISE_LOW, SHORT_NOISE_HIGH);
        ks_tb_pkt_cfg pkt = env.new_pkt();
        ks_tb_packet packet;

        foreach (pattern[i]) pattern[i] = env.rng.cgauss(1.0);
        pkt.modulation = env.rng.integer_in(MOD_BPSK, MOD_QAM64);
        pkt.q          = 0;
        pkt.chan_len   = prefix - backoff;
        pkt.nsym       = env.rng.integer_in(1, 4);
        pkt.flags      = env.rng.integer_in(0, 3);
        pkt.snr_db     = 35.0;
        pkt.cfo_hz     = p == SHORT_BURST_PACKETS - 1 ?
            env.rng.range(-SHORT_BURST_CFO, SHORT_BURST_CFO) : 0.0;
        pkt.scenario   = SCENARIO_BURST_BEFORE;
        packet = env.tx.build(pkt);

        channel.append_pattern_burst(length, pkt.snr_db, pattern);
        channel.append_silence(noise);
        channel.append_packet(packet);
        channel.append_silence(MIN_GAP);
        sent.push_back(packet);
        outcomes.push_back(EXPECT_OK);
        notes.push_back($sformatf("burst %0d, noise %0d", length, noise));
      end
      channel.append_silence(4096);
      channel.finish();
      env.packets = env.tx.count;
      env.play(channel, sent, outcomes);
      env.drain();
      check_starts(sent, $sformatf("N=%0d C=%0d", n, prefix), notes);
      show_cfo(sent, notes);
      foreach (sent[p]) check_decisions(sent[p]);
      total += sent.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_DROPS, 0, 0, "CNT_DROPS");
  endtask

  function void show_cfo(ks_tb_packet sent[$], string notes[$]);
    foreach (sent[p]) begin
      ks_tb_expected entry = entry_of(sent[p]);
      real error;
      if (entry == null || !entry.have_record) continue;
      error = real'(entry.item.record.cfo) / 4294967296.0 - sent[p].pkt.cfo_hz / SAMPLE_RATE;
      $display("  packet %0d, %s: outcome %0d, CFO error %0.3g cycles per sample, bound %0.3g",
               sent[p].id, notes[p], entry.item.record.outcome, error,
               CFO_TOLERANCE / sent[p].cfg.n);
    end
  endfunction

  // The reference takes the record's CFO, so a wrong CFO word shows in the
  // hard decisions instead. At 35 dB on a flat channel up to 64-QAM no
  // nonzero LLR may have the sign opposite to its coded bit.
  function void check_decisions(ks_tb_packet packet);
    ks_tb_expected entry = entry_of(packet);
    int per_symbol = packet.cfg.data_count() * packet.pkt.bits();
    int wrong = 0;
    int first_symbol = 0;
    int first_bit = 0;
    int first_llr = 0;

    if (entry == null || !entry.finished || entry.item.record.outcome != OUT_OK) return;
    for (int i = 1; i <= entry.item.record.delivered; i++) begin
      for (int c = 0; c < per_symbol; c++) begin
        llr_beat_t beat = entry.beats[(i - 1) * packet.beats_per_symbol() + c / LLRS_PER_BEAT];
        int llr = llr_of(beat.data, c % LLRS_PER_BEAT);
        if (llr != 0 && (llr > 0) != (packet.coded[i-1][c] == 1)) begin
          if (wrong == 0) begin
            first_symbol = i;
            first_bit    = c;
            first_llr    = llr;
          end
          wrong++;
        end
      end
    end
    if (wrong > 0) begin
      env.scoreboard.fail($sformatf(
          "%s: %0d data LLRs against their coded bits, the first symbol %0d bit %0d LLR %0d",
          packet.describe(), wrong, first_symbol, first_bit, first_llr));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // The same samples with and without input pauses
  // ---------------------------------------------------------------------------
  // N = 64, C = 16, b = 5, 4 pilots, 30 dB, two- and three-tap channels, CFO
  // up to 0.01 cycles per sample, four packets 3,072 to 5,000 samples apart,
  // loops off. Each round is received twice from a reset, once with
  // s_axis_tvalid always high and once with pauses of 1 to 40 cycles, and
  // every record and beat of the two passes is compared.
  task automatic pause_exact();
    ks_tb_static_cfg cfg = env.new_cfg(64, 16, 5, 4, 2);
    int differing = 0;

    env.configure(cfg);
    for (int round = 0; round < PAUSE_ROUNDS; round++) begin
      ks_tb_pkt_cfg list[$];
      ks_tb_packet sent[$];
      ks_tb_channel channel;
      ks_tb_expected steady[$];
      ks_tb_expected paused[$];
      int steady_base;
      int paused_base;
      longint unsigned pause_seed = env.rng.next64();

      for (int p = 0; p < PAUSE_PACKETS; p++) list.push_back(pause_packet(p == 1));
      channel = env.compose(list, PAUSE_LEAD, 4096, sent);

      pause_pass(cfg, channel, sent, 0, steady, steady_base);
      pause_pass(cfg, channel, sent, pause_seed, paused, paused_base);
      if (steady_base != paused_base) begin
        env.scoreboard.fail($sformatf("round %0d: reset released %0d samples into the stream, then %0d",
                                      round, steady_base, paused_base));
      end
      foreach (sent[p]) begin
        if (!same_reception(sent[p], steady[p], paused[p])) differing++;
      end
    end
    $display("input pauses: %0d of %0d packets differ", differing, PAUSE_ROUNDS * PAUSE_PACKETS);
  endtask

  function ks_tb_pkt_cfg pause_packet(bit dense);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    pkt.modulation = dense ? MOD_QAM256 : env.rng.integer_in(MOD_BPSK, MOD_QAM64);
    pkt.q          = dense ? 2 : 2 * env.rng.integer_in(0, 2);
    pkt.two_fp     = dense ? 1'b1 : env.rng.coin();
    pkt.chan_len   = env.cfg.prefix - env.cfg.backoff;
    pkt.nsym       = env.rng.integer_in(1, 4);
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.snr_db     = 30.0;
    pkt.cfo_hz     = env.rng.range(-PAUSE_CFO_MAX, PAUSE_CFO_MAX) * SAMPLE_RATE;
    pkt.flat       = 1'b0;
    pkt.span       = env.rng.integer_in(2, 3);
    pkt.decay      = env.rng.range(0.5, 2.0);
    pkt.gap        = env.rng.integer_in(MIN_GAP, PAUSE_GAP_LONGEST);
    return pkt;
  endfunction

  // One pass over the stream from a reset. The stream is loaded before the
  // reset, so both passes see the same samples from the first one accepted,
  // and the receiver is enabled on the same sample. Pauses start only after
  // that. A pause seed of zero sends without pauses.
  task automatic pause_pass(ks_tb_static_cfg cfg, ks_tb_channel channel, ks_tb_packet sent[$],
                            longint unsigned pause_seed, output ks_tb_expected entries[$],
                            output int base);
    ks_tb_packet copies[$];
    int offset;

    entries.delete();
    @(negedge env.vif.clk);
    offset = env.source.load(channel);
    env.reset(16);
    env.configure(cfg);
    base = env.source.reset_base - offset;
    env.programmer.write_packet(sent[0].pkt);

    foreach (sent[p]) begin
      ks_tb_packet copy = new sent[p];
      copy.air_start   += offset;
      copy.air_fp_body += offset;
      env.scoreboard.add(copy, EXPECT_OK);
      entries.push_back(env.scoreboard.expected[$]);
      copies.push_back(copy);
      $display("[%0d] %s pass: %s at air %0d", env.vif.cycle,
               pause_seed == 0 ? "steady" : "paused", copy.describe(), copy.air_start);
    end

    fork
      begin
        for (int p = 1; p < copies.size(); p++) begin
          env.wait_position(copies[p-1].air_start + copies[p-1].samples.size());
          env.programmer.write_packet(copies[p].pkt);
        end
        while (!env.source.stream_done()) @(posedge env.vif.clk);
      end
      if (pause_seed != 0) pause_input(pause_seed);
    join
    env.source.gap_probability = 0.0;
    env.drain();
  endtask

  task automatic pause_input(longint unsigned seed);
    ks_rng draw = new(seed);
    int pauses = 0;
    int cycles = 0;
    while (!env.source.stream_done()) begin
      int length = draw.integer_in(1, PAUSE_LONGEST);
      repeat (draw.integer_in(1, PAUSE_RUN_LONGEST)) @(posedge env.vif.clk);
      env.source.gap_probability = 1.0;
      repeat (length) @(posedge env.vif.clk);
      env.source.gap_probability = 0.0;
      pauses++;
      cycles += length;
    end
    $display("[%0d] %0d pauses, %0d cycles without a sample", env.vif.cycle, pauses, cycles);
  endtask

  // Record fields and beats of the two passes. Returns whether they agree.
  function bit same_reception(ks_tb_packet packet, ks_tb_expected steady, ks_tb_expected paused);
    string name = packet.describe();
    status_t a;
    status_t b;
    real cfo_step;
    int faults = 0;

    if (!steady.have_record || !paused.have_record) begin
      if (steady.have_record != paused.have_record) begin
        env.scoreboard.fail($sformatf("%s: a record in the %s pass only", name,
                                      steady.have_record ? "steady" : "paused"));
        return 1'b0;
      end
      return 1'b1;
    end
    a = steady.item.record;
    b = paused.item.record;
    cfo_step = abs_real(real'(int'(a.cfo) - int'(b.cfo)) / 4294967296.0);

    if (a.tag != b.tag || a.outcome != b.outcome || a.flags != b.flags || a.nsym != b.nsym
        || a.delivered != b.delivered || a.timing != b.timing || a.gain != b.gain
        || a.snr != b.snr || a.evm != b.evm || a.est_fallback != b.est_fallback
        || a.reserved != b.reserved || cfo_step > PAUSE_CFO_SLACK) begin
      faults++;
      env.scoreboard.fail($sformatf(
          "%s: record without pauses tag %0d outcome %0d delivered %0d timing %0d cfo %0d gain %0d snr %0d evm %0d fallback %0d, with pauses tag %0d outcome %0d delivered %0d timing %0d cfo %0d gain %0d snr %0d evm %0d fallback %0d",
          name, a.tag, a.outcome, a.delivered, a.timing, $signed(a.cfo), a.gain, a.snr, a.evm,
          a.est_fallback, b.tag, b.outcome, b.delivered, b.timing, $signed(b.cfo), b.gain, b.snr,
          b.evm, b.est_fallback));
    end

    if (steady.beats.size() != paused.beats.size()) begin
      faults++;
      env.scoreboard.fail($sformatf("%s: %0d LLR beats without pauses, %0d with", name,
                                    steady.beats.size(), paused.beats.size()));
    end else begin
      int beat_faults = 0;
      int worst = 0;
      foreach (steady.beats[i]) begin
        llr_beat_t x = steady.beats[i];
        llr_beat_t y = paused.beats[i];
        int largest = 0;
        for (int l = 0; l < LLRS_PER_BEAT; l++) begin
          int step = llr_of(x.data, l) - llr_of(y.data, l);
          if (step < 0) step = -step;
          if (step > largest) largest = step;
        end
        if (largest > worst) worst = largest;
        if (x.user != y.user || x.last != y.last || largest > PAUSE_LLR_SLACK) begin
          beat_faults++;
          if (beat_faults <= REPORT_LIMIT) begin
            env.scoreboard.fail($sformatf(
                "%s: beat %0d (symbol %0d) differs with pauses, sideband 0x%07h and 0x%07h, tlast %0d and %0d, largest LLR step %0d",
                name, i, x.user.symbol, x.user, y.user, x.last, y.last, largest));
          end
        end
      end
      if (beat_faults > REPORT_LIMIT) begin
        env.scoreboard.fail($sformatf("%s: %0d of %0d beats differ with pauses", name,
                                      beat_faults, steady.beats.size()));
      end
      faults += beat_faults;
      $display("  %s: CFO words %0d apart, largest LLR step %0d, %0d beats differ", name,
               int'(a.cfo) - int'(b.cfo), worst, beat_faults);
    end
    return faults == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Disable after the last beat
  // ---------------------------------------------------------------------------
  // N = 64, C = 16, flat, 30 dB, six data symbols. Reception is disabled a
  // given number of cycles after the packet's tlast beat and enabled again
  // before the next packet. The record must agree with the stream whatever
  // the outcome.
  task automatic disable_after_last();
    int late = 0;
    bit agree;

    env.configure(env.new_cfg(64, 16, 2, 4, 2));
    foreach (LATE_DISABLE_DELAYS[d]) begin
      late_packet(LATE_DISABLE_DELAYS[d], agree);
      if (!agree) late++;
    end
    $display("late disables: %0d of %0d records disagree with their streams", late,
             $size(LATE_DISABLE_DELAYS));
  endtask

  // One packet, disabled the given cycles after its tlast beat. Returns
  // whether the record and the stream agree.
  task automatic late_packet(int delay, output bit agree);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    ks_tb_packet sent[$];
    ks_tb_expected entry;
    longint unsigned last_beat = 0;
    longint unsigned disabled = 0;
    string when;

    pkt.modulation = env.rng.integer_in(MOD_BPSK, MOD_QAM64);
    pkt.chan_len   = env.cfg.prefix - env.cfg.backoff;
    pkt.nsym       = LATE_NSYM;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.snr_db     = 30.0;
    pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);

    env.batch.delete();
    fork
      env.send('{pkt}, '{EXPECT_OK}, 512, 4096, sent);
      begin
        wait (env.batch.size() == 1);
        entry = entry_of(env.batch[0]);
        entry.also_accepted.push_back(OUT_DISABLED);
        wait_tlast(entry, last_beat);
        if (last_beat > 0) begin
          // The write takes effect on the edge that completes it, four
          // edges after the call
          while (env.vif.cycle + 4 < last_beat + delay) @(posedge env.vif.clk);
          env.programmer.enable(1'b0);
          disabled = env.apb.completed;
          repeat (LATE_DISABLED_CYCLES) @(posedge env.vif.clk);
          env.programmer.enable(1'b1);
          env.watchdog.progress("reception enabled again");
        end
      end
    join
    env.drain();

    if (last_beat == 0) begin
      env.scoreboard.fail($sformatf("%s: no tlast beat to disable after", sent[0].describe()));
    end
    when = $sformatf("disabled %0d cycles after the tlast beat", int'(disabled - last_beat));
    if (entry.have_record && last_beat > 0) begin
      $display("  record %0d cycles after the tlast beat",
               longint'(entry.item.cycle) - longint'(last_beat));
    end
    agree = stream_agrees(entry, when);
  endtask

  // Cycle of the tlast beat, or zero when the packet ends without one
  task automatic wait_tlast(ks_tb_expected entry, output longint unsigned cycle);
    cycle = 0;
    while (!entry.finished) begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n === 1'b1 && env.vif.m_axis_tvalid === 1'b1
          && env.vif.m_axis_tready === 1'b1 && env.vif.m_axis_tlast === 1'b1) begin
        cycle = env.vif.cycle + 1;
        return;
      end
    end
  endtask

  // A stream that ends with tlast on a data beat belongs to an ok record
  // that delivered every symbol, and an aborted record whose header passed
  // follows a stream that ends with the abort beat
  function bit stream_agrees(ks_tb_expected entry, string when);
    string name = entry.packet.describe();
    status_t record;
    llr_beat_t final_beat;

    if (!entry.have_record) return 1'b1;
    record = entry.item.record;
    $display("  %s, %s: outcome %0d nsym %0d delivered %0d, %0d beats", name, when,
             record.outcome, record.nsym, record.delivered, entry.beats.size());
    if (entry.beats.size() == 0) return 1'b1;
    final_beat = entry.beats[$];
    if (final_beat.last && !final_beat.user.aborted
        && (record.outcome != OUT_OK || record.delivered != record.nsym)) begin
      env.scoreboard.fail($sformatf(
          "%s, %s: record outcome %0d nsym %0d delivered %0d after a stream that ended with tlast and no abort beat",
          name, when, record.outcome, record.nsym, record.delivered));
      return 1'b0;
    end
    if (record.outcome != OUT_OK && !final_beat.user.aborted) begin
      env.scoreboard.fail($sformatf("%s, %s: record outcome %0d after a stream with no abort beat",
                                    name, when, record.outcome));
      return 1'b0;
    end
    return 1'b1;
  endfunction

endclass
