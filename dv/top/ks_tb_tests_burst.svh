// =============================================================================
// ks_tb_tests_burst.svh
// Packets right behind long pattern bursts
// =============================================================================

// Link of every packet: 300 LSB RMS over 9.5 LSB RMS of noise
localparam real LONG_NOISE_RMS      = 9.5;
localparam real LONG_SNR_DB         = 30.0;

// Random draws
localparam int  LONG_DRAWS          = 8;
localparam int  LONG_GAP_LOW        = 5;
localparam int  LONG_GAP_HIGH       = 40;
localparam real LONG_CFO_LOW        = 0.3e6;
localparam real LONG_CFO_HIGH       = 1.0e6;
localparam real LONG_BURST_CFO_MAX  = 2.0e6;
localparam int  LONG_BAND_LOW[7]    = '{100, 260, 480, 680, 980, 1480, 1980};
localparam int  LONG_BAND_HIGH[7]   = '{140, 340, 520, 720, 1020, 1520, 2020};

// Noise ahead of each burst and behind each packet, and the cycles that a
// drain waits for a lost packet
localparam int  LONG_LEAD           = 1024;
localparam int  LONG_TAIL           = 4096;
localparam int  LONG_DRAIN          = 4096;

// Each case runs in four rounds, each with the burst starting in every lane
// of a beat. Whether the packet gets its own CFO and start depends on the lane
// and on the noise, so a single run misses most of these cases.
localparam int  LONG_ROUNDS         = 4;
localparam int  LONG_CYCLES         = 1000000;

// One packet behind its burst
typedef struct {
  int  n;
  int  prefix;
  int  backoff;
  int  length;
  bit  two_fp;
  int  modulation;
  int  nsym;
  int  burst;
  real burst_khz;
  int  gap;
  real packet_khz;
} burst_case_t;

