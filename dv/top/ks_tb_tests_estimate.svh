// =============================================================================
// ks_tb_tests_estimate.svh
// Estimate fallback and estimate failure
// =============================================================================

localparam int IRQ_EST_FALLBACK = 9;
localparam int IRQ_EST_FAILED   = 10;

// Binomial high-pass channel, (1 - z^-1)^8, which leaves the band within
// 0.11 of DC more than 60 dB under its mean
localparam int HIGH_PASS_ORDER  = 8;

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

    expect_interrupt(IRQ_EST_FAILED, IRQ_EST_FALLBACK);
    env.expect_counter(COUNT_EST_FAILURES, 3, 3, "CNT_EST_FAILURES");
    env.expect_counter(COUNT_EST_FALLBACKS, 0, 0, "CNT_EST_FALLBACKS");
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
    env.expect_counter(COUNT_HEADER_ERRORS, 0, 0, "CNT_HEADER_ERRORS");
    if (env.scoreboard.packets_ok != 3) begin
      env.scoreboard.fail($sformatf("%0d of 3 healthy packets ok", env.scoreboard.packets_ok));
    end
  endtask

endclass
