// =============================================================================
// ks_tb_tests_window.svh
// Estimator window placement tests
// =============================================================================

// A path 10 dB under one 40 samples after it at N = 512
localparam real FAR_PATH_UNDER_DB   = 10.0;
localparam int  FAR_PATH_DELAY      = 40;

// A path 10 dB under the main path, ahead of it by 6 samples or by b + 6
localparam real EARLY_PATH_UNDER_DB = 10.0;
localparam int  EARLY_PATH_TAP      = 6;

// First paths that the synchronizer can miss, in dB under the strong path.
// A start on the strong path loses at most about 6e-4 of the channel energy.
localparam real FAINT_UNDER_512_DB  = 20.0;
localparam real FAINT_UNDER_128_DB  = 26.0;

// Low-SNR placement case
localparam real LOW_SNR_DB[3]       = '{8.0, 10.0, 12.0};
localparam real LOW_PATH_UNDER_DB   = 6.0;

class ks_tb_window_tests extends ks_tb_tests;

  // Start errors and window starts reached, for the summary
  int offset_low;
  int offset_high;
  int start_low;
  int start_high;
  int placed;

  function new(ks_tb_env env);
    super.new(env);
    offset_low  = 0;
    offset_high = 0;
    start_low   = 0;
    start_high  = 0;
    placed      = 0;
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_window(string name, output bit known);
    known = 1'b1;
    case (name)
      "window_far_path":   far_path();
      "window_before_fft": before_fft();
      "window_offsets":    offsets();
      "window_low_snr":    low_snr();
      default:             known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Channels and packets
  // ---------------------------------------------------------------------------
  function cplx_array_t normalized(cplx_t taps[]);
    real total = 0.0;
    foreach (taps[t]) total += cabs2(taps[t]);
    foreach (taps[t]) taps[t] = cscale(taps[t], 1.0 / $sqrt(total));
    return taps;
  endfunction

  // A first path under_db under a unit path lead samples after it, then tail
  // Rayleigh taps that fall by 3 dB each
  function cplx_array_t lead_path_taps(real under_db, int lead, int tail);
    cplx_t taps[] = new[lead + 1 + tail];
    foreach (taps[t]) taps[t] = cx(0.0);
    taps[0]    = cscale(cexpj(env.rng.range(-PI, PI)), from_db20(-under_db));
    taps[lead] = cexpj(env.rng.range(-PI, PI));
    for (int i = 1; i <= tail; i++) taps[lead + i] = env.rng.cgauss(10.0 ** (-0.3 * i));
    return normalized(taps);
  endfunction

  // Exponential Rayleigh profile over count taps
  function cplx_array_t short_taps(int count);
    cplx_t taps[] = new[count];
    for (int t = 0; t < count; t++) taps[t] = env.rng.cgauss($exp(-t / 1.5));
    return normalized(taps);
  endfunction

  function ks_tb_pkt_cfg placement_packet(int modulation, int q, int length, real snr_db,
                                          cplx_t taps[]);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    pkt.modulation = modulation;
    pkt.q          = q;
    pkt.two_fp     = env.rng.coin();
    pkt.chan_len   = length;
    pkt.nsym       = 3;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.llr_scale  = env.rng.integer_in(32, 128);
    pkt.snr_db     = snr_db;
    pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
    pkt.flat       = 1'b0;
    pkt.given_taps = taps;
    return pkt;
  endfunction

  function ks_tb_expected entry_of(ks_tb_packet packet);
    foreach (env.scoreboard.expected[i]) begin
      if (env.scoreboard.expected[i].packet == packet) return env.scoreboard.expected[i];
    end
    return null;
  endfunction

  // Start error, placement and timing loss of every packet with a record
  function void check_placement(ks_tb_packet sent[$], string label, string notes[$]);
    foreach (sent[p]) begin
      ks_tb_packet packet = sent[p];
      ks_tb_expected entry = entry_of(packet);
      string note = p < notes.size() ? {", ", notes[p]} : "";
      status_t record;
      int error;
      int first_start;
      int last_start;
      real missed;
      real weighted;
      real loss;
      real bound = ks_tb_scoreboard::timing_bound(packet);

      if (entry == null || !entry.have_record) begin
        $display("  %s packet %0d: no matched record%s", label, packet.id, note);
        continue;
      end
      record = entry.item.record;
      error  = int'(record.timing) + env.source.reset_base - packet.air_fp_body;
      loss   = packet.timing_detail(error, missed, weighted, first_start, last_start);
      if (placed == 0 || -error < offset_low) offset_low = -error;
      if (placed == 0 || -error > offset_high) offset_high = -error;
      if (placed == 0 || last_start < start_low) start_low = last_start;
      if (placed == 0 || last_start > start_high) start_high = last_start;
      placed++;
      $display("  %s packet %0d: start error %0d, first path at tap %0d, best window start %0d to %0d, timing loss %0.3g (missed %0.3g, outside the prefix %0.3g, bound %0.2g), outcome %0d, SNR %0.2f dB%s",
               label, packet.id, error, packet.cfg.backoff - error, first_start, last_start, loss,
               missed, weighted, bound, record.outcome, $signed(record.snr) / 256.0, note);
      if (loss > bound) begin
        env.scoreboard.fail($sformatf(
            "%s: start error %0d puts the first path at tap %0d, timing loss %0.3g over %0.3g (missed %0.3g, outside the prefix %0.3g, taps %s dB)",
            packet.describe(), error, packet.cfg.backoff - error, loss, bound, missed,
            weighted, packet.tap_profile()));
      end
    end
  endfunction

  function void show_offsets(string label);
    $display("%s: %0d packets placed, first path from %0d to %0d taps off tap b, latest best window start from %0d to %0d",
             label, placed, offset_low, offset_high, start_low, start_high);
  endfunction

  // ---------------------------------------------------------------------------
  // A path 10 dB under one 40 samples after it
  // ---------------------------------------------------------------------------
  // A start on the later path puts the first path at tap -32, outside every
  // candidate window, so the packet is received only when the start lies
  // near the first path.
  task automatic far_path();
    int modulations[2] = '{MOD_QAM16, MOD_QAM64};
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    string notes[$];

    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    for (int p = 0; p < 6; p++) begin
      list.push_back(placement_packet(modulations[p % 2], 2 * (p % 3), 56, 30.0,
                                      lead_path_taps(FAR_PATH_UNDER_DB, FAR_PATH_DELAY, 0)));
      outcomes.push_back(EXPECT_OK);
      notes.push_back($sformatf("path %0.0f dB under one %0d later", FAR_PATH_UNDER_DB,
                                FAR_PATH_DELAY));
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    check_placement(sent, "N=512 C=64 b=8", notes);
    show_offsets("window far path");
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // A weak path ahead of the FFT window
  // ---------------------------------------------------------------------------
  // N = 64, C = 16, b = 4, L = 12. With the start taken on the main path, a
  // weak path 6 samples ahead lies at tap -2 and one b + 6 ahead at tap -6,
  // and on that path the FFT window holds samples of the next symbol.
  task automatic before_fft();
    int backoff = 4;
    int leads[2] = '{EARLY_PATH_TAP, EARLY_PATH_TAP + backoff};
    int modulations[2] = '{MOD_QAM16, MOD_QAM64};
    ks_tb_pkt_cfg list[$];
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    string notes[$];

    env.configure(env.new_cfg(64, 16, backoff, 6, 2));
    foreach (leads[g]) begin
      for (int p = 0; p < 6; p++) begin
        list.push_back(placement_packet(modulations[p % 2], 2 * (p % 3), 12, 35.0,
                                        lead_path_taps(EARLY_PATH_UNDER_DB, leads[g], 0)));
        outcomes.push_back(EXPECT_OK);
        notes.push_back($sformatf("path %0.0f dB under, %0d ahead", EARLY_PATH_UNDER_DB,
                                  leads[g]));
      end
    end
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    check_placement(sent, "N=64 C=16 b=4", notes);
    show_offsets("window before the FFT window");
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Placement offsets at N = 512 and N = 128
  // ---------------------------------------------------------------------------
  // Weak first paths 3 to 12 samples ahead of a strong one move the start
  // late when they are missed, and faint ones 13 to 16 ahead move it late by
  // that much. Short channels behind a back-off of 8 or 16 take the latest
  // window that holds them, which starts at b, and an early start needs a
  // later one.
  task automatic offsets();
    int sizes[4] = '{512, 512, 128, 128};
    int prefixes[4] = '{64, 64, 32, 32};
    int backoffs[4] = '{0, 16, 4, 8};
    int lengths[4] = '{64, 8, 28, 8};
    real under[3] = '{3.0, 6.0, 10.0};
    int modulations[2] = '{MOD_QAM16, MOD_QAM64};
    int total = 0;

    foreach (sizes[s]) begin
      int n = sizes[s];
      bit long_window = lengths[s] + backoffs[s] == prefixes[s];
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];
      string notes[$];

      env.configure(env.new_cfg(n, prefixes[s], backoffs[s], 16, n / 32));
      if (long_window) begin
        int tail = n == 512 ? 7 : 3;
        real faint = n == 512 ? FAINT_UNDER_512_DB : FAINT_UNDER_128_DB;

        // Weak first paths
        for (int p = 0; p < 6; p++) begin
          int lead = env.rng.integer_in(3, 12);
          list.push_back(placement_packet(modulations[p % 2], 2 * (p % 3), lengths[s], 36.0,
                                          lead_path_taps(under[p / 2], lead, tail)));
          notes.push_back($sformatf("first path %0.0f dB under, %0d ahead", under[p / 2], lead));
        end

        // Faint first paths
        for (int p = 0; p < 3; p++) begin
          int lead = 13 + p + env.rng.integer_in(0, 1);
          list.push_back(placement_packet(modulations[p % 2], 2 * p, lengths[s], 36.0,
                                          lead_path_taps(faint, lead, tail)));
          notes.push_back($sformatf("first path %0.0f dB under, %0d ahead", faint, lead));
        end
      end else begin

        // Short channels
        for (int p = 0; p < 3; p++) begin
          int count = p + 1;
          list.push_back(placement_packet(modulations[p % 2], 2 * p, lengths[s], 36.0,
                                          short_taps(count)));
          notes.push_back($sformatf("%0d taps", count));
        end
      end
      foreach (list[p]) outcomes.push_back(EXPECT_OK);
      env.send(list, outcomes, 512, 4096, sent);
      env.drain();
      check_placement(sent, $sformatf("N=%0d C=%0d b=%0d L=%0d", n, prefixes[s], backoffs[s],
                                      lengths[s]), notes);
      total += list.size();
    end
    show_offsets("window offsets");
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Placement at 8 to 12 dB
  // ---------------------------------------------------------------------------
  // QPSK on a path 6 dB under the main path and ahead of it. A packet ends
  // ok, or with a header error where the reference does not decode the
  // header either, or as the model's estimate checks allow.
  task automatic low_snr();
    int sizes[2] = '{64, 512};
    int total = 0;

    foreach (sizes[s]) begin
      int n = sizes[s];
      int prefix = n == 64 ? 16 : 64;
      int backoff = n == 64 ? 4 : 8;
      int lead = n == 64 ? 4 : 8;
      int rounds = n == 64 ? 3 : 1;
      ks_tb_pkt_cfg list[$];
      expect_e outcomes[$];
      ks_tb_packet sent[$];
      string notes[$];
      ks_tb_channel channel;

      env.configure(env.new_cfg(n, prefix, backoff, n == 64 ? 6 : 16, n == 64 ? 2 : 16));
      for (int round = 0; round < rounds; round++) begin
        foreach (LOW_SNR_DB[i]) begin
          int q = 2 * ((round + i) % 3);
          list.push_back(placement_packet(MOD_QPSK, q, prefix - backoff, LOW_SNR_DB[i],
                                          lead_path_taps(LOW_PATH_UNDER_DB, lead,
                                                         n == 64 ? 1 : 3)));
          outcomes.push_back(EXPECT_OK);
          notes.push_back($sformatf("path %0.0f dB under, %0d ahead", LOW_PATH_UNDER_DB, lead));
        end
      end

      // A header error is accepted here and checked against the reference below
      channel = env.compose(list, 512, 4096, sent);
      fork
        env.play(channel, sent, outcomes);
        foreach (sent[p]) begin
          ks_tb_expected entry = entry_of(sent[p]);
          while (entry == null) begin
            @(posedge env.vif.clk);
            entry = entry_of(sent[p]);
          end
          entry.also_accepted.push_back(OUT_HEADER_ERROR);
        end
      join
      env.drain();
      check_placement(sent, $sformatf("N=%0d C=%0d b=%0d", n, prefix, backoff), notes);
      check_header_errors(sent);
      total += list.size();
    end
    show_offsets("window low SNR");
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

  function void check_header_errors(ks_tb_packet sent[$]);
    foreach (sent[p]) begin
      ks_tb_expected entry = entry_of(sent[p]);
      ks_tb_reception reference;
      if (entry == null || !entry.have_record) continue;
      if (entry.item.record.outcome != OUT_HEADER_ERROR) continue;
      reference = env.scoreboard.receive(entry, 1'b1, 1'b1);
      $display("  %s: header error, the reference header is %s", sent[p].describe(),
               reference.header_valid ? "valid" : "not valid");
      if (reference.header_valid) begin
        env.scoreboard.fail($sformatf("%s: header error where the reference decodes nsym %0d flags %0d",
                                      sent[p].describe(), reference.nsym, reference.flags));
      end
    end
  endfunction

endclass
