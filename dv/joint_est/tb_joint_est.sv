// =============================================================================
// tb_joint_est.sv
// Joint estimator testbench against a real-valued model
// =============================================================================
module tb_joint_est;
  import ks_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE = 384.0e6;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  // Components, as the conjugated vector the solve returns
  localparam real PBAR_LIMIT = 2.0e-3;
  // Channel against the model, energy ratio over all subcarriers
  localparam real CHANNEL_NMSE_DB = -50.0;
  // Coefficients, in FFT units, on top of a relative part
  localparam real COEF_FLOOR = 0.75;
  localparam real COEF_RELATIVE = 2.0e-3;
  // Channel from the reciprocals, per subcarrier, relative to the rms of |H|
  localparam real CHANNEL_POINT = 1.0e-3;
  // CSI, relative plus Q4.12 steps
  localparam real CSI_RELATIVE = 2.0e-3;
  localparam real CSI_FLOOR = 2.0;
  // In the invariant cases the integer window samples and 16-bit bins leave a
  // floor near 1e-4 on the off-centre components and near -60 dB on the channel
  localparam real INVARIANT_PBAR = 1.0e-3;
  localparam real INVARIANT_NMSE_DB = -50.0;
  // Estimate checks of the interface specification, Section 8.1, and the
  // band around each limit in which either outcome is allowed
  localparam real PIVOT_FRACTION = 1.0 / 16.0;
  localparam real COMPONENT_BOUND = 4.0;
  localparam real SYMBOL_FLOOR = 16.0;
  localparam real CHANNEL_FLOOR = 16.0;
  localparam real LIMIT_BAND = 0.01;
  // Window sample amplitude of the usual case
  localparam real AMPLITUDE = 340.0;
  // Window placement
  localparam int GUARD = 16;
  localparam real TIE_NOISE_TAPS = 4.0;
  // The unit's taps differ from the model's by a few LSBs of V'', so every
  // start that an error of this size per tap can make the latest is accepted.
  localparam real TAP_ERROR = 4.0;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  static_set_t  static_set;
  ctx_array_t   ctx_state;
  fp_table_t    fp_table;
  occ_table_t   occ_table;
  pilot_table_t pilot_table;
  logic         frame_valid;
  frame_beat_t  frame_beat;
  logic         fft_valid;
  fft_beat_t    fft_beat;
  logic         coef_valid;
  coef_wr_t     coef_wr;
  logic         inv_valid;
  inv_wr_t      inv_wr;
  logic         busy;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_joint_est #(
    .CFG(CFG_NOBUF)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .static_set (static_set),
    .ctx_state  (ctx_state),
    .fp_table   (fp_table),
    .occ_table  (occ_table),
    .pilot_table(pilot_table),
    .frame_valid(frame_valid),
    .frame_beat (frame_beat),
    .fft_valid  (fft_valid),
    .fft_beat   (fft_beat),
    .coef_valid (coef_valid),
    .coef_wr    (coef_wr),
    .inv_valid  (inv_valid),
    .inv_wr     (inv_wr),
    .busy       (busy)
  );

  // ---------------------------------------------------------------------------
  // Case description
  // ---------------------------------------------------------------------------
  typedef enum int {
    CHANNEL_FLAT,
    CHANNEL_EXPONENTIAL,
    CHANNEL_EXACT,
    CHANNEL_DECAY,
    CHANNEL_EQUAL
  } channel_e;

  typedef struct {
    string    name;
    int       log2n;
    int       prefix;
    int       taps;
    int       backoff;
    int       qhalf;
    int       pilots;
    int       pilot_first;
    int       pilot_stride;
    int       ctx;
    bit       two_fp;
    bit       guard;
    channel_e channel;
    real      pn_bandwidth;
    real      snr_db;
    bit       noiseless;
    int       budget;
    bit       invariant;
    bit       intruder;
    real      amplitude;
    bit       zero_symbol;
    int       bin_offset;
    real      tone;
    int       tone_bin;
    bit       flags_only;
    bit       low_level;
    int       delay;
    real      echo_db;
    int       echo_tap;
    int       paths;
    real      tie_power;
    real      noise_lsb;
  } case_t;

  // ---------------------------------------------------------------------------
  // Complex helpers
  // ---------------------------------------------------------------------------
  typedef struct {
    real re;
    real im;
  } cplx_t;

  function automatic cplx_t cx(real re, real im);
    cplx_t c;
    c.re = re;
    c.im = im;
    return c;
  endfunction

  function automatic cplx_t cadd(cplx_t a, cplx_t b);
    return cx(a.re + b.re, a.im + b.im);
  endfunction

  function automatic cplx_t csub(cplx_t a, cplx_t b);
    return cx(a.re - b.re, a.im - b.im);
  endfunction

  function automatic cplx_t cmul(cplx_t a, cplx_t b);
    return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
  endfunction

  function automatic cplx_t cconj(cplx_t a);
    return cx(a.re, -a.im);
  endfunction

  function automatic cplx_t cscale(cplx_t a, real s);
    return cx(a.re * s, a.im * s);
  endfunction

  function automatic real cabs2(cplx_t a);
    return a.re * a.re + a.im * a.im;
  endfunction

  function automatic cplx_t cdiv(cplx_t a, cplx_t b);
    return cscale(cmul(a, cconj(b)), 1.0 / cabs2(b));
  endfunction

  function automatic cplx_t qpsk(logic [1:0] code);
    return cx(code[0] ? -1.0 / $sqrt(2.0) : 1.0 / $sqrt(2.0),
              code[1] ? -1.0 / $sqrt(2.0) : 1.0 / $sqrt(2.0));
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(32'hfffffffe, 0)) + 1.0) / 4294967296.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int reverse(int value, int bits);
    int result;
    result = 0;
    for (int b = 0; b < bits; b++) if ((value & (1 << b)) != 0) result |= 1 << (bits - 1 - b);
    return result;
  endfunction

  function automatic int fft_shift(int log2n);
    case (log2n)
      6:       return 3;
      7:       return 4;
      8:       return 4;
      default: return 5;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol and model state
  // ---------------------------------------------------------------------------
  int    size;
  cplx_t twiddle           [];
  cplx_t channel           [];
  cplx_t true_response     [];
  int    window_sample_re  [];
  int    window_sample_im  [];
  int    bin_re            [];
  int    bin_im            [];
  int    exponent;

  cplx_t model_pbar        [5        ];
  cplx_t model_taps        [];
  cplx_t model_h           [];
  real   model_energy;
  bit    model_fallback;
  bit    model_failed;
  bit    model_near_limit;
  real   model_pivot_ratio;

  // Projections over the span (tap t at t + GUARD), tap powers, placement
  cplx_t products          [5        ] [];
  cplx_t projection        [5        ] [];
  real   tap_power         [];
  real   window_energy     [2*GUARD+1];
  real   noise_energy;
  real   tap_lsb;
  int    rule_start;
  int    allowed_starts    [$        ];

  // exp(-j 2 pi i / N)
  function automatic cplx_t w_n(int i);
    return twiddle[((i%size)+size)%size];
  endfunction

  function automatic int wrap(int t);
    return ((t % size) + size) % size;
  endfunction

  // ---------------------------------------------------------------------------
  // Received full-pilot symbol
  // ---------------------------------------------------------------------------
  task automatic make_symbol(case_t c, bit quiet = 1'b0);
    cplx_t body      [];
    cplx_t received  [];
    real   profile   [];
    real   total;
    real   phase;
    real   amplitude;
    real   noise;
    real   power;
    int    peak;
    int    paths     [$ ];

    size    = 1 << c.log2n;
    twiddle = new[size];
    for (int i = 0; i < size; i++)
      twiddle[i] = cx($cos(2.0 * PI * i / size), -$sin(2.0 * PI * i / size));

    // Transmitted body, unit mean power
    body = new[size];
    for (int n = 0; n < size; n++) begin
      cplx_t acc;
      acc = cx(0.0, 0.0);
      for (int k = 0; k < size; k++) acc = cadd(acc, cmul(qpsk(fp_table[k]), cconj(w_n(k * n))));
      body[n] = cscale(acc, 1.0 / $sqrt(real'(size)));
    end

    // Channel, its shift and echo, unit energy
    channel = new[size];
    foreach (channel[t]) channel[t] = cx(0.0, 0.0);
    profile = new[c.taps];
    total   = 0.0;
    for (int t = 0; t < c.taps; t++) begin
      case (c.channel)
        CHANNEL_FLAT:        profile[t] = t == 0 ? 1.0 : 0.0;
        CHANNEL_EXPONENTIAL: profile[t] = $exp(-3.0 * t / c.taps);
        CHANNEL_DECAY:       profile[t] = t < 8 ? $pow(10.0, -0.3 * t) : 0.0;
        CHANNEL_EQUAL:       profile[t] = t < c.paths ? 1.0 : 0.0;
        default:             profile[t] = 1.0;
      endcase
    end
    for (int t = 0; t < c.taps; t++) begin
      int tap;
      tap = wrap(c.delay + c.backoff + t);
      if (c.channel == CHANNEL_FLAT || (c.channel == CHANNEL_DECAY && t == 0)) begin
        channel[tap] = cx(profile[t], 0.0);
      end else if (c.channel == CHANNEL_EQUAL && profile[t] > 0.0) begin
        real angle;
        angle        = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
        channel[tap] = cx($cos(angle), $sin(angle));
      end else if (profile[t] > 0.0) begin
        channel[tap] = cscale(cx(gauss(), gauss()), $sqrt(profile[t] / 2.0));
      end
      total += cabs2(channel[tap]);
    end
    if (c.echo_db > -200.0) begin
      real angle;
      real level;
      angle = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
      level = $pow(10.0, c.echo_db / 20.0) * $sqrt(cabs2(channel[wrap(c.delay+c.backoff)]));
      channel[wrap(c.echo_tap)] =
        cadd(channel[wrap(c.echo_tap)], cx(level * $cos(angle), level * $sin(angle)));
      total = 0.0;
      foreach (channel[t]) total += cabs2(channel[t]);
    end
    foreach (channel[t]) channel[t] = cscale(channel[t], 1.0 / $sqrt(total));
    paths.delete();
    foreach (channel[t]) if (cabs2(channel[t]) > 0.0) paths.push_back(t);

    true_response = new[size];
    for (int k = 0; k < size; k++) begin
      true_response[k] = cx(0.0, 0.0);
      foreach (paths[i]) begin
        true_response[k] = cadd(true_response[k], cmul(channel[paths[i]], w_n(k * paths[i])));
      end
    end

    // Circular convolution over the window, receiver phase noise, noise
    amplitude = c.zero_symbol ? 0.0 : c.amplitude;
    received  = new[size];
    phase     = c.pn_bandwidth > 0.0 ? 2.0 * PI * real'($urandom_range(999)) / 1000.0 : 0.0;
    for (int n = 0; n < size; n++) begin
      cplx_t acc;
      acc = cx(0.0, 0.0);
      foreach (paths[i]) acc = cadd(acc, cmul(channel[paths[i]], body[wrap(n-paths[i])]));
      if (c.pn_bandwidth > 0.0) phase += gauss() * $sqrt(2.0 * PI * c.pn_bandwidth / SAMPLE_RATE);
      received[n] = cscale(cmul(acc, cx($cos(phase), $sin(phase))), amplitude);
    end
    noise = c.noiseless ? 0.0 : amplitude / $sqrt(2.0) * $pow(10.0, -c.snr_db / 20.0);
    if (c.noise_lsb > 0.0) noise = c.noise_lsb;

    // A tone instead of the symbol, at N/2 unless a subcarrier is given
    if (c.tone > 0.0) begin
      int tone_bin;
      tone_bin = c.tone_bin < 0 ? size / 2 : c.tone_bin;
      for (int n = 0; n < size; n++) received[n] = cscale(cconj(w_n(tone_bin * n)), c.tone);
    end

    // Window samples as the framer delivers them
    window_sample_re = new[size];
    window_sample_im = new[size];
    peak = 0;
    for (int n = 0; n < size; n++) begin
      window_sample_re[n] = $rtoi($floor(received[n].re + noise * gauss() + 0.5));
      window_sample_im[n] = $rtoi($floor(received[n].im + noise * gauss() + 0.5));
      if (window_sample_re[n] > peak) peak = window_sample_re[n];
      if (-window_sample_re[n] > peak) peak = -window_sample_re[n];
      if (window_sample_im[n] > peak) peak = window_sample_im[n];
      if (-window_sample_im[n] > peak) peak = -window_sample_im[n];
    end
    exponent = 0;
    for (int e = 0; e <= 3; e++) if (peak * (1 << e) <= 2047) exponent = e;

    // Bins as the FFT delivers them, 2^(e-S) times the DFT, rounded
    bin_re = new[size];
    bin_im = new[size];
    power  = 0.0;
    for (int k = 0; k < size; k++) begin
      cplx_t acc;
      real   gain;
      acc = cx(0.0, 0.0);
      for (int n = 0; n < size; n++) begin
        acc = cadd(acc, cmul(cx(window_sample_re[n], window_sample_im[n]), w_n(k * n)));
      end
      gain = 2.0 ** (exponent - fft_shift(c.log2n));
      bin_re[k] = $rtoi($floor(acc.re * gain + 0.5));
      bin_im[k] = $rtoi($floor(acc.im * gain + 0.5));
      if (bin_re[k] > 32767) bin_re[k] = 32767;
      if (bin_re[k] < -32768) bin_re[k] = -32768;
      if (bin_im[k] > 32767) bin_im[k] = 32767;
      if (bin_im[k] < -32768) bin_im[k] = -32768;
      power += real'(bin_re[k]) ** 2 + real'(bin_im[k]) ** 2;
    end
    // A symbol received a whole subcarrier off
    if (c.bin_offset != 0) begin
      int moved_re[];
      int moved_im[];
      moved_re = new[size];
      moved_im = new[size];
      for (int k = 0; k < size; k++) begin
        moved_re[k] = bin_re[((k-c.bin_offset)%size+size)%size];
        moved_im[k] = bin_im[((k-c.bin_offset)%size+size)%size];
      end
      bin_re = moved_re;
      bin_im = moved_im;
    end

    // The true response in FFT units, for the cases without phase noise
    for (int k = 0; k < size; k++) begin
      true_response[k] = cscale(
        true_response[k], amplitude * $sqrt(real'(size)) * 2.0 ** (exponent - fft_shift(c.log2n)));
    end
    if (!quiet) begin
      $display("  bins: exponent %0d, rms %0.1f, peak sample %0d", exponent, $sqrt(power / size),
               peak);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Projections and window placement
  // ---------------------------------------------------------------------------
  task automatic project(case_t c);
    int window;
    int count;

    window = c.taps + c.backoff;
    count  = 2 * c.qhalf + 1;
    for (int qi = 0; qi < count; qi++) begin
      int q;
      q = qi - c.qhalf;
      products[qi] = new[size];
      for (int k = 0; k < size; k++) begin
        products[qi][k] = cmul(cconj(qpsk(fp_table[k])), cx(bin_re[wrap(k+q)], bin_im[wrap(k+q)]));
      end
      projection[qi] = new[window + 2 * GUARD];
      for (int t = -GUARD; t < window + GUARD; t++) begin
        cplx_t acc;
        acc = cx(0.0, 0.0);
        for (int k = 0; k < size; k++) acc = cadd(acc, cmul(products[qi][k], cconj(w_n(k * t))));
        projection[qi][t+GUARD] = cscale(acc, 1.0 / size);
      end
    end

    // Unshifted taps over all N
    tap_power = new[size];
    for (int t = 0; t < size; t++) begin
      cplx_t acc;
      acc = cx(0.0, 0.0);
      for (int k = 0; k < size; k++) acc = cadd(acc, cmul(products[c.qhalf][k], cconj(w_n(k * t))));
      tap_power[t] = cabs2(acc) / real'(size) / real'(size);
    end

    // One LSB of V''
    begin
      longint symbol_energy;
      int     leading;
      int     scale;
      symbol_energy = 0;
      for (int n = 0; n < size; n++) begin
        symbol_energy += longint'(window_sample_re[n]) ** 2 + longint'(window_sample_im[n]) ** 2;
      end
      leading = 0;
      for (int b = 0; b < 63; b++) if ((symbol_energy >> b) != 0) leading = b;
      scale = c.log2n + exponent - fft_shift(c.log2n) + (leading + 2) / 2 - 16;
      if (scale < 0) scale = 0;
      tap_lsb = 2.0 ** scale / real'(size);
    end
  endtask

  // Latest start within four noise taps of the best window
  task automatic place_window(case_t c, bit quiet = 1'b0);
    int  window;
    int  noise_taps;
    int  best_start;
    real best;
    real tap_error  [];
    real margin     [2*GUARD+1];
    real band       [2*GUARD+1];
    real noise_band;
    real error;

    window     = c.taps + c.backoff;
    noise_taps = size / 4 < 32 ? size / 4 : 32;
    error      = TAP_ERROR * tap_lsb;
    tap_error  = new[size];
    for (int t = 0; t < size; t++) tap_error[t] = 2.0 * $sqrt(tap_power[t]) * error + error ** 2;

    noise_energy = 0.0;
    noise_band   = 0.0;
    for (int t = size / 2; t < size / 2 + noise_taps; t++) begin
      noise_energy += tap_power[t];
      noise_band += tap_error[t];
    end

    best       = -1.0;
    best_start = 0;
    for (int start = -GUARD; start <= GUARD; start++) begin
      real sum;
      sum = 0.0;
      for (int t = start; t < start + window; t++) sum += tap_power[wrap(t)];
      window_energy[start+GUARD] = sum;
      if (sum > best) begin
        best       = sum;
        best_start = start;
      end
    end

    // Margins and rounding bands
    rule_start = -GUARD;
    for (int start = -GUARD; start <= GUARD; start++) begin
      margin[start+GUARD] = noise_taps * (window_energy[start+GUARD] - best)
        + TIE_NOISE_TAPS * noise_energy;
      band[start+GUARD] = TIE_NOISE_TAPS * noise_band;
      for (int t = start; t < start + window; t++) begin
        if (t < best_start || t >= best_start + window) begin
          band[start+GUARD] += noise_taps * tap_error[wrap(t)];
        end
      end
      for (int t = best_start; t < best_start + window; t++) begin
        if (t < start || t >= start + window) begin
          band[start+GUARD] += noise_taps * tap_error[wrap(t)];
        end
      end
      if (margin[start+GUARD] >= 0.0) rule_start = start;
    end

    allowed_starts.delete();
    for (int start = -GUARD; start <= GUARD; start++) begin
      bit latest;
      latest = margin[start+GUARD] >= -band[start+GUARD];
      for (int later = start + 1; later <= GUARD; later++) begin
        if (margin[later+GUARD] >= band[later+GUARD]) latest = 1'b0;
      end
      if (latest) allowed_starts.push_back(start);
    end
    // Margins for the report
    if (!quiet) begin
      int  nearest;
      real term;
      term    = TIE_NOISE_TAPS * noise_energy + 1.0e-30;
      nearest = rule_start;
      for (int later = rule_start + 1; later <= GUARD; later++) begin
        if (nearest == rule_start || margin[later+GUARD] > margin[nearest+GUARD]) nearest = later;
      end
      $display("  model: window start %0d clears the threshold by %0.3f of the noise term",
               rule_start, margin[rule_start+GUARD] / term);
      if (nearest != rule_start) begin
        $display("  model: start %0d misses it by %0.3f", nearest, -margin[nearest+GUARD] / term);
      end
      $display("  model: allowed starts %s", start_list(allowed_starts));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model, as the algorithm specification states it
  // ---------------------------------------------------------------------------
  // Estimate on the taps t0 to t0 + L' - 1
  task automatic run_model(case_t c, int t0, bit quiet = 1'b0);
    int    window;
    int    count;
    cplx_t v      [5] [];
    cplx_t m      [5] [5 ];
    cplx_t a      [4] [5 ];
    int    rows   [4];

    window = c.taps + c.backoff;
    count  = 2 * c.qhalf + 1;

    for (int qi = 0; qi < count; qi++) begin
      v[qi] = new[window];
      for (int i = 0; i < window; i++) v[qi][i] = projection[qi][t0+i+GUARD];
    end

    for (int ai = 0; ai < count; ai++) begin
      for (int bi = 0; bi < count; bi++) begin
        cplx_t full;
        cplx_t within_window;
        full = cx(0.0, 0.0);
        within_window = cx(0.0, 0.0);
        for (int k = 0; k < size; k++) begin
          full = cadd(full, cmul(cconj(products[ai][k]), products[bi][k]));
        end
        for (int t = 0; t < window; t++) begin
          within_window = cadd(within_window, cmul(cconj(v[ai][t]), v[bi][t]));
        end
        m[ai][bi] = csub(full, cscale(within_window, size));
      end
    end

    // Reduced system M_rr pbar_r = -m_r0 by Gaussian elimination, whose
    // pivots are those of LDL^H in the order of the unknowns
    for (int i = 0; i < 5; i++) model_pbar[i] = cx(0.0, 0.0);
    model_pbar[2]     = cx(1.0, 0.0);
    model_fallback    = 1'b0;
    model_failed      = 1'b0;
    model_near_limit  = 1'b0;
    model_pivot_ratio = 1.0;
    if (c.qhalf > 0) begin
      int  r;
      real diagonal_max;
      real limit;
      r = 0;
      for (int qi = 0; qi < count; qi++) if (qi != c.qhalf) rows[r++] = qi;
      for (int i = 0; i < r; i++) begin
        for (int j = 0; j < r; j++) a[i][j] = m[rows[i]][rows[j]];
        a[i][r] = cscale(m[rows[i]][c.qhalf], -1.0);
      end
      diagonal_max = a[0][0].re;
      for (int i = 1; i < r; i++) if (a[i][i].re > diagonal_max) diagonal_max = a[i][i].re;
      limit = PIVOT_FRACTION * diagonal_max;
      for (int col = 0; col < r && !model_fallback; col++) begin
        if (diagonal_max > 0.0 && a[col][col].re / diagonal_max < model_pivot_ratio) begin
          model_pivot_ratio = a[col][col].re / diagonal_max;
        end
        if (a[col][col].re <= 0.0 || a[col][col].re < limit) begin
          model_fallback = 1'b1;
          if (a[col][col].re > limit * (1.0 - LIMIT_BAND)) model_near_limit = 1'b1;
          break;
        end
        if (a[col][col].re < limit * (1.0 + LIMIT_BAND)) model_near_limit = 1'b1;
        for (int row = col + 1; row < r; row++) begin
          cplx_t f;
          f = cdiv(a[row][col], a[col][col]);
          for (int j = col; j <= r; j++) a[row][j] = csub(a[row][j], cmul(f, a[col][j]));
        end
      end
      for (int i = r - 1; i >= 0 && !model_fallback; i--) begin
        cplx_t acc;
        acc = a[i][r];
        for (int j = i + 1; j < r; j++) begin
          acc = csub(acc, cmul(a[i][j], model_pbar[rows[j]-c.qhalf+2]));
        end
        model_pbar[rows[i]-c.qhalf+2] = cdiv(acc, a[i][i]);
      end
      for (int qi = 0; qi < 5 && !model_fallback; qi++) begin
        real largest;
        if (qi == 2) continue;
        largest = $sqrt(model_pbar[qi].re ** 2);
        if ($sqrt(model_pbar[qi].im ** 2) > largest) largest = $sqrt(model_pbar[qi].im ** 2);
        if (largest >= COMPONENT_BOUND) model_fallback = 1'b1;
        if (largest > COMPONENT_BOUND * (1.0 - LIMIT_BAND)
            && largest < COMPONENT_BOUND * (1.0 + LIMIT_BAND)) begin
          model_near_limit = 1'b1;
        end
      end
      if (model_fallback) begin
        for (int i = 0; i < 5; i++) model_pbar[i] = cx(0.0, 0.0);
        model_pbar[2] = cx(1.0, 0.0);
      end
    end

    // Taps and response
    model_taps   = new[window];
    model_energy = 0.0;
    for (int t = 0; t < window; t++) begin
      model_taps[t] = cx(0.0, 0.0);
      for (int qi = 0; qi < count; qi++) begin
        model_taps[t] = cadd(model_taps[t], cmul(model_pbar[qi-c.qhalf+2], v[qi][t]));
      end
      model_energy += cabs2(model_taps[t]);
    end
    model_h = new[size];
    for (int k = 0; k < size; k++) begin
      model_h[k] = cx(0.0, 0.0);
      for (int t = 0; t < window; t++) begin
        model_h[k] = cadd(model_h[k], cmul(model_taps[t], w_n(k * (t0 + t))));
      end
    end

    // Energy floors of the symbol and of the channel over the occupied
    // subcarriers
    begin
      real symbol_mean;
      real channel_mean;
      int  occupied;
      symbol_mean = 0.0;
      for (int n = 0; n < size; n++) begin
        symbol_mean += real'(window_sample_re[n]) ** 2 + real'(window_sample_im[n]) ** 2;
      end
      symbol_mean /= size;
      channel_mean = 0.0;
      occupied = 0;
      for (int k = 0; k < size; k++) begin
        if (occ_table[k].kind == SC_NULL) continue;
        channel_mean += cabs2(model_h[k]);
        occupied++;
      end
      channel_mean /= occupied;
      // The symbol energy is compared exactly, so it has no band
      model_failed = symbol_mean < SYMBOL_FLOOR || channel_mean < CHANNEL_FLOOR;
      if (channel_mean > CHANNEL_FLOOR * (1.0 - LIMIT_BAND)
          && channel_mean < CHANNEL_FLOOR * (1.0 + LIMIT_BAND)) begin
        model_near_limit = 1'b1;
      end
      if (!quiet) begin
        $display("  model: smallest pivot %0.3f of the largest diagonal entry, fallback %0b",
                 model_pivot_ratio, model_fallback);
        $display(
          "  model: mean sample power %0.1f LSB^2, mean channel power %0.1f FFT units^2, failed %0b",
          symbol_mean, channel_mean, model_failed);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  task automatic make_tables(case_t c);
    int positions[$];
    int spacing;
    int first;
    int last;
    int half;

    size = 1 << c.log2n;
    for (int k = 0; k < NMAX; k++) fp_table[k] = 2'($urandom_range(3));
    occ_table = '0;
    pilot_table = '0;

    // DC and the band edges are null
    half = size / 2;
    first = c.guard ? 1 : 0;
    last = c.guard ? size - 1 : size;
    for (int k = 0; k < size; k++) begin
      if (k >= first && k < last && !(c.guard && k > half - size / 10 && k < half + size / 10)) begin
        occ_table[k].kind = SC_DATA;
        positions.push_back(k);
      end
    end
    spacing = positions.size() / c.pilots;
    for (int p = 0; p < c.pilots; p++) begin
      int k;
      if (c.pilot_stride > 0) k = c.pilot_first + p * c.pilot_stride;
      else k = positions[p*spacing+spacing/2];
      occ_table[k].kind       = SC_PILOT;
      occ_table[k].pilot      = PILOT_W'(p);
      pilot_table[p].position = SC_W'(k);
      pilot_table[p].value    = 2'($urandom_range(3));
    end

    static_set             = '0;
    static_set.log2n       = 4'(c.log2n);
    static_set.cp_quarter  = c.prefix == size / 4;
    static_set.backoff     = BACKOFF_W'(c.backoff);
    static_set.pilot_count = 6'(c.pilots);
    ctx_state              = '0;
    for (int x = 0; x < CONTEXTS; x++) begin
      ctx_state[x].active       = 1'b1;
      ctx_state[x].set.q_half   = 2'(c.qhalf);
      ctx_state[x].set.chan_len = CHAN_LEN_W'(c.taps);
      ctx_state[x].set.two_fp   = c.two_fp;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  longint cycle;
  longint last_bin_cycle;
  longint last_coef_cycle;
  longint last_inverse_cycle;

  longint solve_start_cycle;
  longint solve_done_cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // The solve's own span is read from inside the unit, for the report only
  always @(posedge clk) begin
    if (u_dut.u_solve.start) solve_start_cycle <= cycle;
    if (u_dut.u_solve.done) solve_done_cycle <= cycle;
  end

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      frame_valid = 1'b0;
      fft_valid   = 1'b0;
      frame_beat  = 'x;
      fft_beat    = 'x;
    end
  endtask

  task automatic send_frames(case_t c, int index, bit gaps);
    for (int j = 0; j < size / LANES; j++) begin
      @(negedge clk);
      frame_valid             = 1'b1;
      frame_beat              = '0;
      frame_beat.sop          = j == 0;
      frame_beat.eop          = j == size / LANES - 1;
      frame_beat.desc.ctx     = CTX_W'(c.ctx);
      frame_beat.desc.kind    = SYM_FULL_PILOT;
      frame_beat.desc.index   = NSYM_W'(index);
      frame_beat.desc.backoff = BACKOFF_W'(c.backoff);
      for (int l = 0; l < LANES; l++) begin
        frame_beat.lane[l].i = SAMPLE_W'(window_sample_re[LANES*j+l]);
        frame_beat.lane[l].q = SAMPLE_W'(window_sample_im[LANES*j+l]);
      end
      if (gaps && $urandom_range(5) == 0) idle(1);
    end
    idle(1);
  endtask

  task automatic send_bins(case_t c, int index, bit gaps, bit measured = 1'b1);
    for (int j = 0; j < size / LANES; j++) begin
      @(negedge clk);
      fft_valid             = 1'b1;
      fft_beat              = '0;
      fft_beat.beat         = BEAT_W'(j);
      fft_beat.sop          = j == 0;
      fft_beat.eop          = j == size / LANES - 1;
      fft_beat.exponent     = EXP_W'(exponent);
      fft_beat.desc.ctx     = CTX_W'(c.ctx);
      fft_beat.desc.kind    = SYM_FULL_PILOT;
      fft_beat.desc.index   = NSYM_W'(index);
      fft_beat.desc.backoff = BACKOFF_W'(c.backoff);
      for (int l = 0; l < LANES; l++) begin
        int k;
        k = reverse(LANES * j + l, c.log2n);
        fft_beat.lane[l].i = BIN_W'(bin_re[k]);
        fft_beat.lane[l].q = BIN_W'(bin_im[k]);
      end
      if (measured && j == size / LANES - 1) last_bin_cycle = cycle;
      if (gaps && $urandom_range(5) == 0) idle(1);
    end
    idle(1);
  endtask

  // ---------------------------------------------------------------------------
  // Output capture
  // ---------------------------------------------------------------------------
  coef_wr_t coefs       [$];
  inv_wr_t  inverses    [$];
  bit       writes_open;
  int       errors;
  int       stray;

  always @(posedge clk) begin
    if (rst_n && coef_valid) begin
      if (!writes_open) stray++;
      coefs.push_back(coef_wr);
      if (coef_wr.last) last_coef_cycle = cycle;
      if (inverses.size() != 0) begin
        $error("coefficient after the reciprocal stream began");
        errors++;
      end
    end
    if (rst_n && inv_valid) begin
      if (!writes_open) stray++;
      inverses.push_back(inv_wr);
      if (inv_wr.last) last_inverse_cycle = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic real db(real ratio);
    return 10.0 * $log10(ratio > 1.0e-30 ? ratio : 1.0e-30);
  endfunction

  // Channel error against the model, from the reciprocals
  function automatic real channel_error_db();
    real error_energy;
    real reference_energy;
    error_energy     = 0.0;
    reference_energy = 0.0;
    foreach (inverses[j]) begin
      for (int l = 0; l < LANES; l++) begin
        int          k;
        chan_entry_t entry;
        cplx_t       inverse;
        k     = LANES * j + l;
        entry = inverses[j].entry[l];
        if (k >= size || occ_table[k].kind == SC_NULL) continue;
        reference_energy += cabs2(model_h[k]);
        if (entry.inv.mant == '0) continue;
        inverse = cscale(
          cx(
            real'(entry.inv.mant.i), real'(entry.inv.mant.q)
          ),
          2.0 ** real'(-(14 + int'(entry.inv.shift)))
        );
        error_energy += cabs2(csub(cdiv(cx(1.0, 0.0), inverse), model_h[k]));
      end
    end
    return db(error_energy / (reference_energy > 0.0 ? reference_energy : 1.0e-30));
  endfunction

  // The model runs on the allowed start nearest the unit's channel. A channel
  // that fits another start clearly better is a placement error, and its
  // values are not compared further.
  localparam real PLACEMENT_MARGIN_DB = 6.0;

  int model_start;
  bit placement_error;

  function automatic string start_list(int starts[$]);
    string text;
    text = "";
    foreach (starts[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", starts[i])};
    return text;
  endfunction

  task automatic choose_start(case_t c);
    real fit     [2*GUARD+1];
    int  fitting;

    fitting = -GUARD;
    for (int start = -GUARD; start <= GUARD; start++) begin
      run_model(c, start, 1'b1);
      fit[start+GUARD] = channel_error_db();
      if (fit[start+GUARD] < fit[fitting+GUARD]) fitting = start;
    end
    model_start = allowed_starts[0];
    foreach (allowed_starts[i]) begin
      if (fit[allowed_starts[i]+GUARD] < fit[model_start+GUARD]) model_start = allowed_starts[i];
    end
    if (allowed_starts.size() > 1) begin
      $display("  window start %0d fits the unit's channel best of those allowed", model_start);
    end
    run_model(c, model_start);

    placement_error = 1'b0;
    if (!model_failed && !c.flags_only && !(fitting inside {allowed_starts})
        && fit[model_start+GUARD] - fit[fitting+GUARD] > PLACEMENT_MARGIN_DB) begin
      $error(
        "%s: the unit's channel fits window start %0d (%0.1f dB), the rule gives %0d (%0.1f dB)",
        c.name, fitting, fit[fitting+GUARD], model_start, fit[model_start+GUARD]);
      errors++;
      placement_error = 1'b1;
    end
  endtask

  task automatic check_case(case_t c);
    int    pilots_seen [int];
    real   worst_pbar;
    real   worst_coef;
    real   worst_inverse;
    real   worst_csi;
    real   error_energy;
    real   true_error;
    real   reference_energy;
    real   rms;
    cplx_t dut_h [];
    int    case_errors;
    bit    values;

    case_errors = 0;
    values      = !model_failed && !c.flags_only && !placement_error;

    // Components
    worst_pbar  = 0.0;
    if (c.qhalf > 0 && !placement_error) begin
      for (int qi = 2 - c.qhalf; qi <= 2 + c.qhalf; qi++) begin
        cplx_t got;
        real   difference;
        got = cx(
          real'(u_dut.u_solve.pbar[qi].re) / 2.0 ** ks_joint_est_pkg::PBAR_FRAC,
          real'(u_dut.u_solve.pbar[qi].im) / 2.0 ** ks_joint_est_pkg::PBAR_FRAC
        );
        difference = $sqrt(cabs2(csub(got, model_pbar[qi])));
        if (difference > worst_pbar) worst_pbar = difference;
        if (c.invariant && qi != 2) begin
          $display("  p(%0d): %0.2e (model %0.2e)", qi - 2, $sqrt(cabs2(got)),
                   $sqrt(cabs2(model_pbar[qi])));
          if ($sqrt(cabs2(got)) > INVARIANT_PBAR) begin
            $error("%s: |p(%0d)| = %g, not zero without phase noise", c.name, qi - 2,
                   $sqrt(cabs2(got)));
            case_errors++;
          end
        end
      end
      if (worst_pbar > PBAR_LIMIT) begin
        $error("%s: components differ from the model by %g", c.name, worst_pbar);
        case_errors++;
      end
    end

    rms = 0.0;
    for (int k = 0; k < size; k++) rms += cabs2(model_h[k]);
    rms = $sqrt(rms / size);

    // Each pilot once, with the last flag on the final write
    worst_coef = 0.0;
    if (coefs.size() != c.pilots) begin
      $error("%s: %0d coefficients written, %0d pilots", c.name, coefs.size(), c.pilots);
      case_errors++;
    end
    foreach (coefs[i]) begin
      int    p;
      int    k;
      cplx_t expected;
      real   difference;
      p = int'(coefs[i].pilot);
      k = int'(pilot_table[p].position);
      if (pilots_seen.exists(p)) begin
        $error("%s: pilot %0d written twice", c.name, p);
        case_errors++;
      end
      pilots_seen[p] = 1;
      if (coefs[i].last != (i == coefs.size() - 1) || coefs[i].ctx != CTX_W'(c.ctx)) begin
        $error("%s: coefficient %0d has last %0b, context %0d", c.name, i, coefs[i].last,
               coefs[i].ctx);
        case_errors++;
      end
      expected = cconj(cmul(model_h[k], qpsk(pilot_table[p].value)));
      difference = $sqrt(cabs2(csub(cx(real'(coefs[i].coef.i), real'(coefs[i].coef.q)), expected)));
      if (model_failed) continue;
      if (difference > worst_coef) worst_coef = difference;
      if (values && difference > COEF_FLOOR + COEF_RELATIVE * rms) begin
        $error("%s: pilot %0d at %0d: (%0d, %0d), model (%0.2f, %0.2f)", c.name, p, k,
               coefs[i].coef.i, coefs[i].coef.q, expected.re, expected.im);
        case_errors++;
      end
    end

    // Reciprocals and CSI in natural order
    worst_inverse    = 0.0;
    worst_csi        = 0.0;
    error_energy     = 0.0;
    true_error       = 0.0;
    reference_energy = 0.0;
    dut_h            = new[size];
    if (inverses.size() != size / LANES) begin
      $error("%s: %0d reciprocal beats, %0d expected", c.name, inverses.size(), size / LANES);
      case_errors++;
    end
    foreach (inverses[j]) begin
      if (int'(inverses[j].beat) != j || inverses[j].last != (j == size / LANES - 1)
          || inverses[j].ctx != CTX_W'(c.ctx)) begin
        $error("%s: reciprocal beat %0d carries beat %0d, last %0b", c.name, j, inverses[j].beat,
               inverses[j].last);
        case_errors++;
      end

      // Estimate flags on the last beat only
      if (!inverses[j].last && inverses[j].est != '0) begin
        $error("%s: reciprocal beat %0d carries flags %b before the last", c.name, j,
               inverses[j].est);
        case_errors++;
      end
      if (inverses[j].last) begin
        $display("  flags: fallback %0b, failed %0b (model %0b, %0b%s)", inverses[j].est.fallback,
                 inverses[j].est.failed, model_fallback, model_failed,
                 model_near_limit ? ", near a limit" : "");
        if (!model_near_limit && (inverses[j].est.fallback != model_fallback
            || inverses[j].est.failed != model_failed)) begin
          $error("%s: flags fallback %0b, failed %0b, the model gives %0b, %0b", c.name,
                 inverses[j].est.fallback, inverses[j].est.failed, model_fallback, model_failed);
          case_errors++;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        int          k;
        chan_entry_t entry;
        cplx_t       inverse;
        real         weight;
        real         relative;
        real         magnitude;
        k     = LANES * j + l;
        entry = inverses[j].entry[l];
        if (j >= size / LANES) continue;
        if (occ_table[k].kind == SC_NULL) begin
          if (entry != '0) begin
            $error("%s: null subcarrier %0d written with %h", c.name, k, entry);
            case_errors++;
          end
          continue;
        end
        if (model_failed) continue;
        inverse = cscale(
          cx(
            real'(entry.inv.mant.i), real'(entry.inv.mant.q)
          ),
          2.0 ** real'(-(14 + int'(entry.inv.shift)))
        );
        dut_h[k] = cdiv(cx(1.0, 0.0), inverse);
        error_energy += cabs2(csub(dut_h[k], model_h[k]));
        true_error += cabs2(csub(dut_h[k], true_response[k]));
        reference_energy += cabs2(model_h[k]);
        relative = $sqrt(cabs2(csub(dut_h[k], model_h[k]))) / rms;
        if (relative > worst_inverse) worst_inverse = relative;
        if (values && !c.low_level && relative > CHANNEL_POINT) begin
          $error("%s: H(%0d) from 1/H off by %g of the rms", c.name, k, relative);
          case_errors++;
        end
        magnitude = $sqrt(real'(entry.inv.mant.i) ** 2 + real'(entry.inv.mant.q) ** 2);
        if (values && entry.inv.shift != '0 && entry.inv.shift != '1
            && (magnitude < 8192.0 || magnitude > 32768.0 * 1.0001)) begin
          $error("%s: 1/H(%0d) mantissa magnitude %0.1f outside [2^13, 2^15)", c.name, k,
                 magnitude);
          case_errors++;
        end
        weight = cabs2(model_h[k]) / model_energy;
        if (weight * 4096.0 >= 65535.0) begin
          if (values && entry.csi != 16'hffff) begin
            $error("%s: CSI(%0d) %0d, expected saturation", c.name, k, entry.csi);
            case_errors++;
          end
        end else begin
          real difference;
          difference = real'(entry.csi) - weight * 4096.0;
          if (difference < 0.0) difference = -difference;
          if (difference / 4096.0 > worst_csi) worst_csi = difference / 4096.0;
          if (values && !c.low_level && difference > CSI_FLOOR + CSI_RELATIVE * weight * 4096.0) begin
            $error("%s: CSI(%0d) %0d, model %0.1f", c.name, k, entry.csi, weight * 4096.0);
            case_errors++;
          end
        end
      end
    end

    $display(
      "  components: max error %0.2e; coefficients: max error %0.3f FFT units (rms |H| %0.1f)",
      worst_pbar, worst_coef, rms);
    $display(
      "  H from 1/H: max error %0.2e of rms; CSI: max error %0.2e; channel vs model %0.1f dB",
      worst_inverse, worst_csi, db(error_energy / reference_energy));
    // The true channel is only a reference without phase noise
    if (c.pn_bandwidth == 0.0) begin
      $display("  channel vs the true channel %0.1f dB", db(true_error / reference_energy));
    end
    if (values && db(error_energy / reference_energy) > CHANNEL_NMSE_DB) begin
      $error("%s: channel error %0.1f dB against the model", c.name, db(
             error_energy / reference_energy));
      case_errors++;
    end
    if (values && c.invariant && db(true_error / reference_energy) > INVARIANT_NMSE_DB) begin
      $error("%s: channel error %0.1f dB against the true channel", c.name, db(
             true_error / reference_energy));
      case_errors++;
    end
    if (stray != 0) begin
      $error("%s: %0d writes outside the estimate", c.name, stray);
      case_errors++;
    end
    errors += case_errors;
  endtask

  // ---------------------------------------------------------------------------
  // One case
  // ---------------------------------------------------------------------------
  int budget_rows;
  int budget_fails;

  task automatic run_case(case_t c, bit gaps);
    int latency;
    int index;

    $display("%s: N=%0d C=%0d L=%0d b=%0d Q=%0d P=%0d", c.name, 1 << c.log2n, c.prefix, c.taps,
             c.backoff, 2 * c.qhalf, c.pilots);
    if (c.tie_power > 0.0) find_tie(c, c.echo_db);
    make_tables(c);
    make_symbol(c);
    project(c);
    place_window(c);
    coefs.delete();
    inverses.delete();
    stray       = 0;
    writes_open = 1'b1;
    index       = c.two_fp ? 1 : 0;

    // With two full-pilot symbols the first one passes by unused
    if (c.two_fp) begin
      send_frames(c, 0, gaps);
      idle(5);
    end
    send_frames(c, index, gaps);
    idle(12);
    if (c.two_fp) begin
      send_bins(c, 0, gaps);
      idle(3);
    end
    send_bins(c, index, gaps);

    // Another context's last full-pilot symbol while busy is ignored
    if (c.intruder) begin
      case_t other;
      other     = c;
      other.ctx = c.ctx ^ 1;
      idle(2);
      if (!busy) begin
        $error("%s: idle before the other context's symbol", c.name);
        errors++;
      end
      send_frames(other, index, 1'b0);
      idle(4);
      send_bins(other, index, 1'b0, 1'b0);
    end

    fork
      begin
        wait (inverses.size() == size / LANES);
        @(negedge clk);
      end
      begin
        repeat (20000) @(negedge clk);
        $error("%s: timeout", c.name);
        errors++;
      end
    join_any
    disable fork;
    repeat (3) @(negedge clk);
    if (busy) begin
      $error("%s: busy after the last write", c.name);
      errors++;
    end
    writes_open = 1'b0;
    choose_start(c);

    latency = int'(last_coef_cycle - last_bin_cycle);
    if (c.qhalf != 0) begin
      $display("  solve: %0d cycles from start to done",
               int'(solve_done_cycle - solve_start_cycle));
    end
    $display("  cycles from the last bin: %0d to the last coefficient, %0d to the last reciprocal",
             latency, int'(last_inverse_cycle - last_bin_cycle));
    if (c.budget > 0) begin
      budget_rows++;
      $display("  budget %0d cycles: %s (%0.2f of budget)", c.budget,
               latency <= c.budget ? "met" : "over", real'(latency) / c.budget);
      if (latency > 2 * c.budget) begin
        $error("%s: %0d cycles, more than twice the budget of %0d", c.name, latency, c.budget);
        errors++;
        budget_fails++;
      end
    end
    check_case(c);
  endtask

  // ---------------------------------------------------------------------------
  // Near tie
  // ---------------------------------------------------------------------------
  // Echo level at the rule's threshold, by bisection on replayed draws
  task automatic find_tie(case_t c, output real level);
    int  seed;
    int  window;
    real low;
    real high;

    seed   = $urandom();
    window = c.taps + c.backoff;
    low    = -80.0;
    high   = 0.0;
    repeat (30) begin
      c.echo_db = (low + high) / 2.0;
      void'($urandom(seed));
      make_tables(c);
      make_symbol(c, 1'b1);
      project(c);
      place_window(c, 1'b1);
      if (rule_start <= c.echo_tap && c.echo_tap < rule_start + window) high = c.echo_db;
      else low = c.echo_db;
    end
    level = high + 10.0 * $log10(c.tie_power);
    $display("  echo at tap %0d, %0.2f dB under the first tap of the channel", c.echo_tap, -level);
    void'($urandom(seed));
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-estimate
  // ---------------------------------------------------------------------------
  // An estimate is cut short by a reset. Nothing may be written after the
  // reset, and the next case shows the unit working again.
  task automatic run_reset(case_t c, int delay);
    $display("%s: N=%0d Q=%0d, reset %0d cycles after the last bin", c.name, 1 << c.log2n,
             2 * c.qhalf, delay);
    make_tables(c);
    make_symbol(c);
    coefs.delete();
    inverses.delete();
    stray       = 0;
    writes_open = 1'b0;
    send_frames(c, 0, 1'b0);
    idle(12);
    send_bins(c, 0, 1'b0);
    idle(delay);
    rst_n = 1'b0;
    stray = 0;
    idle(3);
    rst_n = 1'b1;
    idle(400);
    if (stray != 0 || busy) begin
      $error("%s: %0d writes after the reset, busy %0b", c.name, stray, busy);
      errors++;
    end
    stray = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  function automatic case_t base_case(string name, int log2n, int prefix, int taps, int backoff,
                                      int qhalf);
    case_t c;
    c.name         = name;
    c.log2n        = log2n;
    c.prefix       = prefix;
    c.taps         = taps;
    c.backoff      = backoff;
    c.qhalf        = qhalf;
    c.pilots       = log2n == 6 ? 8 : 16;
    c.pilot_first  = 0;
    c.pilot_stride = 0;
    c.ctx          = 0;
    c.two_fp       = 1'b0;
    c.guard        = 1'b1;
    c.channel      = CHANNEL_EXPONENTIAL;
    c.pn_bandwidth = 20.0e3;
    c.snr_db       = 30.0;
    c.noiseless    = 1'b0;
    c.budget       = 0;
    c.invariant    = 1'b0;
    c.intruder     = 1'b0;
    c.amplitude    = AMPLITUDE;
    c.zero_symbol  = 1'b0;
    c.bin_offset   = 0;
    c.tone         = 0.0;
    c.tone_bin     = -1;
    c.flags_only   = 1'b0;
    c.low_level    = 1'b0;
    c.delay        = 0;
    c.echo_db      = -300.0;
    c.echo_tap     = 0;
    c.paths        = 0;
    c.tie_power    = 0.0;
    c.noise_lsb    = 0.0;
    return c;
  endfunction

  int  window_offsets[5] = '{-16, -5, 0, 9, 16};
  real lead_levels   [3] = '{3.0, 6.0, 10.0};
  int  lead_taps     [3] = '{3, 7, 12};
  real tie_factors   [3] = '{0.7, 1.0, 1.4};
  real low_levels    [3] = '{0.0, 3.0, 6.0};

  // Case runner
  // Every case runs from this one call, because the simulator inlines a task
  // at each of its calls and the cases would multiply the model's code.
  case_t pending_case;
  bit    pending_gaps;
  bit    pending = 1'b0;

  task automatic queue_case(case_t c, bit gaps);
    pending_case = c;
    pending_gaps = gaps;
    pending      = 1'b1;
    wait (!pending);
  endtask

  initial begin
    forever begin
      wait (pending);
      run_case(pending_case, pending_gaps);
      pending = 1'b0;
    end
  end

  initial begin
    case_t c;
    int    seed;
    string test;

    errors       = 0;
    budget_rows  = 0;
    budget_fails = 0;
    cycle        = 0;
    frame_valid  = 1'b0;
    fft_valid    = 1'b0;
    writes_open  = 1'b0;
    stray        = 0;
    static_set   = '0;
    ctx_state    = '0;
    fp_table     = '0;
    occ_table    = '0;
    pilot_table  = '0;
    // A falling edge before the first clock applies the asynchronous reset
    rst_n        = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(4);

    if (!$value$plusargs("test=%s", test)) test = "estimate";

    // Estimate checks
    if (test == "checks") begin
      // A full-pilot symbol of zeros fails at every Q
      for (int qhalf = 0; qhalf <= 2; qhalf++) begin
        c = base_case($sformatf("zero symbol Q=%0d", 2 * qhalf), 9, 64, 48, 16, qhalf);
        c.zero_symbol = 1'b1;
        queue_case(c, 1'b0);
      end

      // A symbol of about 9 and about 25 LSB^2, either side of its floor, with
      // a channel well over its own. At this level the value limits, which
      // are set for the usual level, do not apply, so only the flags and the
      // writes are checked.
      c = base_case("symbol under its floor", 9, 64, 48, 16, 0);
      c.amplitude = 3.0;
      c.flags_only = 1'b1;
      queue_case(c, 1'b0);
      c = base_case("symbol over its floor", 9, 64, 48, 16, 0);
      c.amplitude = 5.0;
      c.flags_only = 1'b1;
      queue_case(c, 1'b0);

      // A symbol exactly at its floor (16 LSB^2 in every sample) is not under
      // it, and its channel is well over its own
      c = base_case("symbol at its floor", 9, 64, 48, 16, 0);
      c.tone = 4.0;
      c.tone_bin = 0;
      c.guard = 1'b0;
      c.noiseless = 1'b1;
      c.flags_only = 1'b1;
      queue_case(c, 1'b0);

      // A tone among the null subcarriers passes the symbol floor, but leaves
      // the channel over the occupied subcarriers under its floor
      for (int qhalf = 0; qhalf <= 1; qhalf++) begin
        c = base_case($sformatf("null-band tone Q=%0d", 2 * qhalf), 9, 64, 48, 16, qhalf);
        c.tone = 8.0;
        c.noiseless = 1'b1;
        queue_case(c, 1'b0);
      end

      // A healthy packet 12 dB weaker trips neither check
      for (int qhalf = 0; qhalf <= 2; qhalf++) begin
        c = base_case($sformatf("12 dB weaker Q=%0d", 2 * qhalf), 9, 64, 48, 16, qhalf);
        c.amplitude = AMPLITUDE / 4.0;
        queue_case(c, 1'b0);
      end
    end

    if (test == "offset") begin
      // A symbol received one subcarrier off makes an ill-conditioned system
      c = base_case("one subcarrier off Q=2", 9, 64, 48, 16, 1);
      c.bin_offset = 1;
      queue_case(c, 1'b0);

      c = base_case("one subcarrier off Q=4", 8, 32, 20, 8, 2);
      c.bin_offset = -1;
      queue_case(c, 1'b1);
    end

    // Channel shifted by -G to +G taps
    if (test == "window") begin
      for (int qhalf = 0; qhalf <= 2; qhalf++) begin
        for (int delay = -GUARD; delay <= GUARD; delay++) begin
          c = base_case($sformatf("offset %0d N=64 Q=%0d", delay, 2 * qhalf), 6, 16, 16, 0, qhalf);
          c.delay = delay;
          queue_case(c, delay % 4 == 1);
        end
      end
      for (int qhalf = 0; qhalf <= 2; qhalf++) begin
        for (int delay = -GUARD; delay <= GUARD; delay++) begin
          c = base_case($sformatf("offset %0d N=512 Q=%0d", delay, 2 * qhalf), 9, 64, 64, 0, qhalf);
          c.delay = delay;
          c.pilots = 32;
          queue_case(c, delay % 4 == 1);
        end
      end

      // Other sizes, a back-off, and a window of 128 taps
      foreach (window_offsets[i]) begin
        for (int log2n = 7; log2n <= 8; log2n++) begin
          c = base_case(
            $sformatf(
              "offset %0d N=%0d", window_offsets[i], 1 << log2n
            ),
            log2n,
            1 << (log2n - 2),
            (1 << (log2n - 2)) - 4,
            4,
            1
          );
          c.delay = window_offsets[i];
          c.guard = 1'b0;
          queue_case(c, 1'b1);
        end
        c = base_case($sformatf("offset %0d N=512 L'=128", window_offsets[i]), 9, 128, 100, 28, 2);
        c.delay = window_offsets[i];
        c.pilots = 32;
        queue_case(c, 1'b0);
      end
    end

    if (test == "placement") begin
      // First path ahead of a decaying channel, before the FFT window
      foreach (lead_levels[i]) begin
        foreach (lead_taps[j]) begin
          c = base_case(
            $sformatf(
              "first path %0d taps early, %0.0f dB under", lead_taps[j], lead_levels[i]
            ),
            9,
            64,
            64,
            0,
            1
          );
          c.channel = CHANNEL_DECAY;
          c.snr_db = 36.0;
          c.echo_db = -lead_levels[i];
          c.echo_tap = -lead_taps[j];
          queue_case(c, 1'b0);
        end
      end
      for (int qhalf = 0; qhalf <= 2; qhalf += 2) begin
        c = base_case($sformatf("first path 7 taps early Q=%0d", 2 * qhalf), 9, 64, 64, 0, qhalf);
        c.channel = CHANNEL_DECAY;
        c.snr_db = 36.0;
        c.echo_db = -6.0;
        c.echo_tap = -7;
        queue_case(c, 1'b1);
      end
      for (int qhalf = 0; qhalf <= 2; qhalf++) begin
        c = base_case($sformatf("first path before the window N=64 Q=%0d", 2 * qhalf), 6, 16, 12, 4,
                      qhalf);
        c.channel = CHANNEL_FLAT;
        c.echo_db = -6.0;
        c.echo_tap = -5;
        queue_case(c, 1'b0);
      end

      // First path beyond the guard
      c = base_case("first path 24 taps early", 9, 64, 64, 0, 1);
      c.channel = CHANNEL_DECAY;
      c.echo_db = -10.0;
      c.echo_tap = -24;
      queue_case(c, 1'b0);

      // Echo at the rule's threshold and 1.5 dB either side. The equal taps
      // and the echo fill the window, so only the echo decides the start.
      foreach (tie_factors[i]) begin
        for (int qhalf = 0; qhalf <= 1; qhalf++) begin
          c = base_case($sformatf("near tie x%0.2f N=64 Q=%0d", tie_factors[i], 2 * qhalf), 6, 16,
                        13, 0, qhalf);
          c.channel = CHANNEL_EQUAL;
          c.paths = 10;
          c.snr_db = 20.0;
          c.echo_tap = -3;
          c.tie_power = tie_factors[i];
          queue_case(c, 1'b0);
        end
        c = base_case($sformatf("near tie x%0.2f N=512 Q=4", tie_factors[i]), 9, 64, 64, 0, 2);
        c.channel = CHANNEL_EQUAL;
        c.paths = 59;
        c.echo_tap = -5;
        c.tie_power = tie_factors[i];
        queue_case(c, 1'b0);
      end

      // Noise alone. Its channel is 18 dB under the usual level, where the
      // unit's fixed error in FFT units exceeds the per-subcarrier limits, so
      // those two are not applied. At 3 LSB rms only the flags are checked.
      for (int qhalf = 0; qhalf <= 1; qhalf++) begin
        c = base_case($sformatf("noise alone Q=%0d", 2 * qhalf), 9, 64, 48, 16, qhalf);
        c.zero_symbol = 1'b1;
        c.noise_lsb = 20.0;
        c.low_level = 1'b1;
        queue_case(c, 1'b0);
      end
      c = base_case("noise alone N=64", 6, 16, 16, 0, 0);
      c.zero_symbol = 1'b1;
      c.noise_lsb = 20.0;
      c.low_level = 1'b1;
      queue_case(c, 1'b0);
      c = base_case("noise at the symbol floor", 9, 64, 48, 16, 0);
      c.zero_symbol = 1'b1;
      c.noise_lsb = 3.0;
      c.flags_only = 1'b1;
      queue_case(c, 1'b0);
    end

    if (test == "low_snr") begin
      // Low SNR
      foreach (low_levels[i]) begin
        for (int qhalf = 0; qhalf <= 2; qhalf++) begin
          c =
            base_case($sformatf("%0.0f dB Q=%0d", low_levels[i], 2 * qhalf), 9, 64, 48, 16, qhalf);
          c.snr_db = low_levels[i];
          queue_case(c, 1'b0);
        end
        c = base_case($sformatf("%0.0f dB N=64", low_levels[i]), 6, 16, 12, 4, 1);
        c.snr_db = low_levels[i];
        queue_case(c, 1'b0);
      end
    end

    if (test == "estimate") begin
      // Flat channel without phase noise or noise, guard bands
      c = base_case("invariant N=64", 6, 16, 16, 0, 2);
      c.channel = CHANNEL_FLAT;
      c.pn_bandwidth = 0.0;
      c.noiseless = 1'b1;
      c.invariant = 1'b1;
      queue_case(c, 1'b0);

      c = base_case("invariant N=512", 9, 64, 48, 16, 1);
      c.channel = CHANNEL_FLAT;
      c.pn_bandwidth = 0.0;
      c.noiseless = 1'b1;
      c.invariant = 1'b1;
      queue_case(c, 1'b0);

      // Back-off with a channel of exactly L taps, no noise
      c = base_case("backoff Q=0", 6, 16, 8, 2, 0);
      c.channel = CHANNEL_EXACT;
      c.pn_bandwidth = 0.0;
      c.noiseless = 1'b1;
      c.invariant = 1'b1;
      queue_case(c, 1'b0);

      c = base_case("backoff Q=2", 8, 64, 20, 12, 1);
      c.channel = CHANNEL_EXACT;
      c.pn_bandwidth = 0.0;
      c.noiseless = 1'b1;
      c.invariant = 1'b1;
      queue_case(c, 1'b0);

      // Budget rows
      c = base_case("budget N=512 Q=2", 9, 64, 48, 16, 1);
      c.budget = 320;
      queue_case(c, 1'b0);

      c = base_case("budget N=512 Q=4", 9, 128, 100, 28, 2);
      c.budget = 750;
      c.pilots = 32;
      queue_case(c, 1'b0);

      c = base_case("budget N=64 Q=4", 6, 16, 12, 4, 2);
      c.budget = 200;
      queue_case(c, 1'b0);

      // The setting that sizes the unit: what the first data symbol can afford
      c = base_case("budget N=512 Q=4 L'=64", 9, 64, 48, 16, 2);
      c.budget = 360;
      c.pilots = 32;
      queue_case(c, 1'b0);

      // Every pilot in the last class, which leaves 352 cycles with the longer
      // CPE of 32 pilots
      c = base_case("budget N=512 Q=4 L'=64 pilots in one class", 9, 64, 8, 56, 2);
      c.budget = 352;
      c.pilots = 32;
      c.guard = 1'b0;
      c.pilot_first = 7;
      c.pilot_stride = 16;
      queue_case(c, 1'b0);

      c = base_case("budget N=64 Q=4 pilots in one class", 6, 16, 12, 4, 2);
      c.budget = 200;
      c.pilots = 16;
      c.guard = 1'b0;
      c.pilot_first = 1;
      c.pilot_stride = 2;
      queue_case(c, 1'b0);

      // Q = 0 and other sizes, stronger phase noise, context 1, two pilot symbols
      c = base_case("Q=0 N=256", 8, 32, 24, 4, 0);
      queue_case(c, 1'b1);

      c = base_case("Q=2 N=128 two symbols", 7, 32, 10, 6, 1);
      c.two_fp = 1'b1;
      c.ctx = 1;
      c.pn_bandwidth = 100.0e3;
      c.guard = 1'b0;
      c.intruder = 1'b1;
      queue_case(c, 1'b1);

      // Reset during the projections and during the reciprocal stream
      c = base_case("reset", 9, 64, 48, 16, 1);
      run_reset(c, 40);
      c = base_case("reset late", 6, 16, 12, 4, 2);
      run_reset(c, 270);

      // Random settings on the fixed seed
      for (int r = 0; r < 3; r++) begin
        int log2n;
        int prefix;
        int taps;
        int backoff;
        log2n = $urandom_range(9, 6);
        prefix = (1 << log2n) / ($urandom_range(1) != 0 ? 4 : 8);
        taps = $urandom_range(prefix, 1);
        backoff = $urandom_range(prefix - taps, 0);
        c = base_case($sformatf("random %0d", r), log2n, prefix, taps, backoff, $urandom_range(2));
        c.pilots = $urandom_range(log2n == 6 ? 12 : 32, 4);
        c.pn_bandwidth = real'($urandom_range(100)) * 1.0e3;
        c.snr_db = real'($urandom_range(40, 20));
        c.guard = $urandom_range(1) != 0;
        queue_case(c, 1'b1);
      end
    end

    // Nothing further may be written
    writes_open = 1'b0;
    idle(500);
    if (stray != 0 || busy) begin
      $error("%0d writes after the last case, busy %0b", stray, busy);
      errors++;
    end

    $display("budget rows run: %0d, over twice the budget: %0d", budget_rows, budget_fails);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
