// =============================================================================
// ks_tb_config.svh
// Static settings, tables and per-packet settings
// =============================================================================

localparam int SHORT_PERIOD     = 16;
localparam int SHORT_REPEATS    = 64;
localparam int SHORT_LENGTH     = SHORT_PERIOD * SHORT_REPEATS;
localparam int MIN_GAP          = 3072;
localparam int GAIN_NOMINAL     = 32;
localparam int HEADER_BITS      = 24;
localparam int HEADER_FIELD     = 10;
localparam int SAMPLE_PEAK      = 2047;
localparam int EXPONENT_MAX     = 3;
localparam int LLR_MAX          = 31;
localparam int BUILD_LATENCY[2] = '{640, 784};
localparam real CFO_RANGE      = 5.0e6;

// Above N = 64 the timing rule of interface.rst Section 5 can pick a sidelobe
// up to 15 lags before the first path, so channels are kept this far inside
// the window unless a test wants the edge
localparam int EARLY_LAGS       = 15;

typedef enum int {
  HEADER_GOOD,
  HEADER_BAD_CRC,
  HEADER_NSYM_ZERO,
  HEADER_NSYM_OVER
} header_fault_e;

// Scenario a packet was sent for, recorded by the cover points
typedef enum int {
  SCENARIO_NONE,
  SCENARIO_BACK_TO_BACK,
  SCENARIO_LONG_BACK_TO_BACK,
  SCENARIO_STORE_DEPTH,
  SCENARIO_STRONGER_SECOND,
  SCENARIO_BURST_BEFORE,
  SCENARIO_BUFFERED_SHORT,
  SCENARIO_BACKOFF,
  SCENARIO_ACCURACY
} scenario_e;

function automatic int bits_per_subcarrier(int modulation);
  case (modulation)
    MOD_BPSK:  return 1;
    MOD_QPSK:  return 2;
    MOD_QAM16: return 4;
    MOD_QAM64: return 6;
    default:   return 8;
  endcase
endfunction

// Axis scale d of the unit-energy constellation
function automatic real axis_scale(int modulation);
  int levels;
  if (modulation == MOD_BPSK) return 1.0;
  levels = 1 << (bits_per_subcarrier(modulation) / 2);
  return 1.0 / $sqrt(2.0 * (levels * levels - 1) / 3.0);
endfunction

function automatic string modulation_name(int modulation);
  case (modulation)
    MOD_BPSK:  return "BPSK";
    MOD_QPSK:  return "QPSK";
    MOD_QAM16: return "16-QAM";
    MOD_QAM64: return "64-QAM";
    default:   return "256-QAM";
  endcase
endfunction

function automatic int fft_shift(int n);
  case (n)
    64:      return 3;
    128:     return 4;
    256:     return 4;
    default: return 5;
  endcase
endfunction

// QPSK table code: bit 0 set for negative I, bit 1 for negative Q
function automatic cplx_t qpsk_value(int code);
  real scale = 1.0 / $sqrt(2.0);
  return cx(code[0] ? -scale : scale, code[1] ? -scale : scale);
endfunction

function automatic int qpsk_code(cplx_t value);
  return (value.re < 0.0 ? 1 : 0) | (value.im < 0.0 ? 2 : 0);
endfunction

