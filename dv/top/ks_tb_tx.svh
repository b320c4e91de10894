// =============================================================================
// ks_tb_tx.svh
// Header code, mapping, interleaver and packet transmitter
// =============================================================================

// =============================================================================
// Header code
// =============================================================================
class ks_tb_code;

  localparam int GEN_A = 'o133;
  localparam int GEN_B = 'o171;
  localparam int STATES = 64;

  // CRC-8, x^8 + x^2 + x + 1, initial 0xFF, no final inversion
  static function int crc8(int bits[], int count);
    int crc = 8'hFF;
    for (int i = 0; i < count; i++) begin
      int feedback = ((crc >> 7) & 1) ^ bits[i];
      crc = (crc << 1) & 8'hFF;
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  // Fields, CRC and tail in transmission order
  static function void header_bits(int nsym, int flags, ref int bits[], input bit bad_crc = 1'b0);
    int crc;
    bits = new[HEADER_BITS];
    foreach (bits[i]) bits[i] = 0;
    for (int i = 0; i < 8; i++) bits[i] = (nsym >> i) & 1;
    for (int i = 0; i < 2; i++) bits[8 + i] = (flags >> i) & 1;
    crc = crc8(bits, HEADER_FIELD);
    if (bad_crc) crc ^= 8'h10;
    for (int i = 0; i < 8; i++) bits[HEADER_FIELD + i] = (crc >> (7 - i)) & 1;
  endfunction

  static function int parity(int value);
    int result = 0;
    for (int b = 0; b < 7; b++) result ^= (value >> b) & 1;
    return result;
  endfunction

  // Rate 1/2, K=7; bit 6 of the window is the newest input
  static function void encode(int bits[], ref int coded[]);
    int state = 0;
    coded = new[2 * bits.size()];
    foreach (bits[i]) begin
      int window = (bits[i] << 6) | state;
      coded[2*i]     = parity(window & GEN_A);
      coded[2*i + 1] = parity(window & GEN_B);
      state = window >> 1;
    end
  endfunction

  // Soft Viterbi, positive metric towards one, terminated in state zero
  static function void decode(real metric[], ref int bits[]);
    int steps = metric.size() / 2;
    real score[STATES];
    real next_score[STATES];
    int choice[][STATES];
    int state;

    choice = new[steps];
    foreach (score[s]) score[s] = (s == 0) ? 0.0 : -1.0e30;
    for (int t = 0; t < steps; t++) begin
      foreach (next_score[s]) next_score[s] = -1.0e31;
      for (int s = 0; s < STATES; s++) begin
        for (int input_bit = 0; input_bit < 2; input_bit++) begin
          int window = (input_bit << 6) | s;
          int target = window >> 1;
          real branch = (parity(window & GEN_A) ? metric[2*t] : -metric[2*t])
                      + (parity(window & GEN_B) ? metric[2*t+1] : -metric[2*t+1]);
          if (score[s] + branch > next_score[target]) begin
            next_score[target]   = score[s] + branch;
            choice[t][target]    = s;
          end
        end
      end
      score = next_score;
    end

    bits  = new[steps];
    state = 0;
    for (int t = steps - 1; t >= 0; t--) begin
      bits[t] = (state >> 5) & 1;
      state = choice[t][state];
    end
  endfunction

endclass

// =============================================================================
// Constellation
// =============================================================================
function automatic int gray_to_index(int gray);
  int index = gray;
  for (int shift = gray >> 1; shift != 0; shift >>= 1) index ^= shift;
  return index;
endfunction

// Level (odd integer) of an axis from its bits, first bit most significant
function automatic int axis_level(int bits[], int first, int count);
  int gray = 0;
  for (int i = 0; i < count; i++) gray = (gray << 1) | bits[first + i];
  return 2 * gray_to_index(gray) - ((1 << count) - 1);
endfunction

function automatic cplx_t map_bits(int bits[], int modulation);
  int m = bits_per_subcarrier(modulation);
  real d = axis_scale(modulation);
  if (modulation == MOD_BPSK) return cx(bits[0] ? 1.0 : -1.0, 0.0);
  return cx(d * axis_level(bits, 0, m / 2), d * axis_level(bits, m / 2, m / 2));
endfunction

// Max-log metric of one axis bit, positive towards one
function automatic real axis_metric(real y, int count, int position);
  real best[2];
  best[0] = 1.0e30;
  best[1] = 1.0e30;
  for (int index = 0; index < (1 << count); index++) begin
    int  gray  = index ^ (index >> 1);
    int  value = (gray >> (count - 1 - position)) & 1;
    real level = 2 * index - ((1 << count) - 1);
    real error = (y - level) * (y - level);
    if (error < best[value]) best[value] = error;
  end
  return best[0] - best[1];
endfunction

// Where coded bit c of a data symbol sits: subcarrier, axis and bit of the axis
typedef struct {
  int subcarrier;
  bit imaginary;
  int position;
  int count;
} bit_place_t;

function automatic bit_place_t coded_bit_place(ks_tb_static_cfg cfg, int modulation, int c);
  bit_place_t place;
  int m = bits_per_subcarrier(modulation);
  int group = c / m;
  int slot = ((c % m) - (group % m) + m) % m;
  place.subcarrier = cfg.order[group];
  if (modulation == MOD_BPSK) begin
    place.imaginary = 1'b0;
    place.position  = 0;
    place.count     = 1;
  end else begin
    place.imaginary = slot >= m / 2;
    place.position  = slot % (m / 2);
    place.count     = m / 2;
  end
  return place;
endfunction

// =============================================================================
// Packet
// =============================================================================
// Guard of the estimator's window start, in taps
localparam int WINDOW_GUARD = 16;

class ks_tb_packet;

  ks_tb_static_cfg cfg;
  ks_tb_pkt_cfg    pkt;
  int              id;

  int              header[];
  int              header_coded[];
  int              header_nsym;
  int              coded[][];
  cplx_t           values[][];
  cplx_t           samples[];
  int              fp_body;
  int              symbols_sent;

  // Set when the packet is placed in the air stream
  int              air_start;
  int              air_fp_body;
  cplx_t           taps[];

  function int total_symbols();
    return pkt.fp_count() + 1 + symbols_sent;
  endfunction

  // Air index of the first body sample of symbol s (0 is the first full-pilot symbol)
  function int air_body(int s);
    return air_fp_body + s * cfg.period();
  endfunction

  // Air index of the last body sample of data symbol i (1 upward)
  function int air_data_end(int i);
    return air_body(pkt.fp_count() + i) + cfg.n - 1;
  endfunction

  // Timing loss of a start error samples late (negative for early): the
  // share of the channel energy that the best candidate window misses, plus
  // every path outside the prefix weighted by twice its distance over N
  function real timing_loss(int error);
    real missed;
    real weighted;
    int first_start;
    int last_start;
    return timing_detail(error, missed, weighted, first_start, last_start);
  endfunction

  // Timing loss with its two parts, each over the channel energy, and the
  // first and last window starts that miss the least
  function real timing_detail(int error, output real missed, output real weighted,
                              output int first_start, output int last_start);
    int n = cfg.n;
    int span = pkt.chan_len + cfg.backoff;
    real total = 0.0;
    real best = 1.0e30;

    weighted = 0.0;
    foreach (taps[d]) begin
      int t = d - error + cfg.backoff;
      real power = cabs2(taps[d]);
      total += power;
      if (t < 0) weighted += power * 2.0 * (-t) / n;
      else if (t > cfg.prefix) weighted += power * 2.0 * (t - cfg.prefix) / n;
    end

    // Best window, with the taps taken modulo N
    first_start = -WINDOW_GUARD;
    last_start  = -WINDOW_GUARD;
    for (int start = -WINDOW_GUARD; start <= WINDOW_GUARD; start++) begin
      real outside = 0.0;
      foreach (taps[d]) begin
        int offset = ((d - error + cfg.backoff - start) % n + n) % n;
        if (offset >= span) outside += cabs2(taps[d]);
      end
      if (outside < best - 1.0e-12 * total) begin
        best        = outside;
        first_start = start;
        last_start  = start;
      end else if (outside <= best + 1.0e-12 * total) begin
        last_start = start;
      end
    end

    if (total <= 0.0) begin
      missed = 1.0e30;
      return 1.0e30;
    end
    missed   = best / total;
    weighted = weighted / total;
    return missed + weighted;
  endfunction

  // Tap powers in dB against the strongest tap, for failure messages
  function string tap_profile();
    real strongest = 0.0;
    string text = "";
    foreach (taps[t]) if (cabs2(taps[t]) > strongest) strongest = cabs2(taps[t]);
    foreach (taps[t]) begin
      text = {text, $sformatf("%s%0.1f", t == 0 ? "" : " ",
                              10.0 * $log10(cabs2(taps[t]) / strongest + 1.0e-30))};
    end
    return text;
  endfunction

  function int beats_per_symbol();
    return (cfg.data_count() * pkt.bits() + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
  endfunction

  function string describe();
    return $sformatf("packet %0d (%s, header nsym %0d)", id, pkt.describe(), header_nsym);
  endfunction

endclass

// =============================================================================
// Transmitter
// =============================================================================
class ks_tb_transmitter;

  ks_tb_static_cfg cfg;
  ks_rng           rng;
  int              count;

  function new(ks_tb_static_cfg cfg, ks_rng rng);
    this.cfg   = cfg;
    this.rng   = rng;
    this.count = 0;
  endfunction

  function ks_tb_packet build(ks_tb_pkt_cfg pkt);
    ks_tb_packet packet = new();
    int fp = pkt.fp_count();
    int m = pkt.bits();
    int nd = cfg.data_count();
    int header_data = 0;
    cplx_t stream[$];

    packet.cfg = cfg;
    packet.pkt = pkt;
    packet.id  = count++;

    // Header fields
    case (pkt.fault)
      HEADER_NSYM_ZERO: packet.header_nsym = 0;
      HEADER_NSYM_OVER: packet.header_nsym = cfg.max_nsym + 1;
      default:          packet.header_nsym = pkt.nsym;
    endcase
    packet.symbols_sent = pkt.nsym;
    ks_tb_code::header_bits(packet.header_nsym, pkt.flags, packet.header,
                            pkt.fault == HEADER_BAD_CRC);
    ks_tb_code::encode(packet.header, packet.header_coded);

    packet.values = new[packet.total_symbols()];
    foreach (packet.values[s]) packet.values[s] = new[cfg.n];

    // Full-pilot symbols
    for (int s = 0; s < fp; s++) begin
      for (int k = 0; k < cfg.n; k++) packet.values[s][k] = qpsk_value(cfg.fp_code[k]);
    end

    // Header symbol, not interleaved
    for (int k = 0; k < cfg.n; k++) begin
      case (cfg.sc_kind[k])
        SC_DATA: begin
          packet.values[fp][k] = cx(packet.header_coded[header_data % HDR_CODED] ? 1.0 : -1.0);
          header_data++;
        end
        SC_PILOT: packet.values[fp][k] = qpsk_value(cfg.pilot_code[cfg.pilot_of[k]]);
        default:  packet.values[fp][k] = cx(0.0);
      endcase
    end

    // Data symbols
    packet.coded = new[pkt.nsym];
    for (int i = 0; i < pkt.nsym; i++) begin
      int s = fp + 1 + i;
      packet.coded[i] = new[nd * m];
      for (int c = 0; c < nd * m; c++) packet.coded[i][c] = rng.coin();
      for (int k = 0; k < cfg.n; k++) begin
        packet.values[s][k] = cfg.sc_kind[k] == SC_PILOT ?
            qpsk_value(cfg.pilot_code[cfg.pilot_of[k]]) : cx(0.0);
      end
      for (int j = 0; j < nd; j++) begin
        int group[] = new[m];
        for (int p = 0; p < m; p++) group[p] = packet.coded[i][j*m + (p + j % m) % m];
        packet.values[s][cfg.order[j]] = map_bits(group, pkt.modulation);
      end
    end

    // Short training
    for (int i = 0; i < SHORT_LENGTH; i++) begin
      int t = i % SHORT_PERIOD;
      stream.push_back(cexpj(-PI * t * t / SHORT_PERIOD));
    end

    // Symbols with prefix
    packet.fp_body = SHORT_LENGTH + cfg.prefix;
    foreach (packet.values[s]) begin
      cplx_t body[] = ks_fft::inverse(packet.values[s]);
      real scale = $sqrt(real'(cfg.n));
      for (int i = cfg.n - cfg.prefix; i < cfg.n; i++) stream.push_back(cscale(body[i], scale));
      for (int i = 0; i < cfg.n; i++) stream.push_back(cscale(body[i], scale));
    end

    packet.samples = new[stream.size()];
    foreach (stream[i]) packet.samples[i] = stream[i];
    return packet;
  endfunction

endclass
