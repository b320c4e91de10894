// =============================================================================
// ks_tb_tests_prefix.svh
// Confirmation and timing on channels within the prefix
// =============================================================================

// Largest timing loss over the noise-to-signal power ratio, which holds the
// SINR cost of a start to 0.5 dB
localparam real SINR_LOSS_SHARE       = 0.12;

// Runs of each test and packets per run
localparam int  EQUAL_TAPS_RUNS       = 4;
localparam int  EQUAL_TAPS_RUN        = 6;
localparam int  EQUAL_TIMING_RUNS     = 3;
localparam int  EXP_PREFIX_RUN        = 8;
localparam int  TWO_ZEROS_PACKETS     = 12;
localparam int  WEAK_FIRST_RUNS       = 3;
localparam int  WEAK_FIRST_RUN        = 6;

// Two-zero channel, with zeros on both sides of the unit circle
localparam real TWO_ZEROS_SNR_DB      = 52.6;
localparam real TWO_ZEROS_RADIUS_LOW  = 0.95;
localparam real TWO_ZEROS_RADIUS_HIGH = 1.05;

class ks_tb_prefix_tests extends ks_tb_sync_tests;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_prefix(string name, output bit known);
    known = 1'b1;
    watch_records();
    case (name)
      "confirm_equal_taps":    equal_taps(6, EQUAL_TAPS_RUNS);
      "timing_equal_taps":     equal_taps(2, EQUAL_TIMING_RUNS);
      "confirm_exp_prefix":    exp_prefix();
      "confirm_two_zeros":     two_zeros();
      "timing_weak_first_512": weak_first_512();
      default:                 known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Timing loss against the SINR bound
  // ---------------------------------------------------------------------------
  // A packet without a matched record is judged at the nearest record, and
  // fails when there is none, because its start cannot be judged at all.
  function void check_sinr_bound(ks_tb_packet sent[$], string label, string notes[$]);
    foreach (sent[p]) begin
      ks_tb_packet packet = sent[p];
      ks_tb_expected entry = entry_of(packet);
      string note = p < notes.size() ? {", ", notes[p]} : "";
      real noise_ratio = 10.0 ** (-packet.pkt.snr_db / 10.0);
      real bound = SINR_LOSS_SHARE * noise_ratio;
      string matched = "matched";
      status_t record;
      int error;
      real loss;
      real cost_db;

      if (entry != null && entry.have_record) begin
        record = entry.item.record;
        error  = int'(record.timing) + env.source.reset_base - packet.air_fp_body;
      end else if (nearest_record(packet, record, error) && error >= -SHORT_LENGTH
                   && error <= packet.cfg.period()) begin
        matched = "nearest";
      end else begin
        $display("  %s packet %0d: no record%s, taps %s dB", label, packet.id, note,
                 packet.tap_profile());
        env.scoreboard.fail($sformatf("%s: no record, so its start cannot be held to the SINR bound",
                                      packet.describe()));
        continue;
      end

      loss    = packet.timing_loss(error);
      cost_db = 10.0 * $log10(1.0 + loss / noise_ratio);
      $display("  %s packet %0d: %s record tag %0d outcome %0d, start error %0d, timing loss %0.3g (bound %0.3g, %0.2f dB of SINR), record SNR %0.2f dB%s, taps %s dB",
               label, packet.id, matched, record.tag, record.outcome, error, loss, bound, cost_db,
               $signed(record.snr) / 256.0, note, packet.tap_profile());
      if (loss > bound) begin
        env.scoreboard.fail($sformatf(
            "%s: timing loss %0.3g at start error %0d over the SINR bound %0.3g, %0.2f dB of SINR (Lc %0d, L %0d, b %0d, %s record tag %0d timing %0d)",
            packet.describe(), loss, error, bound, cost_db, packet.taps.size(),
            packet.pkt.chan_len, packet.cfg.backoff, matched, record.tag, record.timing));
      end
    end
  endfunction

  task automatic send_checked(ks_tb_pkt_cfg list[$], string label, string notes[$]);
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    foreach (list[p]) outcomes.push_back(EXPECT_OK);
    env.send(list, outcomes, 512, 4096, sent);
    env.drain();
    check_sinr_bound(sent, label, notes);
  endtask

  function ks_tb_pkt_cfg prefix_packet(int modulation, int q, int length, int nsym,
                                       real snr_db, real cfo_hz);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    pkt.modulation = modulation;
    pkt.q          = q;
    pkt.chan_len   = length;
    pkt.nsym       = nsym;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.snr_db     = snr_db;
    pkt.cfo_hz     = cfo_hz;
    pkt.flat       = 1'b0;
    return pkt;
  endfunction

  // Three taps with zeros of the given radius on two subcarriers
  function cplx_array_t zero_pair_taps(int first, int second, int n, real radius);
    cplx_t zero_a = cscale(cexpj(2.0 * PI * first / n), radius);
    cplx_t zero_b = cscale(cexpj(2.0 * PI * second / n), radius);
    cplx_t rotation = cexpj(env.rng.range(-PI, PI));
    cplx_t taps[] = new[3];
    taps[0] = rotation;
    taps[1] = cmul(rotation, cscale(cadd(zero_a, zero_b), -1.0));
    taps[2] = cmul(rotation, cmul(zero_a, zero_b));
    return normalized(taps);
  endfunction

  function int data_subcarrier();
    return env.cfg.data_pos[env.rng.integer_in(0, env.cfg.data_count() - 1)];
  endfunction

  // ---------------------------------------------------------------------------
  // Equal taps in phase on one data subcarrier
  // ---------------------------------------------------------------------------
  // N = 64, C = 16, L = C - b, QPSK, Q = 0, two data symbols, 30 dB, no
  // CFO. Each run has its own tables and six channels of 4 to 8 taps. With
  // b = 6 a start up to 6 samples late costs nothing, and b = 2 leaves the
  // late starts a loss.
  task automatic equal_taps(int backoff, int runs);
    int total = 0;

    for (int run = 0; run < runs; run++) begin
      ks_tb_pkt_cfg list[$];
      string notes[$];

      env.configure(env.new_cfg(64, 16, backoff, 6, 2));
      for (int p = 0; p < EQUAL_TAPS_RUN; p++) begin
        ks_tb_pkt_cfg pkt = prefix_packet(MOD_QPSK, 0, 16 - backoff, 2, 30.0, 0.0);
        pkt.span = env.rng.integer_in(4, 8);
        pkt.peak = data_subcarrier();
        list.push_back(pkt);
        notes.push_back(pkt.channel_name());
      end
      send_checked(list, $sformatf("run %0d N=64 C=16 b=%0d L=%0d", run, backoff, 16 - backoff),
                   notes);
      total += list.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Exponential Rayleigh profiles over the prefix
  // ---------------------------------------------------------------------------
  // One run of eight packets at each N, with C of N/8 or N/4, b of 0 to 8
  // and L = C - b taps drawn on an exponential profile, 32 to 40 dB.
  task automatic exp_prefix();
    int sizes[4] = '{64, 128, 256, 512};
    int total = 0;

    foreach (sizes[s]) begin
      int n = sizes[s];
      int prefix = env.rng.coin() ? n / 4 : n / 8;
      int backoff = env.rng.integer_in(0, prefix / 2 < 8 ? prefix / 2 : 8);
      int length = prefix - backoff;
      ks_tb_pkt_cfg list[$];
      string notes[$];

      env.configure(env.new_cfg(n, prefix, backoff, n == 64 ? 6 : 16, n == 64 ? 2 : n / 32));
      for (int p = 0; p < EXP_PREFIX_RUN; p++) begin
        ks_tb_pkt_cfg pkt = prefix_packet(any_modulation(), 2 * env.rng.integer_in(0, 2), length,
                                          env.rng.integer_in(2, 3), env.rng.range(32.0, 40.0),
                                          env.rng.range(-100.0e3, 100.0e3));
        pkt.span  = length;
        pkt.decay = env.rng.range(0.1, 0.3) * length;
        list.push_back(pkt);
        notes.push_back(pkt.channel_name());
      end
      send_checked(list, $sformatf("N=%0d C=%0d b=%0d L=%0d", n, prefix, backoff, length), notes);
      total += list.size();
    end
    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Three taps with two zeros near the unit circle
  // ---------------------------------------------------------------------------
  // N = 256, C = 64, b = 21, L = 16, 256-QAM at 52.6 dB. The first zero lies
  // on a data subcarrier, and the second just above it or on another one.
  task automatic two_zeros();
    ks_tb_pkt_cfg list[$];
    string notes[$];

    env.configure(env.new_cfg(256, 64, 21, 16, 8));
    for (int p = 0; p < TWO_ZEROS_PACKETS; p++) begin
      ks_tb_pkt_cfg pkt = prefix_packet(MOD_QAM256, 2 * (p % 3), 16, 2, TWO_ZEROS_SNR_DB, 0.0);
      int first = data_subcarrier();
      int second = env.rng.coin() ? (first + env.rng.integer_in(1, 8)) % 256 : data_subcarrier();
      real radius = env.rng.range(TWO_ZEROS_RADIUS_LOW, TWO_ZEROS_RADIUS_HIGH);
      pkt.given_taps = zero_pair_taps(first, second, 256, radius);
      list.push_back(pkt);
      notes.push_back($sformatf("zeros of radius %0.3f on %0d and %0d", radius, first, second));
    end
    send_checked(list, "N=256 C=64 b=21 L=16", notes);
    env.expect_counter(COUNT_PACKETS, list.size(), list.size(), "CNT_PACKETS");
  endtask

  // ---------------------------------------------------------------------------
  // Weak first path at N = 512
  // ---------------------------------------------------------------------------
  // C = 64, b = 0, L = 64, Q = 2, 64-QAM, 16 pilots, 36 dB, CFO within 0.005
  // cycles per sample, three data symbols. Each run has a first path 3, 6
  // and 10 dB under a path 3 to 12 samples after it, twice.
  task automatic weak_first_512();
    real under[3] = '{3.0, 6.0, 10.0};
    int total = 0;

    for (int run = 0; run < WEAK_FIRST_RUNS; run++) begin
      ks_tb_pkt_cfg list[$];
      string notes[$];

      env.configure(env.new_cfg(512, 64, 0, 16, 16));
      for (int p = 0; p < WEAK_FIRST_RUN; p++) begin
        int delay = env.rng.integer_in(3, 12);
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

endclass
