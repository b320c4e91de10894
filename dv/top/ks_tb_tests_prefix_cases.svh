// =============================================================================
// ks_tb_tests_prefix_cases.svh
// Directed channel cases within the prefix
// =============================================================================

// Noise floor of the cases, which puts a 30 dB packet at 300 LSB rms
localparam real CASE_NOISE_RMS        = 9.5;

// Packets and runs
localparam int  CASE_EXP_128_RUN      = 8;
localparam int  CASE_EXP_LONG_RUN     = 8;
localparam int  CASE_WEAK_FIRST_RUN   = 12;
localparam int  CASE_EQUAL_RUNS       = 4;
localparam int  CASE_FIRST_PATH_RUNS  = 6;

// Exponential profiles of the N = 128 confirmation case
localparam int  CASE_SHORT_TAPS       = 17;
localparam real CASE_SHORT_SPAN_DB    = 12.4;
localparam real CASE_SHORT_SNR_DB     = 38.6;
localparam real CASE_SHORT_CFO        = -1.5e-3;
localparam int  CASE_FULL_TAPS        = 29;
localparam real CASE_FULL_SPAN_DB     = 19.9;
localparam real CASE_FULL_SNR_DB      = 39.9;

// Long exponential profile at N = 512
localparam int  CASE_LONG_TAPS        = 55;
localparam real CASE_LONG_SPAN_DB     = 14.5;
localparam real CASE_LONG_SNR_DB      = 38.6;

// Weak first path at N = 64
localparam int  CASE_WEAK_TAPS        = 5;
localparam real CASE_WEAK_SPAN_DB     = 12.2;
localparam real CASE_WEAK_UNDER_DB    = 14.0;
localparam real CASE_WEAK_SNR_DB      = 37.8;

