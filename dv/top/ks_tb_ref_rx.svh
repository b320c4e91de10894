// =============================================================================
// ks_tb_ref_rx.svh
// Floating-point reference receiver
// =============================================================================

// Limits of the estimate checks
localparam real PIVOT_FRACTION       = 1.0 / 16.0;
localparam real COMPONENT_LIMIT      = 4.0;
localparam real SYMBOL_ENERGY_FLOOR  = 16.0;
localparam real CHANNEL_ENERGY_FLOOR = 16.0;
localparam real EST_BAND             = 0.01;
localparam real SYMBOL_BAND          = 0.02;

// Window placement. A start is free unless a test forces it, and a start
// whose margin lies within its band of the threshold can go either way.
localparam int  WINDOW_NOISE_TAPS       = 32;
localparam int  WINDOW_FREE             = 1 << 16;
localparam real WINDOW_ROUNDING_FACTOR  = 2.0;
localparam real WINDOW_TIE_FLOOR        = 1.0 / 32768.0;
localparam real WINDOW_DEROT_VARIANCE   = 1.0 / 6.0;
localparam real WINDOW_DEROT_DEVIATIONS = 5.0;

typedef enum int {
  VERDICT_NO,
  VERDICT_YES,
  VERDICT_EITHER
} verdict_e;

