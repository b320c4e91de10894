// =============================================================================
// ks_tb_tests_estimate.svh
// Estimate fallback, estimate failure and record CFO spread
// =============================================================================

localparam int IRQ_EST_FALLBACK = 9;
localparam int IRQ_EST_FAILED   = 10;

// Binomial high-pass channel, (1 - z^-1)^8, which leaves the band within
// 0.11 cycles per sample of DC more than 60 dB under its mean power
localparam int HIGH_PASS_ORDER  = 8;

// Limit of a pilot coefficient in the estimator's own testbench: FFT units
// plus a share of the channel rms
localparam real COEFFICIENT_UNITS = 0.75;
localparam real COEFFICIENT_SHARE = 2.0e-3;

// Training span of the lag-16 CFO sum, in samples
localparam int CFO_SPAN         = CFO_PRODUCTS + CFO_LAG;

// Figures of one setting of the CFO spread
typedef struct {
  int  sent;
  int  records;
  real sum;
  real square_sum;
  real worst;
  int  over_tolerance;
  int  over_deviations;
} cfo_tally_t;

class ks_tb_estimate_tests extends ks_tb_tests;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_estimate(string name, output bit known);
    known = 1'b1;
    case (name)
      "est_fallback": est_fallback();
      "est_failed":   est_failed();
      "cfo_spread":   cfo_spread();
      default:        known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Moves the full-pilot pattern of symbol s up by one subcarrier and builds
  // its prefix and body again
  function void shift_pattern(ks_tb_packet packet, int s);
    ks_tb_static_cfg cfg = packet.cfg;
    int first = SHORT_LENGTH + s * cfg.period();
    real scale = $sqrt(real'(cfg.n));
    cplx_t body[];

    for (int k = 0; k < cfg.n; k++) packet.values[s][k] = qpsk_value(cfg.fp_code[(k + cfg.n - 1) % cfg.n]);
    body = ks_fft::inverse(packet.values[s]);
    for (int i = 0; i < cfg.prefix; i++) begin
      packet.samples[first + i] = cscale(body[cfg.n - cfg.prefix + i], scale);
    end
    for (int i = 0; i < cfg.n; i++) packet.samples[first + cfg.prefix + i] = cscale(body[i], scale);
  endfunction

  function cplx_array_t high_pass_taps();
    cplx_t taps[] = new[HIGH_PASS_ORDER + 1];
    cplx_t rotation = cexpj(env.rng.range(-PI, PI));
    real energy = 0.0;
    real binomial = 1.0;
    foreach (taps[t]) begin
      taps[t] = cscale(rotation, t % 2 == 0 ? binomial : -binomial);
      energy += binomial * binomial;
      binomial = binomial * (HIGH_PASS_ORDER - t) / (t + 1);
    end
    foreach (taps[t]) taps[t] = cscale(taps[t], 1.0 / $sqrt(energy));
    return taps;
  endfunction

  function ks_tb_expected entry_of(ks_tb_packet packet);
    foreach (env.scoreboard.expected[i]) begin
      if (env.scoreboard.expected[i].packet == packet) return env.scoreboard.expected[i];
    end
    return null;
  endfunction

  function ks_tb_pkt_cfg plain_packet(int q, real snr_db);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    pkt.modulation = MOD_QPSK;
    pkt.q          = q;
    pkt.chan_len   = env.cfg.prefix - env.cfg.backoff;
    pkt.nsym       = 3;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.snr_db     = snr_db;
    pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
    return pkt;
  endfunction

  // The interrupt bit of an event is set, the other clear, irq follows the
  // enabled bits, and a W1C of the bit takes irq down
  task automatic expect_interrupt(int set_bit, int clear_bit);
    bit [31:0] status;
    env.programmer.apb.read(REG_IRQ_STATUS, status);
    if (!status[set_bit] || status[clear_bit]) begin
      env.scoreboard.fail($sformatf("IRQ_STATUS reads 0x%08h, bit %0d expected set and bit %0d clear",
                                    status, set_bit, clear_bit));
    end
    if (env.vif.irq !== 1'b1) env.scoreboard.fail("irq low with an enabled interrupt bit set");
    env.programmer.apb.write(REG_IRQ_STATUS, 32'(1) << set_bit);
    env.programmer.apb.read(REG_IRQ_STATUS, status);
    if (status[set_bit] || env.vif.irq !== 1'b0) begin
      env.scoreboard.fail($sformatf("IRQ_STATUS reads 0x%08h and irq %b after the clear", status,
                                    env.vif.irq));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fallback: the last full-pilot symbol one subcarrier off
  // ---------------------------------------------------------------------------
  // The second full-pilot symbol carries the pattern shifted by one bin at the
  // power of the first, so the products of one shift hold the channel and
  // their pivot falls to the noise. The unit centre component then takes the
  // least-squares channel of the unshifted products, which the model decodes
  // the header with. A healthy packet with two full-pilot symbols follows.
  task automatic est_fallback();
    int q_values[2] = '{2, 4};
    int fallbacks = 0;
    int total = 0;

    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    env.programmer.apb.write(REG_IRQ_ENABLE, (32'(1) << IRQ_EST_FALLBACK) | (32'(1) << IRQ_EST_FAILED));
    foreach (q_values[c]) begin
      ks_tb_channel channel = new(env.rng, env.noise_rms);
      ks_tb_packet sent[$];
      expect_e outcomes[$];

      channel.append_silence(512);
      for (int p = 0; p < 2; p++) begin
        ks_tb_pkt_cfg pkt = plain_packet(q_values[c], 30.0);
        ks_tb_packet packet;
        pkt.two_fp = 1'b1;
        packet = env.tx.build(pkt);
        if (p == 0) shift_pattern(packet, 1);
        channel.append_packet(packet);
        channel.append_silence(pkt.gap);
        sent.push_back(packet);
        outcomes.push_back(EXPECT_OK);
      end
      channel.append_silence(4096);
      channel.finish();
      env.packets = env.tx.count;
      env.play(channel, sent, outcomes);
      env.drain();
      total += sent.size();

      // The stimulus must make the model fall back
      begin
        ks_tb_expected entry = entry_of(sent[0]);
        if (entry == null || !entry.have_record) begin
          env.scoreboard.fail($sformatf("%s: no record", sent[0].describe()));
        end else begin
          ks_tb_reception estimate = env.scoreboard.model_estimate(entry);
          $display("[%0d] fallback Q=%0d: record outcome %0d est_fallback %0d, model %s, model header %s",
                   env.vif.cycle, q_values[c], entry.item.record.outcome,
                   entry.item.record.est_fallback, estimate.estimate_text(),
                   estimate.header_valid ? "valid" : "invalid");
          if (estimate.fallback_verdict() != VERDICT_YES) begin
            env.scoreboard.fail($sformatf("%s: the model does not fall back (%s)",
                                          sent[0].describe(), estimate.estimate_text()));
          end
          if (entry.item.record.outcome == OUT_OK) begin
            report_cpe_spread(entry, "fallback");
            entry = entry_of(sent[1]);
            if (entry != null && entry.item.record.outcome == OUT_OK) report_cpe_spread(entry, "healthy");
          end
        end
      end
      fallbacks++;
      expect_interrupt(IRQ_EST_FALLBACK, IRQ_EST_FAILED);
      env.expect_counter(COUNT_EST_FALLBACKS, fallbacks, fallbacks, "CNT_EST_FALLBACKS");
    end
    env.expect_counter(COUNT_EST_FAILURES, 0, 0, "CNT_EST_FAILURES");
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_DROPS, 0, 0, "CNT_DROPS");
  endtask

  // The CPE of a fallback packet rests on a pilot sum that mostly cancels, so
  // the angle spread that the estimator's coefficient limit allows is printed
  // per symbol, beside that of the healthy packet
  function void report_cpe_spread(ks_tb_expected entry, string label);
    ks_tb_reception reference = env.scoreboard.receive(entry, 1'b1, 1'b0, label == "fallback");
    real limit = COEFFICIENT_UNITS + COEFFICIENT_SHARE * $sqrt(reference.tap_energy);
    string text = "";
    foreach (reference.cpe_spread[row]) begin
      text = {text, $sformatf(" %0.3f", reference.cpe_spread[row] * limit)};
    end
    $display("[%0d] %s CPE spread at a coefficient error of %0.2f FFT units rms, header and data symbols:%s rad",
             env.vif.cycle, label, limit, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Failure: a channel that nulls the occupied band, and a weak packet
  // ---------------------------------------------------------------------------
  // With a guard of 200 nulls each side of N/2 the occupied band lies within
  // 0.11 of DC, where the high-pass channel leaves only noise in the
  // channel estimate. The training and the full-pilot symbol keep their
  // energy near N/2, so the packet is still detected. L + b = 16 keeps the
  // estimate's noise at about 4 FFT units^2 against the floor of 16. The 3 dB
  // packet has a window power of about 12 LSB^2 against the floor of 16.
  // Each failed packet is followed by a healthy one.
  task automatic est_failed();
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    int q_values[3] = '{0, 2, 0};
    int failures = 0;
    int header_errors = 0;

    env.configure(env.new_cfg(512, 128, 2, 8, 200));
    env.programmer.apb.write(REG_IRQ_ENABLE, (32'(1) << IRQ_EST_FALLBACK) | (32'(1) << IRQ_EST_FAILED));
    foreach (q_values[c]) begin
      ks_tb_pkt_cfg pkt = plain_packet(q_values[c], c < 2 ? 25.0 : 3.0);
      pkt.chan_len = 14;
      if (c < 2) begin
        pkt.flat       = 1'b0;
        pkt.given_taps = high_pass_taps();
      end
      list.push_back(pkt);
      outcomes.push_back(EXPECT_EST_FAILED);
      pkt = plain_packet(q_values[c], 30.0);
      pkt.chan_len = 14;
      list.push_back(pkt);
      outcomes.push_back(EXPECT_OK);
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();

    // The failed packets whose header error came first count as header errors
    foreach (sent[p]) begin
      ks_tb_expected entry = entry_of(sent[p]);
      if (entry == null || !entry.have_record) continue;
      if (entry.item.record.outcome == OUT_EST_FAILED) failures++;
      if (entry.item.record.outcome == OUT_HEADER_ERROR) header_errors++;
    end
    if (failures == 0) env.scoreboard.fail("no record with estimate failed");
    else expect_interrupt(IRQ_EST_FAILED, IRQ_EST_FALLBACK);
    env.expect_counter(COUNT_EST_FAILURES, failures, failures, "CNT_EST_FAILURES");
    env.expect_counter(COUNT_HEADER_ERRORS, header_errors, header_errors, "CNT_HEADER_ERRORS");
    env.expect_counter(COUNT_EST_FALLBACKS, 0, 0, "CNT_EST_FALLBACKS");
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
    if (env.scoreboard.packets_ok != 3) begin
      env.scoreboard.fail($sformatf("%0d packets ok, expected the 3 healthy ones",
                                    env.scoreboard.packets_ok));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Record CFO over many packets at 3, 5 and 10 dB, N = 512 and N = 64
  // ---------------------------------------------------------------------------
  // One-symbol QPSK packets on flat channels without phase noise. The
  // spread of the record CFO is printed per setting with the standard
  // deviation of the lag-16 estimate and the Cramer-Rao bound of the
  // training that it sums. +packets=N sets the packets per setting.
  task automatic cfo_spread();
    int sizes[2] = '{512, 64};
    int prefixes[2] = '{64, 16};
    int backoffs[2] = '{8, 2};
    int pilots[2] = '{16, 8};
    int guards[2] = '{16, 3};
    real levels[3] = '{3.0, 5.0, 10.0};
    int count = 40;
    int batch_size = 10;
    cfo_tally_t tally[2][3];

    void'($value$plusargs("packets=%d", count));
    env.watchdog.limit = env.vif.cycle + 100000 + 3000 * count * 6;
    foreach (sizes[c]) begin
      env.configure(env.new_cfg(sizes[c], prefixes[c], backoffs[c], pilots[c], guards[c]));
      foreach (levels[l]) begin
        tally[c][l] = '{default: 0};
        for (int done = 0; done < count; done += batch_size) begin
          ks_tb_pkt_cfg list[$];
          expect_e outcomes[$];
          ks_tb_packet sent[$];
          for (int p = 0; p < batch_size && done + p < count; p++) begin
            ks_tb_pkt_cfg pkt = plain_packet(0, levels[l]);
            pkt.chan_len = 1;
            pkt.nsym     = 1;
            list.push_back(pkt);
            outcomes.push_back(EXPECT_OK);
          end
          env.send(list, outcomes, 512, 4096, sent);
          env.drain();
          foreach (sent[p]) tally_packet(sent[p], tally[c][l]);
        end
        report_spread(sizes[c], levels[l], tally[c][l]);
      end
    end
  endtask

  function void tally_packet(ks_tb_packet packet, ref cfo_tally_t tally);
    ks_tb_expected entry = entry_of(packet);
    real error;
    tally.sent++;
    if (entry == null || !entry.have_record) return;
    error = real'(entry.item.record.cfo) / 4294967296.0 - packet.pkt.cfo_hz / SAMPLE_RATE;
    tally.records++;
    tally.sum += error;
    tally.square_sum += error * error;
    if (abs_real(error) > tally.worst) tally.worst = abs_real(error);
    if (abs_real(error) > CFO_TOLERANCE / packet.cfg.n) tally.over_tolerance++;
    if (abs_real(error) > CFO_DEVIATIONS * cfo_sigma(packet.pkt.snr_db)) tally.over_deviations++;
  endfunction

  // Cramer-Rao bound in cycles per sample for the frequency of a signal of
  // unknown waveform repeated with period D over T samples at a per-sample
  // SNR: D sinusoids of T/D samples each share one frequency
  static function real cfo_bound(real snr_db, int span);
    real ratio = 10.0 ** (snr_db / 10.0);
    real repeats = real'(span) / CFO_LAG;
    real information = ratio * (2.0 * PI) ** 2 * CFO_LAG ** 3 * repeats * (repeats ** 2 - 1.0) / 6.0;
    return 1.0 / $sqrt(information);
  endfunction

  function void report_spread(int n, real snr_db, cfo_tally_t tally);
    real mean = tally.records > 0 ? tally.sum / tally.records : 0.0;
    real rms = tally.records > 0 ? $sqrt(tally.square_sum / tally.records) : 0.0;
    real sigma = cfo_sigma(snr_db);
    real bound = cfo_bound(snr_db, CFO_SPAN);
    $display("cfo N=%0d at %0.0f dB: %0d records of %0d packets, mean %0.3g, rms %0.3g, worst %0.3g cycles per sample (rms %0.1f kHz, %0.4f of the spacing); lag-16 sigma %0.3g, bound %0.3g, rms over bound %0.2f; %0d over 0.02/N, %0d over %0.0f sigma",
             n, snr_db, tally.records, tally.sent, mean, rms, tally.worst, rms * SAMPLE_RATE / 1.0e3,
             rms * n, sigma, bound, rms / bound, tally.over_tolerance, tally.over_deviations,
             CFO_DEVIATIONS);
  endfunction

endclass