class ks_tb_burst_tests extends ks_tb_stream_tests;

  function new(ks_tb_env env);
    super.new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_burst(string name, output bit known);
    known = 1'b1;
    watch_records();
    case (name)
      "burst_long": burst_long();
      default:      known = 1'b0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Packet right behind a long burst
  // ---------------------------------------------------------------------------
  // Each packet follows its own burst of one 16-sample constant-modulus
  // pattern at the packet's power and with a CFO of its own, and 5 to 40
  // samples of noise. The burst and the training form one plateau that
  // restarts acquisition, and the packet must still be received with its own
  // CFO and start.
  task automatic burst_long();
    burst_case_t cases[$];
    burst_case_t draws[$];
    int total = 0;

    env.watchdog.limit   = LONG_CYCLES;
    env.noise_rms        = LONG_NOISE_RMS;
    env.source.noise_rms = LONG_NOISE_RMS;
    env.programmer.sync_energy = {CLOSE_STEP_THRESH,
                                  16'(round_int(4.0 * LONG_NOISE_RMS * LONG_NOISE_RMS))};
    env.programmer.sync_detect = {CLOSE_XCORR_THRESH, CLOSE_AUTO_THRESH};
    env.programmer.sync_search = CLOSE_SEARCH;

    // Fixed cases: N, C, b, L, two full-pilot symbols, modulation, data symbols,
    // burst length and CFO in kHz, noise length and packet CFO in kHz
    cases.push_back(fixed_case( 64,  8, 1,  5, 1'b1, MOD_QPSK,   4,  684,  -528.6,  5,  528.6));
    cases.push_back(fixed_case( 64,  8, 1,  7, 1'b0, MOD_QAM256, 1, 1497,  -565.0, 11,  565.0));
    cases.push_back(fixed_case( 64,  8, 1,  7, 1'b0, MOD_QAM256, 2, 1993,  -409.0, 24,  699.0));
    cases.push_back(fixed_case(128, 16, 2, 14, 1'b0, MOD_BPSK,   2, 1994,   866.0, 12,  362.0));
    cases.push_back(fixed_case(128, 16, 7,  9, 1'b1, MOD_QAM64,  2,  715, -1841.0, 22,  855.0));
    cases.push_back(fixed_case( 64, 16, 9,  7, 1'b0, MOD_QAM256, 2,  700, -1924.0, 24, -735.0));

    foreach (cases[c]) begin
      for (int round = 0; round < LONG_ROUNDS; round++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          send_behind_burst(cases[c],
                            $sformatf("case %0d round %0d lane %0d", c + 1, round, lane), lane);
          total++;
        end
      end
    end

    // One draw in each band of burst lengths, then more in the second band
    for (int d = 0; d < LONG_DRAWS; d++) draws.push_back(draw_case(d < 7 ? d : 1));
    foreach (draws[d]) begin
      send_behind_burst(draws[d], $sformatf("draw %0d", d + 1),
                        env.rng.integer_in(0, LANES - 1));
      total++;
    end

    env.expect_counter(COUNT_PACKETS, total, total, "CNT_PACKETS");
    env.expect_counter(COUNT_DROPS, 0, 0, "CNT_DROPS");
  endtask

  function burst_case_t fixed_case(int n, int prefix, int backoff, int length, bit two_fp,
                                   int modulation, int nsym, int burst, real burst_khz, int gap,
                                   real packet_khz);
    burst_case_t item;
    item.n          = n;
    item.prefix     = prefix;
    item.backoff    = backoff;
    item.length     = length;
    item.two_fp     = two_fp;
    item.modulation = modulation;
    item.nsym       = nsym;
    item.burst      = burst;
    item.burst_khz  = burst_khz;
    item.gap        = gap;
    item.packet_khz = packet_khz;
    return item;
  endfunction

  // Random packet behind a burst whose length lies in the given band
  function burst_case_t draw_case(int band);
    int sizes[3] = '{64, 128, 256};
    burst_case_t item;
    real cfo = env.rng.range(LONG_CFO_LOW, LONG_CFO_HIGH) * (env.rng.coin() ? 1.0 : -1.0);

    item.n          = sizes[env.rng.integer_in(0, 2)];
    item.prefix     = env.rng.coin() ? item.n / 4 : item.n / 8;
    item.backoff    = env.rng.integer_in(0, item.prefix / 4);
    item.length     = item.prefix - item.backoff;
    item.two_fp     = env.rng.coin();
    item.modulation = env.rng.integer_in(MOD_BPSK, MOD_QAM256);
    item.nsym       = env.rng.integer_in(1, 4);
    item.burst      = env.rng.integer_in(LONG_BAND_LOW[band], LONG_BAND_HIGH[band]);
    item.gap        = env.rng.integer_in(LONG_GAP_LOW, LONG_GAP_HIGH);
    item.packet_khz = cfo / 1.0e3;
    item.burst_khz  = env.rng.coin() ? -item.packet_khz :
        env.rng.range(-LONG_BURST_CFO_MAX, LONG_BURST_CFO_MAX) / 1.0e3;
    return item;
  endfunction

  // Burst, noise and packet in a stream of their own, with fresh tables. The
  // burst's first sample lies in the given lane of its beat.
  task automatic send_behind_burst(burst_case_t item, string label, int lane);
    int guard = item.n / 32;
    int pilots = item.n == 64 ? 6 : item.n / 16;
    ks_tb_channel channel;
    ks_tb_pkt_cfg pkt;
    ks_tb_packet packet;
    ks_tb_packet sent[$];
    expect_e outcomes[$];
    string notes[$];
    cplx_t pattern[] = new[PATTERN_LENGTH];

    env.configure(env.new_cfg(item.n, item.prefix, item.backoff, pilots, guard));
    pkt = env.new_pkt();
    pkt.modulation = item.modulation;
    pkt.q          = 0;
    pkt.chan_len   = item.length;
    pkt.two_fp     = item.two_fp;
    pkt.nsym       = item.nsym;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.snr_db     = LONG_SNR_DB;
    pkt.cfo_hz     = item.packet_khz * 1.0e3;
    pkt.scenario   = SCENARIO_BURST_BEFORE;
    packet = env.tx.build(pkt);

    foreach (pattern[i]) pattern[i] = cexpj(env.rng.range(-PI, PI));
    channel = new(env.rng, env.noise_rms);
    channel.append_silence(LONG_LEAD + lane);
    append_turning_burst(channel, item.burst, pkt.snr_db, item.burst_khz * 1.0e3, pattern);
    channel.append_silence(item.gap);
    channel.append_packet(packet);
    channel.append_silence(MIN_GAP + LONG_TAIL);
    channel.finish();
    env.packets = env.tx.count;

    sent.push_back(packet);
    outcomes.push_back(EXPECT_OK);
    notes.push_back($sformatf("%s, burst %0d at %0.1f kHz, gap %0d", label, item.burst,
                              item.burst_khz, item.gap));
    $display("[%0d] %s: packet %0d behind a burst of %0d samples at %0.1f kHz and %0d samples of noise",
             env.vif.cycle, label, packet.id, item.burst, item.burst_khz, item.gap);
    env.play(channel, sent, outcomes);
    env.drain(LONG_DRAIN);
    check_starts(sent, $sformatf("N=%0d C=%0d b=%0d", item.n, item.prefix, item.backoff), notes);
    show_cfo(sent, notes);
    retire_finished();
  endtask

  // The pattern burst of the channel, turned by a CFO of its own from a
  // random phase
  function void append_turning_burst(ks_tb_channel channel, int count, real snr_db, real cfo_hz,
                                     cplx_t pattern[]);
    real amplitude = channel.noise_rms * from_db20(snr_db);
    real phase = env.rng.range(-PI, PI);
    real step = 2.0 * PI * cfo_hz / SAMPLE_RATE;
    int start = channel.length();

    channel.append_silence(count);
    for (int i = 0; i < count; i++) begin
      cplx_t rotation = cscale(cexpj(phase + step * i), amplitude);
      channel.air[start + i] = cadd(channel.air[start + i],
                                    cmul(pattern[i % pattern.size()], rotation));
    end
  endfunction

endclass
