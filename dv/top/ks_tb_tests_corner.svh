// =============================================================================
// ks_tb_tests_corner.svh
// Latency sweep and top-level corner tests
// =============================================================================

// One setting of the latency sweep
typedef struct {
  int pilots;
  int backoff;
  int q;
  int length;
  int modulation;
  bit two_fp;
  int nsym;
} sweep_row_t;

localparam int SWEEP_N      = 512;
localparam int SWEEP_PREFIX = 64;
localparam int SWEEP_GUARD  = 16;
localparam int SWEEP_LONG   = 20;
localparam int SWEEP_REPEAT = 2;

// Silence after the decoy of the false-lock test. On the design as it
// stands, 900 to 1200 samples confirm the packet once the estimator is idle
// and while the decoy's header is pending. With less the packet is dropped
// for a busy estimator, with more it is received. +silence=N overrides it.
localparam int FALSE_LOCK_SILENCE = 1050;

// Later path of the first-path test, inside the 16 lags of the timing rule
localparam int FIRST_PATH_DELAY = 12;

class ks_tb_corner_tests extends ks_tb_tests;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_corner(string name, output bit known);
    known = 1'b1;
    case (name)
      "latency_sweep":         latency_sweep();
      "false_trigger_low_snr": false_trigger_low_snr();
      "first_path":            first_path();
      "evm":                   evm_snr();
      "deep_fade":             deep_fade();
      "strong_subcarrier":     strong_subcarrier();
      "equal_taps":            equal_taps();
      "long_wide":             long_wide();
      default:                 known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Latency sweep at N = 512, C = 64
  // ---------------------------------------------------------------------------
  // Each setting sends two packets at the minimum gap with no backpressure.
  // Settings are grouped by their static part (P, b). Every value of every
  // axis appears, and the slowest corner (Q = 4, L + b = C, two full-pilot
  // symbols, one data symbol, 32 pilots, 256-QAM) appears with b of 0 and 8.
  static function void sweep_rows(ref sweep_row_t rows[$]);
    //         P   b   Q   L   modulation  fp2  nsym
    rows = '{
      '{ 4,  8, 0,  1, MOD_BPSK,   1'b0, SWEEP_LONG},
      '{ 4,  8, 2, 28, MOD_QAM256, 1'b1, 1},
      '{ 4,  8, 4, 56, MOD_BPSK,   1'b1, 1},
      '{ 4,  8, 4, 56, MOD_QAM256, 1'b0, SWEEP_LONG},
      '{ 4,  8, 0, 56, MOD_QAM256, 1'b1, SWEEP_LONG},
      '{32,  8, 0, 16, MOD_QAM256, 1'b0, 1},
      '{32,  8, 2, 56, MOD_BPSK,   1'b0, SWEEP_LONG},
      '{32,  8, 2, 40, MOD_QAM256, 1'b1, SWEEP_LONG},
      '{32,  8, 4, 56, MOD_QAM256, 1'b1, 1},
      '{32,  8, 4, 56, MOD_QAM256, 1'b1, SWEEP_LONG},
      '{32,  8, 4,  1, MOD_BPSK,   1'b1, 1},
      '{32,  8, 2, 48, MOD_QAM256, 1'b0, 1},
      '{32,  8, 4, 16, MOD_QAM256, 1'b0, 1},
      '{32,  0, 4, 64, MOD_QAM256, 1'b1, 1},
      '{32,  0, 4, 64, MOD_QAM256, 1'b1, SWEEP_LONG},
      '{32,  0, 0, 64, MOD_BPSK,   1'b0, 1},
      '{32,  0, 2, 64, MOD_QAM256, 1'b0, 1},
      '{32,  0, 0, 64, MOD_QAM256, 1'b1, 1},
      '{ 4, 32, 4, 32, MOD_QAM256, 1'b1, 1},
      '{ 4, 32, 2,  8, MOD_BPSK,   1'b0, SWEEP_LONG},
      '{ 4,  8, 2, 56, MOD_QAM256, 1'b1, SWEEP_LONG}
    };
  endfunction

  static function string row_text(sweep_row_t row);
    return $sformatf("P=%0d b=%0d Q=%0d L=%0d %s fp=%0d nsym=%0d", row.pilots, row.backoff,
                     row.q, row.length, modulation_name(row.modulation), row.two_fp ? 2 : 1,
                     row.nsym);
  endfunction

  task automatic latency_sweep();
    sweep_row_t rows[$];
    int target = BUILD_LATENCY[env.buffered];
    int lost = env.source.lost;
    int total = 0;
    int worst_all = 0;
    int settings_over = 0;
    int pilots = -1;
    int backoff = -1;

    sweep_rows(rows);
    env.watchdog.limit = env.vif.cycle + 40000 * rows.size();

    foreach (rows[r]) begin
      sweep_row_t row = rows[r];
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];
      int first = env.scoreboard.latency.size();
      int worst = 0;
      int worst_index = -1;
      int over = 0;
      int measured;

      if (row.pilots != pilots || row.backoff != backoff) begin
        env.configure(env.new_cfg(SWEEP_N, SWEEP_PREFIX, row.backoff, row.pilots, SWEEP_GUARD));
        pilots  = row.pilots;
        backoff = row.backoff;
      end
      for (int p = 0; p < SWEEP_REPEAT; p++) begin
        ks_tb_pkt_cfg pkt = echo_packet(row.modulation, row.q, row.length, row.nsym,
                                        SCENARIO_NONE);
        pkt.two_fp = row.two_fp;
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      total += list.size();

      // Worst symbol of the setting
      measured = env.scoreboard.latency.size() - first;
      for (int i = first; i < env.scoreboard.latency.size(); i++) begin
        int value = env.scoreboard.latency[i];
        if (value > worst) begin
          worst       = value;
          worst_index = i;
        end
        if (value > target) over++;
      end
      $display("latency setting %0d (%s): worst %0d cycles%s, last symbol %0d, target %0d, %0d of %0d symbols over",
               r + 1, row_text(row), worst,
               worst_index >= 0 ? {" at ", env.scoreboard.latency_text[worst_index]} : "",
               measured > 0 ? env.scoreboard.latency[$] : 0, target, over, measured);
      if (measured != SWEEP_REPEAT * row.nsym) begin
        env.scoreboard.fail($sformatf("latency setting %0d (%s): %0d of %0d symbols measured", r + 1,
                                      row_text(row), measured, SWEEP_REPEAT * row.nsym));
      end
      if (over > 0) begin
        settings_over++;
        env.scoreboard.fail($sformatf("latency setting %0d (%s): worst %0d cycles, target %0d", r + 1,
                                      row_text(row), worst, target));
      end
      if (worst > worst_all) worst_all = worst;
    end

    $display("latency sweep, %s build: worst %0d cycles, %0d of %0d settings over %0d",
             env.buffered ? "buffered" : "no-buffer", worst_all, settings_over, rows.size(),
             target);
    expect_no_loss(lost, total);
  endtask

  // ---------------------------------------------------------------------------
  // Confirmed false lock just before a weak QPSK packet
  // ---------------------------------------------------------------------------
  // A training burst alone is never confirmed, so it never opens framing.
  // The decoy is therefore a training and one full-pilot symbol with nothing
  // after it, at the packet's level. It is confirmed and framed with the
  // packet's settings, and its header window holds noise, so it ends with a
  // header error. The decoy's windows run on over the packet's first
  // full-pilot window.
  task automatic false_trigger_low_snr();
    real levels[2] = '{3.0, 10.0};
    int silence = FALSE_LOCK_SILENCE;
    int total = 0;
    int header_errors = 0;

    void'($value$plusargs("silence=%d", silence));
    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    foreach (levels[c]) begin
      ks_tb_channel channel = new(env.rng, env.noise_rms);
      ks_tb_pkt_cfg pkt = env.new_pkt();
      ks_tb_packet decoy;
      ks_tb_packet packet;
      int kept;
      int offset;

      pkt.modulation = MOD_QPSK;
      pkt.nsym       = 4;
      pkt.flags      = c + 1;
      pkt.snr_db     = levels[c];
      pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
      decoy  = env.tx.build(pkt);
      packet = env.tx.build(pkt);
      kept   = SHORT_LENGTH + pkt.fp_count() * env.cfg.period();
      decoy.samples = new[kept](decoy.samples);

      channel.append_silence(1024);
      channel.append_packet(decoy);
      channel.append_silence(silence);
      channel.append_packet(packet);
      channel.append_silence(MIN_GAP + 4096);
      channel.finish();
      env.packets = env.tx.count;

      env.programmer.write_packet(pkt);
      offset = env.source.load(channel);
      decoy.air_start    += offset;
      decoy.air_fp_body  += offset;
      packet.air_start   += offset;
      packet.air_fp_body += offset;
      env.scoreboard.add(decoy, EXPECT_HEADER_ERROR);
      env.scoreboard.add(packet, EXPECT_OK);
      $display("[%0d] sending a decoy at air %0d and %s at air %0d, %0d samples of silence between",
               env.vif.cycle, decoy.air_start, packet.describe(), packet.air_start, silence);
      while (!env.source.stream_done()) @(posedge env.vif.clk);
      env.drain();
      total += 2;

      // A decoy under the symbol-energy floor ends as estimate failed instead
      foreach (env.scoreboard.expected[i]) begin
        ks_tb_expected entry = env.scoreboard.expected[i];
        if (entry.packet == decoy && entry.have_record && entry.item.record.outcome == OUT_HEADER_ERROR) begin
          header_errors++;
        end
      end
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_HEADER_ERRORS, header_errors, header_errors, "CNT_HEADER_ERRORS");
    env.expect_counter(COUNT_DROPS, 0, 0, "CNT_DROPS");
  endtask

  // ---------------------------------------------------------------------------
  // First path 3, 6 and 10 dB under a later path, N = 512, L + b = C
  // ---------------------------------------------------------------------------
  // The later path is FIRST_PATH_DELAY taps after the first, inside the 16
  // lags that the timing rule searches and more than b taps in, so a window
  // that starts on the later path leaves the first path outside.
  task automatic first_path();
    real under[3] = '{3.0, 6.0, 10.0};
    int prefixes[2] = '{64, 128};
    int modulations[2] = '{MOD_QAM16, MOD_QAM64};
    int total = 0;

    foreach (prefixes[c]) begin
      int backoff = 8;
      int length = prefixes[c] - backoff;
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      env.configure(env.new_cfg(512, prefixes[c], backoff, 16, 16));
      foreach (under[u]) begin
        for (int p = 0; p < 2; p++) begin
          ks_tb_pkt_cfg pkt = echo_packet(modulations[p], 2 * (u % 3), length, 3, SCENARIO_NONE);
          pkt.span    = FIRST_PATH_DELAY + 1;
          pkt.echo_db = under[u];
          list.push_back(pkt);
          outcomes.push_back(EXPECT_OK);
        end
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      total += list.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Deep fades on pilots and data subcarriers
  // ---------------------------------------------------------------------------
  // A direct path and an echo 0.1 to 1 dB under it put a null of 19 to 39 dB
  // on a chosen subcarrier, alternately a pilot and a data subcarrier. Above
  // N = 64 the echo stays EARLY_LAGS taps inside the window.
  task automatic deep_fade();
    int sizes[2] = '{64, 512};
    int prefixes[2] = '{16, 64};
    int backoffs[2] = '{2, 8};
    int pilots[2] = '{6, 16};
    int guards[2] = '{2, 16};
    int total = 0;

    foreach (sizes[c]) begin
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      env.configure(env.new_cfg(sizes[c], prefixes[c], backoffs[c], pilots[c], guards[c]));
      for (int p = 0; p < 6; p++) begin
        int delay = env.rng.integer_in(1, sizes[c] > 64 ? 8 : prefixes[c] - backoffs[c] - 1);
        int length = sizes[c] > 64 ? delay + 1 + EARLY_LAGS : delay + 1;
        ks_tb_pkt_cfg pkt = echo_packet(env.rng.integer_in(MOD_QPSK, MOD_QAM64), 2 * (p % 3),
                                        length, 3, SCENARIO_NONE);
        pkt.span    = delay + 1;
        pkt.echo_db = -env.rng.range(0.1, 1.0);
        pkt.snr_db  = 40.0;
        pkt.notch   = p % 2 == 0 ?
            env.cfg.pilot_pos[env.rng.integer_in(0, pilots[c] - 1)] :
            env.cfg.data_pos[env.rng.integer_in(0, env.cfg.data_count() - 1)];
        list.push_back(pkt);
        outcomes.push_back(EXPECT_OK);
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      total += list.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // One subcarrier far above the mean channel power
  // ---------------------------------------------------------------------------
  // Equal taps add in phase on one data subcarrier below N/2, whose CSI weight
  // is then the tap count: two to eight taps at N = 64 with Q = 0 and one
  // full-pilot symbol, and two to six at N = 256 with Q = 2 and two.
  task automatic strong_subcarrier();
    int sent_small;
    int sent_large;
    peak_channels(64, 16, 6, 2, 0, 2, 8, sent_small);
    peak_channels(256, 32, 16, 8, 2, 2, 6, sent_large);
    env.expect_counter(COUNT_PACKETS, sent_small + sent_large, sent_small + sent_large,
                       "CNT_PACKETS");
    env.expect_counter(COUNT_HEADER_ERRORS, 0, 0, "CNT_HEADER_ERRORS");
  endtask

  // Six to eight equal taps at N = 256, twice over, which spread the
  // correlation evenly over a few lags well inside the prefix
  task automatic equal_taps();
    int sent_first;
    int sent_second;
    peak_channels(256, 32, 16, 8, 2, 6, 8, sent_first);
    peak_channels(256, 32, 16, 8, 2, 6, 8, sent_second);
    env.expect_counter(COUNT_PACKETS, sent_first + sent_second, sent_first + sent_second,
                       "CNT_PACKETS");
  endtask

  // One 40 dB packet for each tap count from first to last
  task automatic peak_channels(int n, int prefix, int pilots, int guard, int q, int first,
                               int last, output int sent_count);
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    int lower[$];

    env.configure(env.new_cfg(n, prefix, 2, pilots, guard));
    foreach (env.cfg.data_pos[d]) begin
      if (env.cfg.data_pos[d] < n / 2) lower.push_back(env.cfg.data_pos[d]);
    end
    for (int count = first; count <= last; count++) begin
      ks_tb_pkt_cfg pkt = env.new_pkt();
      pkt.modulation = env.rng.integer_in(MOD_QPSK, MOD_QAM64);
      pkt.q          = q;
      pkt.two_fp     = q > 0;
      pkt.chan_len   = n > 64 ? count + EARLY_LAGS : count;
      pkt.span       = count;
      pkt.flat       = 1'b0;
      pkt.peak       = lower[env.rng.integer_in(0, lower.size() - 1)];
      pkt.nsym       = 3;
      pkt.flags      = env.rng.integer_in(0, 3);
      pkt.llr_scale  = env.rng.integer_in(16, 64);
      pkt.snr_db     = 40.0;
      pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
      list.push_back(pkt);
      outcomes.push_back(EXPECT_OK);
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    sent_count = list.size();
  endtask

  // ---------------------------------------------------------------------------
  // Long packets at N = 512 under random backpressure
  // ---------------------------------------------------------------------------
  // 255 data symbols of 16-QAM and 120 of 64-QAM, which need an LLR ready
  // rate of 0.42 and 0.63, against a ready probability of 0.85
  task automatic long_wide();
    ks_tb_pkt_cfg list[$];
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg pkt;

    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    env.llr_sink.control.ready_probability    = 0.85;
    env.status_sink.control.ready_probability = 0.5;
    pkt = echo_packet(MOD_QAM16, 2, 48, 255, SCENARIO_NONE);
    list.push_back(pkt);
    pkt = echo_packet(MOD_QAM64, 4, 56, 120, SCENARIO_NONE);
    pkt.pn_bandwidth = 10.0e3;
    list.push_back(pkt);
    env.watchdog.limit = env.vif.cycle + 400000;
    env.send(list, '{EXPECT_OK, EXPECT_OK}, 512, 4096, sent);
    env.drain(100000);
    env.expect_counter(COUNT_PACKETS, 2, 2, "CNT_PACKETS");
    env.expect_counter(COUNT_OVERFLOWS, 0, 0, "CNT_OVERFLOWS");
  endtask

  // ---------------------------------------------------------------------------
  // Pilot EVM and SNR of the record at 5, 10 and 30 dB
  // ---------------------------------------------------------------------------
  // Flat channels keep every pilot weight near one, so the scoreboard always
  // compares the record with the reference. A packet that is not compared
  // fails here.
  task automatic evm_snr();
    real levels[3] = '{5.0, 10.0, 30.0};
    int sizes[2] = '{64, 512};
    int prefixes[2] = '{16, 64};
    int pilots[2] = '{8, 16};
    int guards[2] = '{3, 16};

    foreach (sizes[c]) begin
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];

      env.configure(env.new_cfg(sizes[c], prefixes[c], 2, pilots[c], guards[c]));
      foreach (levels[l]) begin
        for (int p = 0; p < 3; p++) begin
          ks_tb_pkt_cfg pkt = env.new_pkt();
          pkt.modulation = MOD_QPSK;
          pkt.q          = 2 * p;
          pkt.nsym       = 6;
          pkt.flags      = p;
          pkt.snr_db     = levels[l];
          pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
          list.push_back(pkt);
          outcomes.push_back(EXPECT_OK);
        end
      end
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();

      foreach (levels[l]) begin
        real worst = 0.0;
        real mean = 0.0;
        int compared = 0;
        for (int p = 0; p < 3; p++) begin
          ks_tb_packet packet = sent[3 * l + p];
          real difference;
          if (!quality_pair(packet, difference)) continue;
          mean += difference;
          if (abs_real(difference) > abs_real(worst)) worst = difference;
          compared++;
        end
        $display("evm N=%0d at %0.0f dB: record minus reference %0.2f dB on average over %0d packets, worst %0.2f dB",
                 sizes[c], levels[l], compared > 0 ? mean / compared : 0.0, compared, worst);
      end
    end
  endtask

  // Record EVM against the reference for one packet, in dB. Fails the
  // test and returns zero when the packet has no ok record or a faded pilot
  // keeps the scoreboard from comparing. A failed estimate returns zero
  // without a failure.
  function bit quality_pair(ks_tb_packet packet, output real difference);
    ks_tb_expected entry = null;
    ks_tb_reception reference;
    ks_tb_static_cfg cfg = packet.cfg;
    real evm_ref;
    real evm_dut;
    real weakest = 1.0e30;

    difference = 0.0;
    foreach (env.scoreboard.expected[i]) begin
      if (env.scoreboard.expected[i].packet == packet) entry = env.scoreboard.expected[i];
    end

    // The scoreboard has checked the outcome against the model's estimate
    if (entry != null && entry.have_record && entry.item.record.outcome == OUT_EST_FAILED) begin
      $display("  evm %s: estimate failed, not compared", packet.describe());
      return 1'b0;
    end
    if (entry == null || !entry.have_record || entry.item.record.outcome != OUT_OK) begin
      env.scoreboard.fail($sformatf("%s: no ok record, EVM not compared", packet.describe()));
      return 1'b0;
    end
    reference = env.scoreboard.receive(entry, 1'b1);
    foreach (cfg.pilot_pos[p]) begin
      if (reference.csi[cfg.pilot_pos[p]] < weakest) weakest = reference.csi[cfg.pilot_pos[p]];
    end
    evm_ref = reference.evm();
    evm_dut = entry.item.record.evm / 65536.0;
    if (weakest < QUALITY_WEAK || evm_ref <= QUALITY_FLOOR || evm_dut <= 0.0) begin
      env.scoreboard.fail($sformatf("%s: EVM not compared (pilot weight %0.3g, reference %0.3g, record %0.3g)",
                                    packet.describe(), weakest, evm_ref, evm_dut));
      return 1'b0;
    end
    difference = db10(evm_dut / evm_ref);
    $display("  evm %s: record %0.4g (SNR %0.2f dB), reference %0.4g (%0.2f dB), %0.2f dB apart",
             packet.describe(), evm_dut, $signed(entry.item.record.snr) / 256.0, evm_ref,
             -db10(evm_ref), difference);
    return 1'b1;
  endfunction

endclass