// =============================================================================
// Result of one packet
// =============================================================================
class ks_tb_reception;

  ks_tb_static_cfg cfg;
  ks_tb_pkt_cfg    pkt;
  bit              buffered;

  int              exponents[];
  cplx_t           comps_est[];
  cplx_t           taps[];
  cplx_t           response[];
  real             csi[];
  real             tap_energy;
  real             cpe[];

  // RMS angle of each CPE from the header on, in radians, when every pilot
  // coefficient errs independently by one FFT unit rms. It is large where
  // the pilot sum cancels, as with the channel of a fallback.
  real             cpe_spread[];

  cplx_t           comps[][];
  cplx_t           equalized[][];

  // Header
  int              header_bits[];
  bit              crc_ok;
  bit              header_valid;
  int              nsym;
  int              flags;

  // Pilot error over header and data symbols
  real             pilot_error;
  real             pilot_power;

  // Estimate checks: mean power of the derotated window of the full-pilot
  // symbol (LSB^2), mean |H_k|^2 over the occupied subcarriers (FFT
  // units^2), smallest pivot of M_rr over its largest diagonal entry, and
  // the largest real or imaginary part of an off-centre component
  real             symbol_energy;
  real             channel_energy;
  real             pivot_ratio;
  real             component_peak;
  bit              fallback;

  // Projection window: the start taken, every start that the rule can take
  // within the rounding of the design's taps, and each start's margin over
  // the threshold in noise taps
  int              window_start;
  int              window_choices[$];
  real             window_margins[];

  // Equalized data symbol i (1 upward), subcarrier k
  function cplx_t data_value(int i, int k);
    return equalized[i][k];
  endfunction

  // Axis value y = z / d of a coded bit
  function real axis_value(int i, bit_place_t place);
    cplx_t value = equalized[i][place.subcarrier];
    return (place.imaginary ? value.im : value.re) / axis_scale(pkt.modulation);
  endfunction

  // Unrounded LLR of coded bit c of data symbol i
  function real llr_exact(int i, int c);
    bit_place_t place = coded_bit_place(cfg, pkt.modulation, c);
    real y = axis_value(i, place);
    return pkt.llr_scale * csi[place.subcarrier] * axis_metric(y, place.count, place.position) / 64.0;
  endfunction

  static function int saturate(real value);
    int rounded = round_int(value);
    if (rounded > LLR_MAX) return LLR_MAX;
    if (rounded < -LLR_MAX) return -LLR_MAX;
    return rounded;
  endfunction

  function int llr(int i, int c);
    return saturate(llr_exact(i, c));
  endfunction

  // Range of the unrounded LLR when the equalized value moves by up to
  // eps / sqrt(w) on each axis and the weight by the relative amount given
  function void llr_range(int i, int c, real eps, real weight_error, output real low,
                          output real high);
    bit_place_t place = coded_bit_place(cfg, pkt.modulation, c);
    real y = axis_value(i, place);
    real weight = csi[place.subcarrier];
    real spread = eps / $sqrt(weight > 1.0e-3 ? weight : 1.0e-3) / axis_scale(pkt.modulation);
    real points[$];
    points.push_back(y - spread);
    points.push_back(y + spread);
    points.push_back(y);
    for (int boundary = 2 * $rtoi($floor((y - spread) / 2.0)); boundary <= y + spread; boundary += 2) begin
      if (boundary > y - spread) points.push_back(boundary);
    end
    low  = 1.0e30;
    high = -1.0e30;
    foreach (points[p]) begin
      real metric = axis_metric(points[p], place.count, place.position);
      for (int side = -1; side <= 1; side += 2) begin
        real value = pkt.llr_scale * weight * (1.0 + side * weight_error) * metric / 64.0;
        if (value < low) low = value;
        if (value > high) high = value;
      end
    end
  endfunction

  function real evm();
    return pilot_power > 0.0 ? pilot_error / pilot_power : 0.0;
  endfunction

  // Checks of interface.rst Section 8.1, VERDICT_EITHER within the band
  // around a limit where the design may go either way
  static function verdict_e below(real value, real limit, real band = EST_BAND);
    if (value < limit * (1.0 - band)) return VERDICT_YES;
    if (value <= limit * (1.0 + band)) return VERDICT_EITHER;
    return VERDICT_NO;
  endfunction

  static function verdict_e above(real value, real limit);
    if (value > limit * (1.0 + EST_BAND)) return VERDICT_YES;
    if (value >= limit * (1.0 - EST_BAND)) return VERDICT_EITHER;
    return VERDICT_NO;
  endfunction

  static function verdict_e any_of(verdict_e first, verdict_e second);
    if (first == VERDICT_YES || second == VERDICT_YES) return VERDICT_YES;
    if (first == VERDICT_EITHER || second == VERDICT_EITHER) return VERDICT_EITHER;
    return VERDICT_NO;
  endfunction

  function verdict_e fallback_verdict();
    if (pkt.q == 0) return VERDICT_NO;
    return any_of(below(pivot_ratio, PIVOT_FRACTION), above(component_peak, COMPONENT_LIMIT));
  endfunction

  // The design sums the derotator's rounded samples, which move the sum by
  // up to 2 % at N = 64 against the exact rotation taken here
  function verdict_e failed_verdict();
    return any_of(below(symbol_energy, SYMBOL_ENERGY_FLOOR, SYMBOL_BAND),
                  below(channel_energy, CHANNEL_ENERGY_FLOOR));
  endfunction

  function bit window_tie();
    return window_choices.size() > 1;
  endfunction

  function string choices_text();
    string text = "";
    foreach (window_choices[c]) begin
      int start = window_choices[c];
      text = {text, $sformatf("%s%0d (%0.2f)", c == 0 ? "" : " ", start,
                              window_margins[start + WINDOW_GUARD])};
    end
    return text;
  endfunction

  function string estimate_text();
    return $sformatf("symbol energy %0.2f LSB^2, channel energy %0.4g, pivot ratio %0.4g, component peak %0.3g, window from %0d%s%s",
                     symbol_energy, channel_energy, pivot_ratio, component_peak, window_start,
                     window_tie() ? {" (near a tie, starts with margins in noise taps ", choices_text(), ")"} : "",
                     fallback ? ", fallen back" : "");
  endfunction

endclass