// =============================================================================
// Static settings and tables
// =============================================================================
class ks_tb_static_cfg;

  int n;
  int log2n;
  int prefix;
  int backoff;
  int pilots;
  int max_nsym;
  int timeout;

  // Occupied table, pilot table, full-pilot table and sync reference
  int sc_kind[];
  int pilot_of[];
  int pilot_pos[];
  int pilot_code[];
  int fp_code[];
  int sync_ref[SYNC_REF_LEN];

  // Derived orders
  int data_pos[];
  int order[];

  function new(int n = 64, int prefix = 16, int backoff = 2, int pilots = 4);
    this.n        = n;
    this.log2n    = log2_int(n);
    this.prefix   = prefix;
    this.backoff  = backoff;
    this.pilots   = pilots;
    this.max_nsym = 255;
    this.timeout  = 16'hFFFF;
  endfunction

  function int period();
    return n + prefix;
  endfunction

  function int data_count();
    return data_pos.size();
  endfunction

  function string describe();
    return $sformatf("N=%0d C=%0d b=%0d P=%0d data=%0d", n, prefix, backoff, pilots,
                     data_count());
  endfunction

  // DC null, a guard of nulls each side of N/2, pilots spread over the
  // occupied band in frequency order from a random offset
  function void build_tables(ks_rng rng, int guard, bit dc_null = 1'b1);
    int occupied[$];
    real spacing;
    real offset;

    sc_kind  = new[n];
    pilot_of = new[n];
    fp_code  = new[n];
    foreach (sc_kind[k]) begin
      sc_kind[k]  = SC_DATA;
      pilot_of[k] = 0;
      fp_code[k]  = rng.integer_in(0, 3);
    end
    if (dc_null) sc_kind[0] = SC_NULL;
    for (int k = n / 2 - guard; k < n / 2 + guard; k++) sc_kind[k] = SC_NULL;

    for (int f = 0; f < n; f++) begin
      int k = (f + n / 2) % n;
      if (sc_kind[k] != SC_NULL) occupied.push_back(k);
    end
    spacing = real'(occupied.size()) / pilots;
    offset  = rng.range(0.0, spacing);
    for (int p = 0; p < pilots; p++) begin
      sc_kind[occupied[$rtoi(offset + p * spacing) % occupied.size()]] = SC_PILOT;
    end

    pilot_pos  = new[pilots];
    pilot_code = new[pilots];
    begin
      int index = 0;
      for (int k = 0; k < n; k++) begin
        if (sc_kind[k] == SC_PILOT) begin
          pilot_pos[index]  = k;
          pilot_code[index] = rng.integer_in(0, 3);
          pilot_of[k]       = index;
          index++;
        end
      end
    end
    derive();
  endfunction

  // Data positions, interleaver order and sync reference. Reference entries
  // from N on are drawn at random, because the design must ignore them. They
  // come from a generator seeded by the full-pilot table, so that the test's
  // own stream is the same at every reference length.
  function void derive();
    int data[$];
    int lower[$];
    int upper[$];
    int half_bits = log2n - 1;
    cplx_t spectrum[];
    cplx_t body[];
    longint unsigned tail_seed = 64'h9e3779b97f4a7c15;
    ks_rng tail;

    for (int k = 0; k < n; k++) if (sc_kind[k] == SC_DATA) data.push_back(k);
    data_pos = new[data.size()];
    foreach (data[i]) data_pos[i] = data[i];

    for (int r = 0; r < n / 2; r++) begin
      int k = bit_reverse(r, half_bits);
      if (sc_kind[k] == SC_DATA) lower.push_back(k);
      if (sc_kind[k + n / 2] == SC_DATA) upper.push_back(k + n / 2);
    end
    order = new[lower.size() + upper.size()];
    foreach (lower[i]) order[i] = lower[i];
    foreach (upper[i]) order[lower.size() + i] = upper[i];

    spectrum = new[n];
    foreach (spectrum[k]) spectrum[k] = qpsk_value(fp_code[k]);
    body = ks_fft::inverse(spectrum);
    foreach (fp_code[k]) tail_seed = tail_seed * 64'd6364136223846793005 + fp_code[k] + 1;
    tail = new(tail_seed);
    for (int i = 0; i < SYNC_REF_LEN; i++) begin
      sync_ref[i] = i < n ? qpsk_code(body[i]) : tail.integer_in(0, 3);
    end
  endfunction

  // One code in every reference entry from N on
  function void fill_sync_ref_tail(int code);
    for (int i = n; i < SYNC_REF_LEN; i++) sync_ref[i] = code;
  endfunction

  function int lower_data_count();
    int count = 0;
    foreach (data_pos[i]) if (data_pos[i] < n / 2) count++;
    return count;
  endfunction

endclass

// =============================================================================
// Per-packet settings and link conditions
// =============================================================================
class ks_tb_pkt_cfg;

  // Limits taken from the static settings before randomize
  int prefix;
  int backoff;
  int nsym_limit;

  rand int            modulation;
  rand int            q;
  rand int            chan_len;
  rand bit            two_fp;
  rand int            nsym;
  rand bit [1:0]      flags;
  rand int            llr_scale;

  // Link
  real           snr_db;
  real           pn_bandwidth;
  real           cfo_hz;
  real           drift;
  real           decay;
  bit            flat;
  bit            echo;
  real           echo_db;
  int            span;
  int            notch;
  int            peak;
  real           level_db;
  int            gap;
  header_fault_e fault;
  scenario_e     scenario;

  // Channel taps given by the test instead of drawn
  cplx_t         given_taps[];

  constraint c_modulation {modulation inside {[MOD_BPSK : MOD_QAM256]};}
  constraint c_q {q inside {0, 2, 4};}
  constraint c_length {chan_len inside {[1 : prefix - backoff]};}
  constraint c_nsym {nsym inside {[1 : nsym_limit]};}
  constraint c_scale {llr_scale inside {[16 : 255]};}

  function new(int prefix = 16, int backoff = 2, int nsym_limit = 255);
    this.prefix       = prefix;
    this.backoff      = backoff;
    this.nsym_limit   = nsym_limit;
    this.modulation   = MOD_QPSK;
    this.q            = 0;
    this.chan_len     = 1;
    this.two_fp       = 1'b0;
    this.nsym         = 2;
    this.flags        = 2'd0;
    this.llr_scale    = 64;
    this.snr_db       = 45.0;
    this.pn_bandwidth = 0.0;
    this.cfo_hz       = 0.0;
    this.drift        = 0.0;
    this.decay        = 4.0;
    this.flat         = 1'b1;
    this.echo         = 1'b0;
    this.echo_db      = -10.0;
    this.span         = 0;
    this.notch        = -1;
    this.peak         = -1;
    this.level_db     = 0.0;
    this.gap          = MIN_GAP;
    this.fault        = HEADER_GOOD;
    this.scenario     = SCENARIO_NONE;
  endfunction

  function int fp_count();
    return two_fp ? 2 : 1;
  endfunction

  function int bits();
    return bits_per_subcarrier(modulation);
  endfunction

  function pkt_set_t packet_set();
    pkt_set_t value;
    value.modulation = mod_e'(modulation);
    value.q_half     = q / 2;
    value.chan_len   = chan_len;
    value.two_fp     = two_fp;
    value.llr_scale  = llr_scale;
    return value;
  endfunction

  // Taps of the channel drawn, L unless set shorter
  function int channel_span();
    return span > 0 ? span : chan_len;
  endfunction

  function string channel_name();
    if (given_taps.size() > 0) return $sformatf("%0d given taps", given_taps.size());
    if (echo && notch >= 0) begin
      return $sformatf("echo=%0.1f dB at %0d, null on %0d", echo_db, channel_span() - 1, notch);
    end
    if (echo) return $sformatf("echo=%0.1f dB at %0d", echo_db, channel_span() - 1);
    if (peak >= 0) return $sformatf("%0d equal taps, in phase on %0d", channel_span(), peak);
    if (flat) return "flat";
    return $sformatf("decay=%0.1f over %0d", decay, channel_span());
  endfunction

  function string describe();
    return $sformatf(
        "%s Q=%0d L=%0d fp=%0d nsym=%0d flags=%0d scale=%0d SNR=%0.1f dB PN=%0.1f kHz CFO=%0.1f kHz %s gap=%0d",
        modulation_name(modulation), q, chan_len, fp_count(), nsym, flags, llr_scale, snr_db,
        pn_bandwidth / 1.0e3, cfo_hz / 1.0e3, channel_name(), gap);
  endfunction

endclass