class ks_tb_prefix_case_tests extends ks_tb_prefix_tests;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_prefix_cases(string name, output bit known);
    known = name inside {"confirm_equal_taps_thresh", "timing_weak_first_512_thresh",
                         "confirm_exp_128", "timing_exp_long", "timing_weak_first_64",
                         "timing_equal_taps_7"};
    if (!known) return;
    watch_records();
    case_settings();
    case (name)
      "confirm_equal_taps_thresh":    equal_taps(6, EQUAL_TAPS_RUNS);
      "timing_weak_first_512_thresh": weak_first_512_cases();
      "confirm_exp_128":              exp_128();
      "timing_exp_long":              exp_long();
      "timing_weak_first_64":         weak_first_64();
      "timing_equal_taps_7":          equal_taps_7();
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Synchronizer settings and noise floor
  // ---------------------------------------------------------------------------
  // The settings are written by the next configure, so this must run before it.
  task automatic case_settings();
    real noise_power = CASE_NOISE_RMS * CASE_NOISE_RMS;
    env.noise_rms        = CASE_NOISE_RMS;
    env.source.noise_rms = CASE_NOISE_RMS;
    env.programmer.sync_energy = {CLOSE_STEP_THRESH, 16'(round_int(4.0 * noise_power))};
    env.programmer.sync_detect = {CLOSE_XCORR_THRESH, CLOSE_AUTO_THRESH};
    env.programmer.sync_search = CLOSE_SEARCH;
  endtask

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  // Rayleigh taps whose mean power falls by span_db from the first tap to the last
  function cplx_array_t exp_profile_taps(int count, real span_db);
    cplx_t taps[] = new[count];
    real decay = (count - 1) / (span_db / 10.0 * $ln(10.0));
    for (int t = 0; t < count; t++) taps[t] = env.rng.cgauss($exp(-t / decay));
    return normalized(taps);
  endfunction

  static function int strongest_tap(cplx_t taps[]);
    int strongest = 0;
    foreach (taps[t]) if (cabs2(taps[t]) > cabs2(taps[strongest])) strongest = t;
    return strongest;
  endfunction

  // ---------------------------------------------------------------------------
  // Weak first path at N = 512
  // ---------------------------------------------------------------------------
  // The channels of weak_first_512 in six runs. The last packet of each run
  // has its first path 10 dB under a path 8 samples after it.
  task automatic weak_first_512_cases();
    real under[3] = '{3.0, 6.0, 10.0};
    int total = 0;

    for (int run = 0; run < CASE_FIRST_PATH_RUNS; run++) begin
      ks_tb_pkt_cfg list[$];
      string notes[$];

      env.configure(env.new_cfg(512, 64, 0, 16, 16));
      for (int p = 0; p < WEAK_FIRST_RUN; p++) begin
        int delay = p == WEAK_FIRST_RUN - 1 ? 8 : env.rng.integer_in(3, 12);
        ks_tb_pkt_cfg pkt = prefix_packet(MOD_QAM64, 2, 64, 3, 36.0,
                                          env.rng.range(-0.005, 0.005) * SAMPLE_RATE);
        pkt.given_taps = first_path_taps(under[p % 3], delay);
        list.push_back(pkt);
        notes.push_back($sformatf("first path %0.0f dB under a path %0d later", under[p % 3],
                                  delay));
      end
      send_checked(list, $sformatf("run %0d N=512 C=64 b=0 L=64", run), notes);
      total += list.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Exponential profiles at N = 128
  // ---------------------------------------------------------------------------
  // C = 32, b = 3, L = 29, 16 pilots. Eight packets on 17 taps at a CFO of
  // -1.5e-3 cycles per sample and eight on 29 taps.
  task automatic exp_128();
    ks_tb_pkt_cfg list[$];
    string notes[$];

    env.configure(env.new_cfg(128, 32, 3, 16, 4));
    for (int p = 0; p < 2 * CASE_EXP_128_RUN; p++) begin
      bit shorter = p < CASE_EXP_128_RUN;
      int count = shorter ? CASE_SHORT_TAPS : CASE_FULL_TAPS;
      real span_db = shorter ? CASE_SHORT_SPAN_DB : CASE_FULL_SPAN_DB;
      ks_tb_pkt_cfg pkt = prefix_packet(MOD_QPSK, 2 * (p % 3), 29, 2,
                                        shorter ? CASE_SHORT_SNR_DB : CASE_FULL_SNR_DB,
                                        shorter ? CASE_SHORT_CFO * SAMPLE_RATE : 0.0);
      pkt.given_taps = exp_profile_taps(count, span_db);
      list.push_back(pkt);
      notes.push_back($sformatf("%0d taps over %0.1f dB", count, span_db));
    end
    send_checked(list, "N=128 C=32 b=3 L=29", notes);
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Long exponential profile at N = 512
  // ---------------------------------------------------------------------------
  // C = 64, b = 7, L = 57, BPSK, 16 pilots. A profile is drawn again until its
  // first tap is the strongest.
  task automatic exp_long();
    ks_tb_pkt_cfg list[$];
    string notes[$];

    env.configure(env.new_cfg(512, 64, 7, 16, 16));
    for (int p = 0; p < CASE_EXP_LONG_RUN; p++) begin
      ks_tb_pkt_cfg pkt = prefix_packet(MOD_BPSK, 0, 57, 2, CASE_LONG_SNR_DB, 0.0);
      do pkt.given_taps = exp_profile_taps(CASE_LONG_TAPS, CASE_LONG_SPAN_DB);
      while (strongest_tap(pkt.given_taps) != 0);
      list.push_back(pkt);
      notes.push_back($sformatf("%0d taps over %0.1f dB, first the strongest", CASE_LONG_TAPS,
                                CASE_LONG_SPAN_DB));
    end
    send_checked(list, "N=512 C=64 b=7 L=57", notes);
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Weak first path at N = 64
  // ---------------------------------------------------------------------------
  // C = 8, b = 0, L = 8, QPSK, Q = 2, 6 pilots. The first of five taps is set
  // 14 dB under the strongest of the others.
  task automatic weak_first_64();
    ks_tb_pkt_cfg list[$];
    string notes[$];

    env.configure(env.new_cfg(64, 8, 0, 6, 2));
    for (int p = 0; p < CASE_WEAK_FIRST_RUN; p++) begin
      ks_tb_pkt_cfg pkt = prefix_packet(MOD_QPSK, 2, 8, 2, CASE_WEAK_SNR_DB, 0.0);
      cplx_t taps[] = exp_profile_taps(CASE_WEAK_TAPS, CASE_WEAK_SPAN_DB);
      int strongest;

      taps[0] = cx(0.0);
      strongest = strongest_tap(taps);
      taps[0] = cscale(cexpj(env.rng.range(-PI, PI)),
                       $sqrt(cabs2(taps[strongest])) * from_db20(-CASE_WEAK_UNDER_DB));
      pkt.given_taps = normalized(taps);
      list.push_back(pkt);
      notes.push_back($sformatf("first tap %0.0f dB under tap %0d", CASE_WEAK_UNDER_DB,
                                strongest));
    end
    send_checked(list, "N=64 C=8 b=0 L=8", notes);
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Seven and eight equal taps at N = 64
  // ---------------------------------------------------------------------------
  // C = 16, QPSK, Q = 0, 6 pilots, 30 dB, no CFO. Seven taps at b = 1, L = 15
  // and eight at b = 6, L = 10, in four runs of six packets with their own
  // tables each.
  task automatic equal_taps_7();
    int backoffs[2] = '{1, 6};
    int counts[2] = '{7, 8};
    int total = 0;

    foreach (backoffs[s]) begin
      for (int run = 0; run < CASE_EQUAL_RUNS; run++) begin
        ks_tb_pkt_cfg list[$];
        string notes[$];

        env.configure(env.new_cfg(64, 16, backoffs[s], 6, 2));
        for (int p = 0; p < EQUAL_TAPS_RUN; p++) begin
          ks_tb_pkt_cfg pkt = prefix_packet(MOD_QPSK, 0, 16 - backoffs[s], 2, 30.0, 0.0);
          pkt.span = counts[s];
          pkt.peak = data_subcarrier();
          list.push_back(pkt);
          notes.push_back(pkt.channel_name());
        end
        send_checked(list, $sformatf("run %0d N=64 C=16 b=%0d L=%0d", run, backoffs[s],
                                     16 - backoffs[s]), notes);
        total += list.size();
      end
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

endclass