// =============================================================================
// Receiver
// =============================================================================
class ks_tb_ref_rx;

  ks_tb_static_cfg cfg;
  bit              buffered;

  function new(ks_tb_static_cfg cfg, bit buffered);
    this.cfg      = cfg;
    this.buffered = buffered;
  endfunction

  // Lag-16 autocorrelation over the last 512 settled training samples
  function real estimate_cfo(cplx_t samples[], int fp_body);
    cplx_t sum = cx(0.0);
    int last = fp_body - cfg.prefix - SHORT_PERIOD;
    for (int n = last - 512; n < last; n++) begin
      sum = cadd(sum, cmul(cconj(samples[n]), samples[n + SHORT_PERIOD]));
    end
    return carg(sum) / (2.0 * PI * SHORT_PERIOD);
  endfunction

  // Bins of symbol s (0 is the first full-pilot symbol) in the FFT's scaling,
  // and the mean power of its derotated window
  function cplx_array_t symbol_bins(cplx_t samples[], int fp_body, real cfo, int s,
                                    output int exponent, output real power);
    int n = cfg.n;
    int origin = fp_body - cfg.backoff;
    int start = origin + s * cfg.period();
    cplx_t window[] = new[n];
    real peak = 0.0;
    real gain;

    power = 0.0;
    for (int i = 0; i < n; i++) begin
      window[i] = cmul(samples[start + i], cexpj(-2.0 * PI * cfo * (start + i - origin)));
      power += cabs2(window[i]);
      if (abs_real(window[i].re) > peak) peak = abs_real(window[i].re);
      if (abs_real(window[i].im) > peak) peak = abs_real(window[i].im);
    end
    exponent = 0;
    while (exponent < EXPONENT_MAX && peak * (2.0 ** (exponent + 1)) <= SAMPLE_PEAK) exponent++;
    power /= n;
    gain = 2.0 ** (exponent - fft_shift(n));
    ks_fft::transform(window, 1'b0);
    foreach (window[k]) window[k] = cscale(window[k], gain);
    return window;
  endfunction

  // Pivots of the LDL^H factorization of a Hermitian matrix, rows in order
  static function void ldl_pivots(cplx_t matrix[][], ref real pivots[]);
    int size = matrix.size();
    cplx_t factor[][] = new[size];
    pivots = new[size];
    foreach (factor[i]) begin
      factor[i] = new[size];
      foreach (factor[i][j]) factor[i][j] = cx(0.0);
    end
    for (int j = 0; j < size; j++) begin
      real pivot = matrix[j][j].re;
      for (int k = 0; k < j; k++) pivot -= cabs2(factor[j][k]) * pivots[k];
      pivots[j] = pivot;
      for (int i = j + 1; i < size; i++) begin
        cplx_t sum = matrix[i][j];
        for (int k = 0; k < j; k++) begin
          sum = csub(sum, cscale(cmul(factor[i][k], cconj(factor[j][k])), pivots[k]));
        end
        factor[i][j] = pivot != 0.0 ? cscale(sum, 1.0 / pivot) : cx(0.0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Window placement
  // ---------------------------------------------------------------------------
  function int noise_count();
    return cfg.n / 4 < WINDOW_NOISE_TAPS ? cfg.n / 4 : WINDOW_NOISE_TAPS;
  endfunction

  // Energy of every candidate window of span taps, the threshold of the rule
  // (four noise taps under the best), the noise sum and the energy of all taps
  function void window_energies(cplx_t v[], int span, ref real energy[], output real threshold,
                                output real noise, output real total);
    int n = cfg.n;
    real power[] = new[n];
    real best = 0.0;

    total = 0.0;
    foreach (v[t]) begin
      power[t] = cabs2(v[t]);
      total += power[t];
    end
    energy = new[2 * WINDOW_GUARD + 1];
    foreach (energy[i]) begin
      energy[i] = 0.0;
      for (int t = i - WINDOW_GUARD; t < i - WINDOW_GUARD + span; t++) energy[i] += power[(t + n) % n];
      if (energy[i] > best) best = energy[i];
    end
    noise = 0.0;
    for (int t = n / 2; t < n / 2 + noise_count(); t++) noise += power[t];
    threshold = best - 4.0 * noise / noise_count();
  endfunction

  // Starts whose energy reaches the threshold less their band while no later
  // start passes the threshold plus its band. Zero bands give the rule's start.
  static function void window_starts(real energy[], real threshold, real bands[],
                                     ref int starts[$]);
    starts.delete();
    foreach (energy[i]) begin
      bit later = 1'b0;
      for (int j = i + 1; j < energy.size(); j++) if (energy[j] >= threshold + bands[j]) later = 1'b1;
      if (energy[i] >= threshold - bands[i] && !later) starts.push_back(i - WINDOW_GUARD);
    end
  endfunction

  // Start of the rule on the exact taps v, and every start that the design
  // can take. The band of a start is the largest of three: twice the largest
  // move of a margin when the bins are rounded to whole FFT units (over the
  // windows that hold half the best energy or more), WINDOW_TIE_FLOOR of the
  // best energy for the rounding of the taps, and five deviations of the
  // margin from the derotator's rounding of samples of mean power power.
  function void place_window(cplx_t v[], cplx_t rounded[], int span, real power,
                             output int start, ref int choices[$], ref real margins[]);
    int n = cfg.n;
    real energy[];
    real energy_rounded[];
    real bands[];
    real zeros[];
    real threshold;
    real threshold_rounded;
    real noise;
    real noise_rounded;
    real total;
    real total_rounded;
    real best = 0.0;
    real move = 0.0;
    real tap_variance;
    int peak = 0;
    int rule[$];

    window_energies(v, span, energy, threshold, noise, total);
    window_energies(rounded, span, energy_rounded, threshold_rounded, noise_rounded, total_rounded);
    foreach (energy[i]) begin
      if (energy[i] > best) begin
        best = energy[i];
        peak = i;
      end
    end
    foreach (energy[i]) begin
      real shift = abs_real((energy_rounded[i] - threshold_rounded) - (energy[i] - threshold));
      if (energy[i] >= 0.5 * best && shift > move) move = shift;
    end
    tap_variance = power > 0.0 ? WINDOW_DEROT_VARIANCE * (total / n) / power : 0.0;

    // Band of each start, from the taps that it and the best window do not share
    bands   = new[energy.size()];
    zeros   = new[energy.size()];
    margins = new[energy.size()];
    foreach (energy[i]) begin
      real apart = (4.0 / noise_count()) ** 2 * noise;
      real spread;
      for (int t = i - WINDOW_GUARD; t < i - WINDOW_GUARD + span; t++) begin
        if (t < peak - WINDOW_GUARD || t >= peak - WINDOW_GUARD + span) apart += cabs2(v[(t + n) % n]);
      end
      for (int t = peak - WINDOW_GUARD; t < peak - WINDOW_GUARD + span; t++) begin
        if (t < i - WINDOW_GUARD || t >= i - WINDOW_GUARD + span) apart += cabs2(v[(t + n) % n]);
      end
      spread = WINDOW_DEROT_DEVIATIONS * $sqrt(2.0 * tap_variance * apart);
      bands[i] = WINDOW_ROUNDING_FACTOR * move;
      if (bands[i] < WINDOW_TIE_FLOOR * best) bands[i] = WINDOW_TIE_FLOOR * best;
      if (bands[i] < spread) bands[i] = spread;
      zeros[i] = 0.0;
      margins[i] = noise > 0.0 ? (energy[i] - threshold) * noise_count() / noise : 0.0;
    end

    window_starts(energy, threshold, zeros, rule);
    start = rule[0];
    window_starts(energy, threshold, bands, choices);
  endfunction

  // Joint estimate on the last full-pilot symbol. With fallback set the
  // components are replaced by the unit centre component once the checks
  // have been measured. A forced start replaces the rule's.
  function void joint_estimate(cplx_t freq[], real power, ks_tb_pkt_cfg pkt,
                               ks_tb_reception result, bit fallback = 1'b0,
                               int forced_start = WINDOW_FREE);
    int n = cfg.n;
    int q_count = pkt.q + 1;
    int half = pkt.q / 2;
    int window = pkt.chan_len + cfg.backoff;
    cplx_t products[][];
    cplx_t proj[][];
    cplx_t matrix[][];
    cplx_t pbar[];
    int start;

    // Shifted pilot products
    products = new[q_count];
    for (int a = 0; a < q_count; a++) begin
      int shift = a - half;
      products[a] = new[n];
      for (int k = 0; k < n; k++) begin
        products[a][k] = cmul(cconj(qpsk_value(cfg.fp_code[k])), freq[(k + shift + n) % n]);
      end
    end

    // Window on the taps of the unshifted products
    begin
      cplx_t exact[] = ks_fft::inverse(products[half]);
      cplx_t rounded[] = new[n];
      for (int k = 0; k < n; k++) begin
        cplx_t bin = cx(round_int(freq[k].re), round_int(freq[k].im));
        rounded[k] = cmul(cconj(qpsk_value(cfg.fp_code[k])), bin);
      end
      rounded = ks_fft::inverse(rounded);
      place_window(exact, rounded, window, power, start, result.window_choices,
                   result.window_margins);
      if (forced_start >= -WINDOW_GUARD && forced_start <= WINDOW_GUARD) start = forced_start;
      result.window_start = start;
    end

    // Projections on taps start to start + L' - 1, tap start + i in place i
    proj = new[q_count];
    for (int a = 0; a < q_count; a++) begin
      cplx_t full[] = ks_fft::inverse(products[a]);
      proj[a] = new[window];
      for (int i = 0; i < window; i++) proj[a][i] = full[(start + i + n) % n];
    end

    // Out-of-window energy matrix
    matrix = new[q_count];
    for (int a = 0; a < q_count; a++) begin
      matrix[a] = new[q_count];
      for (int b = 0; b < q_count; b++) begin
        cplx_t full_band = cx(0.0);
        cplx_t in_window = cx(0.0);
        for (int k = 0; k < n; k++) full_band = cadd(full_band, cmul(cconj(products[a][k]), products[b][k]));
        for (int t = 0; t < window; t++) in_window = cadd(in_window, cmul(cconj(proj[a][t]), proj[b][t]));
        matrix[a][b] = csub(full_band, cscale(in_window, n));
      end
    end

    // Reduced solve with the centre fixed at one
    result.pivot_ratio    = 1.0e30;
    result.component_peak = 0.0;
    pbar = new[q_count];
    foreach (pbar[a]) pbar[a] = cx(a == half ? 1.0 : 0.0);
    if (pkt.q > 0) begin
      cplx_t reduced[][] = new[pkt.q];
      cplx_t rhs[] = new[pkt.q];
      cplx_t solution[];
      int rows[$];
      for (int a = 0; a < q_count; a++) if (a != half) rows.push_back(a);
      foreach (rows[r]) begin
        reduced[r] = new[pkt.q];
        foreach (rows[c]) reduced[r][c] = matrix[rows[r]][rows[c]];
        rhs[r] = cscale(matrix[rows[r]][half], -1.0);
      end
      solution = solve_complex(reduced, rhs);
      foreach (rows[r]) pbar[rows[r]] = solution[r];

      // Checks of the solve
      begin
        real pivots[];
        real largest = 0.0;
        ldl_pivots(reduced, pivots);
        foreach (rows[r]) if (reduced[r][r].re > largest) largest = reduced[r][r].re;
        result.pivot_ratio = 1.0e30;
        foreach (pivots[r]) begin
          real ratio = largest > 0.0 ? pivots[r] / largest : -1.0;
          if (ratio < result.pivot_ratio) result.pivot_ratio = ratio;
        end
        foreach (rows[r]) begin
          if (abs_real(solution[r].re) > result.component_peak) begin
            result.component_peak = abs_real(solution[r].re);
          end
          if (abs_real(solution[r].im) > result.component_peak) begin
            result.component_peak = abs_real(solution[r].im);
          end
        end
      end
      if (fallback) begin
        foreach (pbar[a]) pbar[a] = cx(a == half ? 1.0 : 0.0);
      end
    end
    result.fallback  = fallback && pkt.q > 0;
    result.comps_est = new[q_count];
    foreach (pbar[a]) result.comps_est[a] = cconj(pbar[a]);

    // Channel taps, response and weights
    result.taps = new[window];
    result.tap_energy = 0.0;
    for (int t = 0; t < window; t++) begin
      result.taps[t] = cx(0.0);
      for (int a = 0; a < q_count; a++) result.taps[t] = cadd(result.taps[t], cmul(pbar[a], proj[a][t]));
      result.tap_energy += cabs2(result.taps[t]);
    end
    result.response = new[n];
    foreach (result.response[k]) result.response[k] = cx(0.0);
    for (int i = 0; i < window; i++) result.response[(start + i + n) % n] = result.taps[i];
    ks_fft::transform(result.response, 1'b0);
    result.csi = new[n];
    foreach (result.csi[k]) result.csi[k] = cabs2(result.response[k]) / result.tap_energy;

    // Mean channel power over the occupied subcarriers
    begin
      int occupied = 0;
      result.channel_energy = 0.0;
      for (int k = 0; k < n; k++) begin
        if (cfg.sc_kind[k] != SC_NULL) begin
          result.channel_energy += cabs2(result.response[k]);
          occupied++;
        end
      end
      result.channel_energy /= occupied;
    end
  endfunction

  // Dirichlet kernel as a product of cosines
  function real dirichlet(real w);
    real value = 1.0;
    for (int level = 0; level < cfg.log2n - 1; level++) value *= $cos(w * (2.0 ** (level - 1)));
    return value;
  endfunction

  // Trajectory components of one symbol
  function cplx_array_t components(int q, real phi, real first, real second);
    int n = cfg.n;
    cplx_t result[] = new[q + 1];
    real centre[2];
    real phase[2];
    real slope[2];
    centre[0] = n / 4.0 - 0.5;
    centre[1] = 3.0 * n / 4.0 - 0.5;
    phase[0]  = phi - first * (n / 4.0 + 0.5);
    phase[1]  = phi + second * (n / 4.0 - 0.5);
    slope[0]  = first;
    slope[1]  = second;
    for (int a = 0; a <= q; a++) begin
      int shift = a - q / 2;
      result[a] = cx(0.0);
      for (int segment = 0; segment < 2; segment++) begin
        real w = slope[segment] - 2.0 * PI * shift / n;
        real psi = phase[segment] - 2.0 * PI * shift * centre[segment] / n;
        result[a] = cadd(result[a], cscale(cexpj(psi), 0.5 * dirichlet(w)));
      end
    end
    return result;
  endfunction

  // Header from the header symbol's equalized data subcarriers
  function void decode_header(ks_tb_reception result, int row);
    real metric[] = new[HDR_CODED];
    int j = 0;
    int lower = 0;
    bit lower_only;
    foreach (metric[c]) metric[c] = 0.0;

    // Lower half only from N = 256 when it carries every coded bit
    foreach (cfg.data_pos[d]) if (cfg.data_pos[d] < cfg.n / 2) lower++;
    lower_only = cfg.n >= 256 && lower >= HDR_CODED;

    foreach (cfg.data_pos[d]) begin
      int k = cfg.data_pos[d];
      if (!lower_only || k < cfg.n / 2) begin
        metric[j % HDR_CODED] += result.csi[k] * axis_metric(result.equalized[row][k].re, 1, 0);
      end
      j++;
    end
    ks_tb_code::decode(metric, result.header_bits);
    result.nsym  = 0;
    result.flags = 0;
    for (int i = 0; i < 8; i++) result.nsym |= result.header_bits[i] << i;
    for (int i = 0; i < 2; i++) result.flags |= result.header_bits[8 + i] << i;
    begin
      int crc = ks_tb_code::crc8(result.header_bits, HEADER_FIELD);
      int sent = 0;
      for (int i = 0; i < 8; i++) sent = (sent << 1) | result.header_bits[HEADER_FIELD + i];
      result.crc_ok = crc == sent;
    end
    result.header_valid = result.crc_ok && result.nsym != 0 && result.nsym <= cfg.max_nsym;
  endfunction

  // One packet: fp_body is the index of the first full-pilot body sample in
  // samples, cfo the frequency removed in cycles per sample, and available the
  // number of data symbols present in the samples. With fallback set the
  // estimate takes the unit centre component, and the later symbols keep
  // the Q + 1 components of their own trajectories. A forced start places
  // the estimator's window instead of its rule.
  function ks_tb_reception receive(cplx_t samples[], int fp_body, real cfo, ks_tb_pkt_cfg pkt,
                                   int available, bit fallback = 1'b0,
                                   int forced_start = WINDOW_FREE);
    ks_tb_reception result = new();
    int fp = pkt.fp_count();
    int period = cfg.period();
    int q = pkt.q;
    int data_symbols;
    cplx_t freq[][];
    real phi[];
    real power[];

    result.cfg      = cfg;
    result.pkt      = pkt;
    result.buffered = buffered;

    // Estimate on the last full-pilot symbol
    result.exponents = new[fp + 1 + available];
    freq  = new[fp + 1 + available];
    power = new[fp + 1 + available];
    for (int s = 0; s < fp + 1; s++) begin
      freq[s] = symbol_bins(samples, fp_body, cfo, s, result.exponents[s], power[s]);
    end
    joint_estimate(freq[fp - 1], power[fp - 1], pkt, result, fallback, forced_start);
    result.symbol_energy = power[fp - 1];

    data_symbols = available;
    for (int s = fp + 1; s < fp + 1 + available; s++) begin
      freq[s] = symbol_bins(samples, fp_body, cfo, s, result.exponents[s], power[s]);
    end

    // CPE of every later symbol, unwrapped
    phi = new[2 + data_symbols];
    phi[0] = 0.0;
    result.cpe_spread = new[1 + data_symbols];
    for (int m = 1; m <= 1 + data_symbols; m++) begin
      cplx_t sum = cx(0.0);
      real bin_power = 0.0;
      foreach (cfg.pilot_pos[p]) begin
        int k = cfg.pilot_pos[p];
        cplx_t coefficient = cconj(cmul(result.response[k], qpsk_value(cfg.pilot_code[p])));
        sum = cadd(sum, cmul(freq[fp - 1 + m][k], coefficient));
        bin_power += cabs2(freq[fp - 1 + m][k]);
      end
      phi[m] = phi[m - 1] + wrap_angle(carg(sum) - phi[m - 1]);
      result.cpe_spread[m - 1] = cabs2(sum) > 0.0 ? $sqrt(bin_power / 2.0 / cabs2(sum)) : PI;
    end
    result.cpe = phi;

    // Trajectory, de-convolution and equalizer; row 0 is the header
    result.comps     = new[1 + data_symbols];
    result.equalized = new[1 + data_symbols];
    result.pilot_error = 0.0;
    result.pilot_power = 0.0;
    for (int m = 1; m <= 1 + data_symbols; m++) begin
      int row = m - 1;
      real first = (phi[m] - phi[m - 1]) / period;
      real second = 0.0;
      real alignment = 2.0 ** (result.exponents[fp - 1] - result.exponents[fp - 1 + m]);
      cplx_t r[] = freq[fp - 1 + m];
      if (buffered && m < 1 + data_symbols) second = (phi[m + 1] - phi[m]) / period;
      result.comps[row] = components(q, phi[m], first, second);
      result.equalized[row] = new[cfg.n];
      for (int k = 0; k < cfg.n; k++) begin
        cplx_t z = cx(0.0);
        for (int a = 0; a <= q; a++) begin
          z = cadd(z, cmul(cconj(result.comps[row][a]), r[(k + a - q / 2 + cfg.n) % cfg.n]));
        end
        result.equalized[row][k] = cscale(cdiv(z, result.response[k]), alignment);
      end

      // The record's EVM is the mean of per-symbol values that saturate
      // at 0xFFFF in Q0.16
      begin
        real row_error = 0.0;
        foreach (cfg.pilot_pos[p]) begin
          cplx_t sent = qpsk_value(cfg.pilot_code[p]);
          row_error += cabs2(csub(result.equalized[row][cfg.pilot_pos[p]], sent));
        end
        row_error /= cfg.pilot_pos.size();
        if (row_error > 65535.0 / 65536.0) row_error = 65535.0 / 65536.0;
        result.pilot_error += row_error;
        result.pilot_power += 1.0;
      end
    end

    decode_header(result, 0);
    return result;
  endfunction

  // CSI-weighted SINR in dB over the data subcarriers of the data symbols
  static function real sinr_db(ks_tb_reception result, ks_tb_packet packet);
    real signal = 0.0;
    real error = 0.0;
    int fp = packet.pkt.fp_count();
    for (int i = 1; i < result.equalized.size(); i++) begin
      foreach (result.cfg.data_pos[d]) begin
        int k = result.cfg.data_pos[d];
        cplx_t sent = packet.values[fp + i][k];
        signal += result.csi[k] * cabs2(sent);
        error  += result.csi[k] * cabs2(csub(result.equalized[i][k], sent));
      end
    end
    return db10(signal / error);
  endfunction

endclass
