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
      "random_cfo":    random_packets(CFO_RANGE);
      "random_q":      random_packets(200.0e3, 1'b1);
      "random_wide_cfo": random_wide(CFO_RANGE);
      "header_error":  header_error();
      "overflow":      overflow();
      "timeout":       timeout();
      "reset":         reset_traffic();
      "noise":         noise_only();
      "false_trigger": false_trigger();
      "latency":       latency();
      "back_to_back_512": back_to_back_512();
      "back_to_back_64": back_to_back_64();
      "store_depth":   store_depth();
      "stronger_second": stronger_second();
      "buffered_short": buffered_short();
      "backoff":       backoff();
      "accuracy":      accuracy(200);
      "accuracy_short": accuracy(5);
      "low_order_q2":  low_order_q2();
      default: begin
        ks_tb_corner_tests corner = new(env);
        ks_tb_loop_tests loops;
        ks_tb_idle_tests idle;
        ks_tb_estimate_tests estimate;
        ks_tb_fault_tests faults;
        ks_tb_header_tests header;
        ks_tb_sync_tests sync_tests;
        ks_tb_window_tests window;
        ks_tb_stream_tests stream;
        ks_tb_prefix_tests prefix;
        ks_tb_prefix_case_tests prefix_cases;
        ks_tb_burst_tests burst;
        bit known;
        corner.run_corner(name, known);
        if (!known) begin
          loops = new(env);
          loops.run_loops(name, known);
        end
        if (!known) begin
          idle = new(env);
          idle.run_idle(name, known);
        end
        if (!known) begin
          estimate = new(env);
          estimate.run_estimate(name, known);
        end
        if (!known) begin
          faults = new(env);
          faults.run_faults(name, known);
        end
        if (!known) begin
          header = new(env);
          header.run_header(name, known);
        end
        if (!known) begin
          sync_tests = new(env);
          sync_tests.run_sync(name, known);
        end
        if (!known) begin
          window = new(env);
          window.run_window(name, known);
        end
        if (!known) begin
          stream = new(env);
          stream.run_stream(name, known);
        end
        if (!known) begin
          prefix = new(env);
          prefix.run_prefix(name, known);
        end
        if (!known) begin
          prefix_cases = new(env);
          prefix_cases.run_prefix_cases(name, known);
        end
        if (!known) begin
          burst = new(env);
          burst.run_burst(name, known);
        end
        if (!known) $fatal(1, "unknown test %s", name);
      end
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
  // Random packets at N = 64, with Q = 0 unless any Q is asked for
  // ---------------------------------------------------------------------------
  task automatic random_packets(real cfo_max = 200.0e3, bit any_q = 1'b0);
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
        if (any_q) begin
          if (!pkt.randomize()) $fatal(1, "packet settings did not randomize");
        end else if (!pkt.randomize() with {q == 0;}) begin
          $fatal(1, "packet settings did not randomize");
        end
        pkt.snr_db       = env.rng.range(25.0, 45.0);
        pkt.pn_bandwidth = env.rng.coin() ? 0.0 : env.rng.range(1.0e3, 30.0e3);
        pkt.cfo_hz       = env.rng.range(-cfo_max, cfo_max);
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
      pkt.cfo_hz     = env.rng.range(-cfo_max, cfo_max);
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
  task automatic random_wide(real cfo_max = 300.0e3);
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
        pkt.cfo_hz       = env.rng.range(-cfo_max, cfo_max);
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
  // BPSK and QPSK at Q = 2, the first timed out after a partial symbol
  // ---------------------------------------------------------------------------
  task automatic low_order_q2();
    ks_tb_static_cfg cfg = env.new_cfg(64, 16, 2, 4, 4);
    ks_tb_pkt_cfg list[$];
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg pkt;
    int stall_cycles = 800;

    cfg.timeout = 300;
    env.configure(cfg);
    pkt = env.new_pkt();
    pkt.modulation = MOD_BPSK;
    pkt.q          = 2;
    pkt.nsym       = 20;
    pkt.gap        = 4 * MIN_GAP;
    list.push_back(pkt);
    pkt = env.new_pkt();
    pkt.modulation = MOD_QPSK;
    pkt.q          = 2;
    pkt.nsym       = 3;
    list.push_back(pkt);

    fork
      env.send(list, '{EXPECT_TIMEOUT, EXPECT_OK}, 512, 4096, sent);
      begin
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

  // ---------------------------------------------------------------------------
  // Helpers of the throughput and scenario tests
  // ---------------------------------------------------------------------------
  // High-SNR packet without phase noise on a direct path with one echo. The
  // echo is on the last tap at N = 64 and EARLY_LAGS taps inside it above.
  function ks_tb_pkt_cfg echo_packet(int modulation, int q, int chan_len, int nsym,
                                     scenario_e scenario);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    pkt.modulation = modulation;
    pkt.q          = q;
    pkt.chan_len   = chan_len;
    pkt.span       = env.cfg.n > 64 && chan_len > EARLY_LAGS ? chan_len - EARLY_LAGS : chan_len;
    pkt.nsym       = nsym;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.llr_scale  = env.rng.integer_in(32, 128);
    pkt.snr_db     = 45.0;
    pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
    pkt.flat       = 1'b0;
    pkt.echo       = 1'b1;
    pkt.echo_db    = -10.0;
    pkt.scenario   = scenario;
    return pkt;
  endfunction

  function int any_modulation();
    return env.rng.integer_in(MOD_BPSK, MOD_QAM256);
  endfunction

  // No beat refused since the given count of lost samples, and every packet
  // of the test recorded as ok with no drop, miss or abort
  task automatic expect_no_loss(int lost_before, int packets);
    if (env.source.lost != lost_before) begin
      env.scoreboard.fail($sformatf("%0d samples offered while s_axis_tready was low",
                                    env.source.lost - lost_before));
    end
    if (env.scoreboard.packets_ok != packets) begin
      env.scoreboard.fail($sformatf("%0d of %0d packets ok", env.scoreboard.packets_ok, packets));
    end
    env.expect_counter(COUNT_PACKETS, packets, packets, "CNT_PACKETS");
    env.expect_counter(COUNT_OVERFLOWS, 0, 0, "CNT_OVERFLOWS");
    env.expect_counter(COUNT_TIMEOUTS, 0, 0, "CNT_TIMEOUTS");
    env.expect_counter(COUNT_TRUNCATIONS, 0, 0, "CNT_TRUNCATIONS");
    env.expect_counter(COUNT_DROPS, 0, 0, "CNT_DROPS");
    env.expect_counter(COUNT_MISSES, 0, 0, "CNT_MISSES");
  endtask

  // ---------------------------------------------------------------------------
  // Shortest packets back to back at N = 512, C = 128, Q = 4
  // ---------------------------------------------------------------------------
  task automatic back_to_back_512();
    int backoffs[2] = '{8, 64};
    int lost = env.source.lost;
    int total = 0;

    foreach (backoffs[c]) begin
      int window = 128 - backoffs[c];
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      env.configure(env.new_cfg(512, 128, backoffs[c], 16, 16));
      for (int p = 0; p < 6; p++) begin
        int length = p % 2 == 0 ? window : env.rng.integer_in(EARLY_LAGS + 1, window);
        list.push_back(echo_packet(any_modulation(), 4, length, 1, SCENARIO_BACK_TO_BACK));
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      total += list.size();
    end
    expect_no_loss(lost, total);
  endtask

  // ---------------------------------------------------------------------------
  // Shortest and longest packets back to back at N = 64, C = 8, Q = 4
  // ---------------------------------------------------------------------------
  task automatic back_to_back_64();
    ks_tb_static_cfg cfg;
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    int lengths[3] = '{255, 200, 255};
    int lost = env.source.lost;
    int total = 0;

    // One data symbol each
    env.configure(env.new_cfg(64, 8, 2, 4, 2));
    for (int p = 0; p < 8; p++) begin
      int length = p % 2 == 0 ? 6 : env.rng.integer_in(1, 6);
      list.push_back(echo_packet(any_modulation(), 4, length, 1, SCENARIO_BACK_TO_BACK));
      outcomes.push_back(EXPECT_OK);
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    total += list.size();

    // 16 pilots leave exactly 48 data subcarriers with DC in use and no guard
    cfg = new(64, 8, 1, 16);
    cfg.build_tables(env.rng, 0, 1'b0);
    env.configure(cfg);
    list.delete();
    outcomes.delete();
    foreach (lengths[p]) begin
      int modulation = p == 1 ? MOD_QAM64 : MOD_QAM256;
      list.push_back(echo_packet(modulation, 4, 7, lengths[p], SCENARIO_LONG_BACK_TO_BACK));
      outcomes.push_back(EXPECT_OK);
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    total += list.size();
    expect_no_loss(lost, total);
  endtask

  // ---------------------------------------------------------------------------
  // Store depth at N = 512, C = 64, Q = 4, L = 64
  // ---------------------------------------------------------------------------
  task automatic store_depth();
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    int lengths[6] = '{1, 20, 1, 1, 20, 1};
    int lost = env.source.lost;

    env.configure(env.new_cfg(512, 64, 0, 16, 16));
    foreach (lengths[p]) begin
      list.push_back(echo_packet(any_modulation(), 4, 64, lengths[p], SCENARIO_STORE_DEPTH));
      outcomes.push_back(EXPECT_OK);
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    expect_no_loss(lost, list.size());
  endtask

  // ---------------------------------------------------------------------------
  // A 10 dB stronger packet at the minimum gap, and bursts before packets
  // ---------------------------------------------------------------------------
  task automatic stronger_second();
    int sizes[2] = '{64, 512};
    int prefixes[2] = '{16, 64};
    int total = 0;
    int alarms;

    // A one-symbol packet, then a stronger one
    foreach (sizes[c]) begin
      ks_tb_pkt_cfg list[$];
      ks_tb_packet sent[$];
      ks_tb_pkt_cfg pkt;

      env.configure(env.new_cfg(sizes[c], prefixes[c], 2, sizes[c] / 32 + 2, sizes[c] / 32));
      for (int p = 0; p < 2; p++) begin
        pkt = env.new_pkt();
        pkt.modulation = p == 0 ? MOD_QAM16 : MOD_QAM64;
        pkt.nsym       = p == 0 ? 1 : 4;
        pkt.flags      = p + 1;
        pkt.q          = 2 * c;
        pkt.chan_len   = sizes[c] > 64 ? EARLY_LAGS + 1 : 1;
        pkt.snr_db     = p == 0 ? 30.0 : 40.0;
        pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
        pkt.scenario   = SCENARIO_STRONGER_SECOND;
        list.push_back(pkt);
      end
      env.send(list, '{EXPECT_OK, EXPECT_OK}, 512, 4096, sent);
      env.drain();
      total += 2;
    end

    // A 10 dB burst that runs into the training of a 30 dB packet, then a
    // 20 dB burst that ends 100 samples before one
    env.configure(env.new_cfg(64, 16, 2, 4, 4));
    env.programmer.read_counter(COUNT_FALSE_ALARMS, alarms);
    begin
      ks_tb_channel channel = new(env.rng, env.noise_rms);
      ks_tb_packet packet[2];
      real burst_db[2] = '{10.0, 20.0};
      int silence[2] = '{0, 100};
      int offset;

      channel.append_silence(1024);
      for (int p = 0; p < 2; p++) begin
        ks_tb_pkt_cfg pkt = env.new_pkt();
        pkt.modulation = MOD_QAM16;
        pkt.nsym       = 3;
        pkt.flags      = p + 2;
        pkt.snr_db     = 30.0;
        pkt.cfo_hz     = 80.0e3;
        pkt.scenario   = SCENARIO_BURST_BEFORE;
        packet[p] = env.tx.build(pkt);
        channel.append_false_trigger(600, burst_db[p]);
        channel.append_silence(silence[p]);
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
        $display("[%0d] sending %s at air %0d after a %0.0f dB burst", env.vif.cycle,
                 packet[p].describe(), packet[p].air_start, burst_db[p]);
      end
      env.wait_position(packet[0].air_start + packet[0].samples.size());
      env.programmer.write_packet(packet[1].pkt);
      while (!env.source.stream_done()) @(posedge env.vif.clk);
      env.drain();
      total += 2;
    end
    env.expect_counter(COUNT_FALSE_ALARMS, alarms + 2, 65535, "CNT_FALSE_ALARMS");
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_DROPS, 0, 0, "CNT_DROPS");
    env.expect_counter(COUNT_TRUNCATIONS, 0, 0, "CNT_TRUNCATIONS");
  endtask

  // ---------------------------------------------------------------------------
  // Buffered build: packets of 1 and 2 data symbols before noise and packets
  // ---------------------------------------------------------------------------
  task automatic buffered_short();
    int sizes[2] = '{64, 256};
    int lengths[6] = '{1, 2, 1, 2, 1, 2};
    int gaps[6] = '{8192, 8192, MIN_GAP, MIN_GAP, MIN_GAP, MIN_GAP};
    int lost = env.source.lost;
    int total = 0;

    if (!env.buffered) env.scoreboard.fail("buffered_short needs the buffered build");
    foreach (sizes[c]) begin
      int prefix = sizes[c] / 4;
      int backoff = prefix / 8;
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      env.configure(env.new_cfg(sizes[c], prefix, backoff, sizes[c] / 16 + 2, sizes[c] / 16));
      foreach (lengths[p]) begin
        int modulation = p % 2 == 0 ? MOD_QAM16 : MOD_QAM64;
        ks_tb_pkt_cfg pkt = echo_packet(modulation, 2 * (p % 3), prefix - backoff, lengths[p],
                                        SCENARIO_BUFFERED_SHORT);
        pkt.gap = gaps[p];
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 8192, sent);
      env.drain();
      total += list.size();
    end
    expect_no_loss(lost, total);
  endtask

  // ---------------------------------------------------------------------------
  // Back-off with a channel of exactly L taps, N = 64 and N = 512
  // ---------------------------------------------------------------------------
  // Each setting has two packets whose echo is on tap L - 1 and one with L
  // halved. The last N = 512 setting keeps its echo EARLY_LAGS taps inside
  // the window, where only a window of L + b taps holds it once b >= 16.
  task automatic backoff();
    int sizes[5] = '{64, 64, 512, 512, 512};
    int prefixes[5] = '{16, 8, 64, 128, 128};
    int backoffs[5] = '{4, 3, 16, 64, 32};
    int modulations[3] = '{MOD_QAM16, MOD_QAM64, MOD_QAM256};
    int lost = env.source.lost;
    int total = 0;

    foreach (sizes[c]) begin
      int window = prefixes[c] - backoffs[c];
      bit margin = c == 4;
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      env.configure(env.new_cfg(sizes[c], prefixes[c], backoffs[c], sizes[c] / 32 + 4,
                                sizes[c] / 32 + 1));
      for (int p = 0; p < 3; p++) begin
        int length = p < 2 ? window : window / 2;
        ks_tb_pkt_cfg pkt = echo_packet(modulations[p], 2 * p, length, 3, SCENARIO_BACKOFF);
        pkt.span    = margin ? length - EARLY_LAGS : length;
        pkt.echo_db = -6.0;
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      total += list.size();
    end
    expect_no_loss(lost, total);
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy at 64-QAM, N = 512, C = 64, 16 pilots, Q = 2, 20 kHz, 30 dB
  // ---------------------------------------------------------------------------
  // The LLR scale of each packet keeps the nearest-boundary LLR of the
  // strongest data subcarrier unsaturated, so that the LLRs give the
  // equalized value. A plusarg +packets=N sets the packet count.
  task automatic accuracy(int count);
    int batch_size = 10;
    int done = 0;
    real design_db = 0.0;
    real reference_db = 0.0;
    real exact_db = 0.0;
    int measured;

    // On this channel the correlation peak often stays under the usual
    // threshold of 0.16, so it is lowered to 0.12, which the sidelobes in the
    // prefix seldom reach
    void'($value$plusargs("packets=%d", count));
    env.watchdog.limit = env.vif.cycle + 100000 + 6000 * count;
    env.programmer.sync_detect[31:16] = 16'd7864;
    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    while (done < count) begin
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];
      ks_tb_channel channel;

      for (int p = 0; p < batch_size && done + p < count; p++) begin
        ks_tb_pkt_cfg pkt = env.new_pkt();
        pkt.modulation   = MOD_QAM64;
        pkt.q            = 2;
        pkt.chan_len     = 48;
        pkt.nsym         = 16;
        pkt.flags        = p % 4;
        pkt.snr_db       = 30.0;
        pkt.pn_bandwidth = 20.0e3;
        pkt.cfo_hz       = env.rng.range(-100.0e3, 100.0e3);
        pkt.flat         = 1'b0;
        pkt.decay        = 3.0;
        pkt.span         = pkt.chan_len - EARLY_LAGS;
        pkt.scenario     = SCENARIO_ACCURACY;
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      channel = env.compose(list, 512, 4096, sent);
      foreach (sent[p]) sent[p].pkt.llr_scale = accuracy_scale(sent[p]);
      env.play(channel, sent, outcomes);
      env.drain();
      done += list.size();
    end

    measured = env.scoreboard.accuracy_design.size();
    foreach (env.scoreboard.accuracy_design[i]) begin
      design_db    += env.scoreboard.accuracy_design[i] / measured;
      reference_db += env.scoreboard.accuracy_reference[i] / measured;
      exact_db     += env.scoreboard.accuracy_exact[i] / measured;
    end
    $display("accuracy over %0d of %0d packets: design %0.2f dB, reference %0.2f dB through the same LLR rounding and %0.2f dB exact",
             measured, count, design_db, reference_db, exact_db);
    $display("accuracy: design minus reference %0.2f dB (limit %0.1f), minus exact %0.2f dB, %0.3f %% of axis values censored",
             design_db - reference_db, SINR_TOLERANCE, design_db - exact_db,
             100.0 * env.scoreboard.accuracy_censored / (env.scoreboard.accuracy_axes > 0 ?
             env.scoreboard.accuracy_axes : 1));
    if (measured != count) begin
      env.scoreboard.fail($sformatf("SINR measured on %0d of %0d packets", measured, count));
    end
    if (measured > 0 && abs_real(design_db - reference_db) > SINR_TOLERANCE) begin
      env.scoreboard.fail($sformatf("mean SINR %0.2f dB, reference %0.2f dB", design_db,
                                    reference_db));
    end
    if (measured > 0 && abs_real(reference_db - exact_db) > MEASURE_LOSS_DB) begin
      env.scoreboard.fail($sformatf(
          "the LLR rounding moves the reference SINR by %0.2f dB, too much to measure with",
          reference_db - exact_db));
    end
  endtask

  // Largest scale at which the nearest-boundary LLR, at most 4 w scale / 64,
  // stays unsaturated on the strongest data subcarrier with a 20 % margin
  function int accuracy_scale(ks_tb_packet packet);
    ks_tb_static_cfg cfg = packet.cfg;
    cplx_t response[] = new[cfg.n];
    real energy = 0.0;
    real strongest = 0.0;
    int scale;

    foreach (response[k]) response[k] = cx(0.0);
    foreach (packet.taps[t]) begin
      response[t] = packet.taps[t];
      energy += cabs2(packet.taps[t]);
    end
    ks_fft::transform(response, 1'b0);
    foreach (cfg.data_pos[d]) begin
      real weight = cabs2(response[cfg.data_pos[d]]) / energy;
      if (weight > strongest) strongest = weight;
    end
    scale = $rtoi(16.0 * (LLR_MAX - 0.5) / (1.2 * strongest));
    if (scale > 255) scale = 255;
    if (scale < 16) scale = 16;
    return scale;
  endfunction

endclass
