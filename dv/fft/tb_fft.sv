// =============================================================================
// tb_fft.sv
// FFT unit testbench, bins checked by check_fft.py
// =============================================================================
module tb_fft;
  import ks_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));
  localparam real PI = 3.14159265358979323846;
  localparam int DRAIN_TIMEOUT = 2000;

  typedef enum int {
    GAP_NONE,
    GAP_BETWEEN,
    GAP_RANDOM
  } gap_e;

  // ---------------------------------------------------------------------------
  // One input symbol
  // ---------------------------------------------------------------------------
  class fft_symbol;
    int unsigned id;
    int unsigned log2n;
    string       name;
    sym_desc_t   desc;
    int          re    [];
    int          im    [];

    function new(int unsigned id, int unsigned log2n, string name);
      this.id      = id;
      this.log2n   = log2n;
      this.name    = name;
      re           = new[1 << log2n];
      im           = new[1 << log2n];
      desc.ctx     = CTX_W'($urandom_range(1));
      desc.kind    = sym_kind_e'($urandom_range(2));
      desc.index   = NSYM_W'(id);
      desc.backoff = BACKOFF_W'($urandom);
    endfunction

    function int size();
      return 1 << log2n;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Symbol factory
  // ---------------------------------------------------------------------------
  class symbol_source;
    int unsigned next_id;

    function new();
      next_id = 0;
    endfunction

    static function int clip(real value);
      int rounded;
      rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
      if (rounded > SAMPLE_MAX) return SAMPLE_MAX;
      if (rounded < SAMPLE_MIN) return SAMPLE_MIN;
      return rounded;
    endfunction

    // In-place radix-2 transform with the inverse sign, no scaling
    static function void inverse_transform(ref real re[], ref real im[]);
      int n;
      int j;
      n = re.size();
      j = 0;
      for (int i = 1; i < n; i++) begin
        int bit_value;
        bit_value = n >> 1;
        while (j & bit_value) begin
          j ^= bit_value;
          bit_value >>= 1;
        end
        j |= bit_value;
        if (i < j) begin
          real t;
          t = re[i];
          re[i] = re[j];
          re[j] = t;
          t = im[i];
          im[i] = im[j];
          im[j] = t;
        end
      end
      for (int span = 2; span <= n; span <<= 1) begin
        real step;
        step = 2.0 * PI / span;
        for (int start = 0; start < n; start += span) begin
          for (int k = 0; k < span / 2; k++) begin
            real wr, wi, xr, xi;
            wr = $cos(step * k);
            wi = $sin(step * k);
            xr = re[start+k+span/2] * wr - im[start+k+span/2] * wi;
            xi = re[start+k+span/2] * wi + im[start+k+span/2] * wr;
            re[start+k+span/2] = re[start+k] - xr;
            im[start+k+span/2] = im[start+k] - xi;
            re[start+k] += xr;
            im[start+k] += xi;
          end
        end
      end
    endfunction

    function fft_symbol create(int unsigned log2n, string name);
      fft_symbol symbol;
      symbol = new(next_id, log2n, name);
      next_id++;
      return symbol;
    endfunction

    // Random QPSK or square QAM on a random share of the subcarriers, scaled
    // to the given RMS per part
    function fft_symbol ofdm(int unsigned log2n, int levels, real rms, string name);
      fft_symbol symbol;
      real re[], im[];
      real power;
      real scale;
      int  n;
      int  used;
      symbol = create(log2n, name);
      n      = symbol.size();
      re     = new[n];
      im     = new[n];
      used   = $urandom_range(n, n / 2);
      for (int k = 0; k < n; k++) begin
        if (k < used) begin
          re[k] = 2.0 * $urandom_range(levels - 1) - (levels - 1);
          im[k] = 2.0 * $urandom_range(levels - 1) - (levels - 1);
        end else begin
          re[k] = 0.0;
          im[k] = 0.0;
        end
      end
      inverse_transform(re, im);
      power = 0.0;
      for (int i = 0; i < n; i++) power += re[i] * re[i] + im[i] * im[i];
      scale = rms / $sqrt(power / (2.0 * n));
      for (int i = 0; i < n; i++) begin
        symbol.re[i] = clip(re[i] * scale);
        symbol.im[i] = clip(im[i] * scale);
      end
      return symbol;
    endfunction

    // Complex tone whose larger part peaks at the given level
    function fft_symbol tone(int unsigned log2n, int bin, real peak, string name);
      fft_symbol symbol;
      real       phase;
      int        n;
      symbol = create(log2n, name);
      n      = symbol.size();
      phase  = 2.0 * PI * $urandom_range(999) / 1000.0;
      for (int i = 0; i < n; i++) begin
        real angle;
        angle        = 2.0 * PI * bin * i / n + phase;
        symbol.re[i] = clip(peak * $cos(angle));
        symbol.im[i] = clip(peak * $sin(angle));
      end
      return symbol;
    endfunction

    function fft_symbol impulse(int unsigned log2n, int position, int re, int im, string name);
      fft_symbol symbol;
      symbol = create(log2n, name);
      for (int i = 0; i < symbol.size(); i++) begin
        symbol.re[i] = 0;
        symbol.im[i] = 0;
      end
      symbol.re[position] = re;
      symbol.im[position] = im;
      return symbol;
    endfunction

    // Uniform noise that reaches the peak on one random sample
    function fft_symbol noise(int unsigned log2n, int peak, string name);
      fft_symbol symbol;
      int        position;
      symbol = create(log2n, name);
      for (int i = 0; i < symbol.size(); i++) begin
        symbol.re[i] = $urandom_range(2 * peak) - peak;
        symbol.im[i] = $urandom_range(2 * peak) - peak;
      end
      position = $urandom_range(symbol.size() - 1);
      if ($urandom_range(1)) symbol.re[position] = $urandom_range(1) ? peak : -peak;
      else symbol.im[position] = $urandom_range(1) ? peak : -peak;
      return symbol;
    endfunction

    function fft_symbol constant(int unsigned log2n, int re, int im, string name);
      fft_symbol symbol;
      symbol = create(log2n, name);
      for (int i = 0; i < symbol.size(); i++) begin
        symbol.re[i] = re;
        symbol.im[i] = im;
      end
      return symbol;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  static_set_t static_set;
  logic        in_valid;
  frame_beat_t in_beat;
  logic        out_valid;
  fft_beat_t   out_beat;
  logic        busy;

  ks_fft #(
    .CFG(CFG_NOBUF)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .static_set(static_set),
    .in_valid  (in_valid),
    .in_beat   (in_beat),
    .out_valid (out_valid),
    .out_beat  (out_beat),
    .busy      (busy)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  symbol_source source;
  string        out_dir;
  int           in_file;
  int           out_file;
  longint       cycle = 0;
  bit           running = 1'b0;
  int           errors;
  int           symbols_sent;
  int           symbols_dropped;
  int           symbols_out;
  fft_symbol    in_flight       [$];

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic idle_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      in_valid <= 1'b0;
    end
  endtask

  task automatic send_symbol(fft_symbol symbol, gap_e gaps);
    int beats;
    beats = symbol.size() / LANES;
    for (int j = 0; j < beats; j++) begin
      if (gaps == GAP_RANDOM && $urandom_range(99) < 25) begin
        idle_cycles($urandom_range(99) < 90 ? $urandom_range(3, 1) : $urandom_range(40, 10));
      end
      @(posedge clk);
      in_valid     <= 1'b1;
      in_beat.sop  <= j == 0;
      in_beat.eop  <= j == beats - 1;
      in_beat.desc <= symbol.desc;
      for (int l = 0; l < LANES; l++) begin
        in_beat.lane[l].i <= SAMPLE_W'(symbol.re[LANES*j+l]);
        in_beat.lane[l].q <= SAMPLE_W'(symbol.im[LANES*j+l]);
      end
    end
    in_flight.push_back(symbol);
    symbols_sent++;
    // The last beat is on the port in the cycle after this edge
    $fwrite(in_file, "sym %0d %0d %s %0d %0d", symbol.id, symbol.log2n, symbol.name, symbol.desc,
            cycle + 1);
    for (int i = 0; i < symbol.size(); i++)
      $fwrite(in_file, " %0d %0d", symbol.re[i], symbol.im[i]);
    $fwrite(in_file, "\n");
  endtask

  task automatic send_burst(fft_symbol symbols[$], gap_e gaps);
    foreach (symbols[s]) begin
      if (gaps == GAP_BETWEEN) idle_cycles($urandom_range(20, 1));
      send_symbol(symbols[s], gaps);
    end
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (busy || in_valid) begin
      @(posedge clk);
      in_valid <= 1'b0;
      waited++;
      if (waited > DRAIN_TIMEOUT) begin
        $error("unit still busy %0d cycles after the last input", DRAIN_TIMEOUT);
        errors++;
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic set_size(int unsigned log2n);
    if (busy) begin
      $error("size changed while busy");
      errors++;
    end
    static_set.log2n <= 4'(log2n);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      $fwrite(out_file, "beat %0d %0d %0d %0d %0d %0d", cycle, out_beat.beat, out_beat.sop,
              out_beat.eop, out_beat.exponent, out_beat.desc);
      for (int l = 0; l < LANES; l++) begin
        int bin_i;
        int bin_q;
        bin_i = out_beat.lane[l].i;
        bin_q = out_beat.lane[l].q;
        $fwrite(out_file, " %0d %0d", bin_i, bin_q);
      end
      $fwrite(out_file, "\n");
      if (!busy) begin
        $error("output beat while not busy");
        errors++;
      end
      if (out_beat.eop) begin
        symbols_out++;
        if (in_flight.size() == 0) begin
          $error("output symbol with none sent");
          errors++;
        end else begin
          void'(in_flight.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddle rounding
  // ---------------------------------------------------------------------------
  // The NumPy check allows a few LSBs, so a wrong tie would pass it. Every sum
  // of each twiddle rank is rounded here to nearest, ties to even, and
  // compared with the rank's own result.
  int rounding_checks = 0;
  int rounding_ties = 0;

  function automatic longint round_even(longint value, int shift);
    longint kept;
    longint dropped;
    longint half;
    kept    = value >>> shift;
    dropped = value - (kept <<< shift);
    half    = longint'(1) <<< (shift - 1);
    if (dropped > half || (dropped == half && kept[0])) return kept + 1;
    return kept;
  endfunction

  task automatic check_rounding(string rank, longint value, int shift, longint rounded);
    rounding_checks++;
    if (value - ((value >>> shift) <<< shift) == longint'(1) <<< (shift - 1)) rounding_ties++;
    if (rounded != round_even(value, shift)) begin
      $error("%s: sum %0d shifted by %0d rounds to %0d, want %0d", rank, value, shift, rounded,
             round_even(value, shift));
      errors++;
    end
  endtask

  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 2; c++) begin
        if (rst_n && u_dut.u_rank_a.sum_valid_q) begin
          check_rounding("rank A", longint'($signed(u_dut.u_rank_a.sum_q[l][c])),
                         u_dut.u_rank_a.SHIFT + int'(u_dut.u_rank_a.sum_scale_q), longint'($signed(
                         u_dut.u_rank_a.rounded[l][c])));
        end
        if (rst_n && u_dut.u_rank_b.sum_valid_q) begin
          check_rounding("rank B", longint'($signed(u_dut.u_rank_b.sum_q[l][c])),
                         u_dut.u_rank_b.SHIFT + int'(u_dut.u_rank_b.sum_scale_q), longint'($signed(
                         u_dut.u_rank_b.rounded[l][c])));
        end
        if (rst_n && u_dut.u_rank_c.sum_valid_q) begin
          check_rounding("rank C", longint'($signed(u_dut.u_rank_c.sum_q[l][c])),
                         u_dut.u_rank_c.SHIFT + int'(u_dut.u_rank_c.sum_scale_q), longint'($signed(
                         u_dut.u_rank_c.rounded[l][c])));
        end
        if (rst_n && u_dut.u_rank_d.sum_valid_q) begin
          check_rounding("rank D", longint'($signed(u_dut.u_rank_d.sum_q[l][c])),
                         u_dut.u_rank_d.SHIFT + int'(u_dut.u_rank_d.sum_scale_q), longint'($signed(
                         u_dut.u_rank_d.rounded[l][c])));
        end
      end
    end
  end

  // Symbols not yet delivered when reset is asserted are dropped, and so is
  // the partial output of the one in progress.
  always @(negedge rst_n) begin
    if (running) begin
      $fwrite(out_file, "reset %0d\n", cycle);
      foreach (in_flight[s]) begin
        $fwrite(in_file, "drop %0d\n", in_flight[s].id);
        symbols_dropped++;
      end
      in_flight = {};
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // Each size gets back-to-back OFDM, OFDM at random levels with random gaps,
  // tones and impulses with gaps between symbols, and out-of-range input.
  task automatic run_size(int unsigned log2n);
    fft_symbol burst[$];
    int        n;
    string     tag;
    n   = 1 << log2n;
    tag = $sformatf("n%0d", n);

    wait_idle();
    set_size(log2n);

    burst = {};
    for (int s = 0; s < 6; s++)
      burst.push_back(source.ofdm(log2n, 2, 350.0, {tag, "_ofdm_qpsk_back_to_back"}));
    for (int s = 0; s < 2; s++)
      burst.push_back(source.ofdm(log2n, 8, 350.0, {tag, "_ofdm_qam64_back_to_back"}));
    send_burst(burst, GAP_NONE);

    burst = {};
    for (int e = 0; e < 4; e++) begin
      burst.push_back(source.ofdm(
                      log2n,
                      4,
                      350.0 / (1 << e) * (0.55 + 0.4 * $urandom_range(
                        100
                      ) / 100.0),
                      {
                        tag, "_ofdm_qam16_levels_random_gaps"
                      }
                      ));
    end
    for (int e = 0; e < 4; e++) begin
      burst.push_back(source.noise(
                      log2n,
                      $urandom_range(
                        2047 >> e, (2047 >> e) / 2 + 1
                      ),
                      {
                        tag, "_noise_each_exponent_random_gaps"
                      }
                      ));
    end
    send_burst(burst, GAP_RANDOM);

    burst = {};
    burst.push_back(source.tone(log2n, $urandom_range(n - 1), 2047.0, {tag, "_tone_full_scale"}));
    burst.push_back(source.tone(log2n, $urandom_range(n - 1), 2047.0, {tag, "_tone_full_scale"}));
    burst.push_back(source.tone(log2n, 0, 2047.0, {tag, "_tone_full_scale"}));
    burst.push_back(source.tone(log2n, n / 2, 2047.0, {tag, "_tone_full_scale"}));
    burst.push_back(source.tone(log2n, $urandom_range(n - 1), 250.0, {tag, "_tone_low_level"}));
    burst.push_back(source.tone(log2n, $urandom_range(n - 1), 130.0, {tag, "_tone_low_level"}));
    burst.push_back(source.impulse(log2n, 0, 2047, -2047, {tag, "_impulse"}));
    burst.push_back(source.impulse(
                    log2n,
                    $urandom_range(
                      n - 1
                    ),
                    $urandom_range(
                      4094
                    ) - 2047,
                    $urandom_range(
                      4094
                    ) - 2047,
                    {
                      tag, "_impulse"
                    }
                    ));
    burst.push_back(source.impulse(log2n, $urandom_range(n - 1), 3, -1, {tag, "_impulse"}));
    send_burst(burst, GAP_BETWEEN);

    burst = {};
    burst.push_back(source.noise(log2n, SAMPLE_MAX, {tag, "_over_range_saturated"}));
    burst.push_back(source.tone(log2n, $urandom_range(n - 1), 8000.0, {tag, "_over_range_saturated"}
                    ));
    burst.push_back(source.constant(log2n, SAMPLE_MIN, SAMPLE_MIN, {tag, "_over_range_saturated"}));
    burst.push_back(source.constant(log2n, 0, 0, {tag, "_zero"}));
    send_burst(burst, GAP_RANDOM);
  endtask

  // Symbols of every size switch sizes with idle between bursts
  task automatic run_mixed();
    int unsigned sizes[] = '{9, 6, 8, 7, 9};
    foreach (sizes[k]) begin
      fft_symbol burst[$];
      wait_idle();
      set_size(sizes[k]);
      burst = {};
      for (int s = 0; s < 3; s++) begin
        burst.push_back(source.ofdm(
                        sizes[k],
                        4,
                        350.0 / (1 << $urandom_range(
                          3
                        )),
                        $sformatf(
                          "n%0d_size_switch", 1 << sizes[k])
                        ));
      end
      send_burst(burst, k % 2 == 0 ? GAP_RANDOM : GAP_NONE);
    end
  endtask

  // A tone on every bin at four levels, back to back
  task automatic run_tone_sweep(int unsigned log2n);
    real levels[] = '{2047.0, 511.0, 255.0, 140.0};
    fft_symbol burst[$];
    wait_idle();
    set_size(log2n);
    burst = {};
    foreach (levels[v]) begin
      for (int k = 0; k < (1 << log2n); k++) begin
        burst.push_back(
          source.tone(
          log2n, k, levels[v], $sformatf("n%0d_tone_sweep_%0d", 1 << log2n, $rtoi(levels[v]))));
      end
    end
    send_burst(burst, GAP_NONE);
  endtask

  // Reset in mid-traffic, then a symbol from the first cycle after reset
  task automatic run_reset();
    fft_symbol burst   [$];
    fft_symbol partial;
    int        beats;
    wait_idle();
    set_size(8);
    burst = {};
    for (int s = 0; s < 3; s++) burst.push_back(source.ofdm(8, 2, 350.0, "n256_before_reset"));
    send_burst(burst, GAP_NONE);

    // Half of one more symbol is on the port when reset is asserted
    partial = source.ofdm(8, 2, 350.0, "n256_cut_by_reset");
    beats   = partial.size() / LANES / 2;
    for (int j = 0; j < beats; j++) begin
      @(posedge clk);
      in_valid     <= 1'b1;
      in_beat.sop  <= j == 0;
      in_beat.eop  <= 1'b0;
      in_beat.desc <= partial.desc;
    end
    rst_n <= 1'b0;
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (busy || out_valid) begin
        $error("busy or output during reset");
        errors++;
      end
    end
    static_set.log2n <= 4'd7;
    @(negedge clk);
    rst_n = 1'b1;

    burst = {};
    burst.push_back(source.ofdm(7, 4, 350.0, "n128_first_cycle_after_reset"));
    burst.push_back(source.tone(7, 5, 1000.0, "n128_first_cycle_after_reset"));
    foreach (burst[s]) send_symbol(burst[s], GAP_NONE);
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = "build/fft";
    in_file  = $fopen({out_dir, "/fft_in.txt"}, "w");
    out_file = $fopen({out_dir, "/fft_out.txt"}, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot open files in %s", out_dir);

    source           = new();
    errors           = 0;
    symbols_sent     = 0;
    symbols_dropped  = 0;
    symbols_out      = 0;
    rst_n            = 1'b1;
    in_valid         = 1'b0;
    in_beat          = '0;
    static_set       = '0;
    static_set.log2n = 4'd6;
    // Reset falls before the first edge so that it also clears a random start
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    running = 1'b1;
    repeat (2) @(posedge clk);

    run_size(6);
    run_size(9);
    run_size(7);
    run_size(8);
    run_mixed();
    for (int unsigned log2n = 6; log2n <= 9; log2n++) run_tone_sweep(log2n);
    run_reset();
    wait_idle();

    if (symbols_out + symbols_dropped != symbols_sent) begin
      $error("%0d symbols sent, %0d delivered and %0d dropped by reset", symbols_sent, symbols_out,
             symbols_dropped);
      errors++;
    end
    $fclose(in_file);
    $fclose(out_file);
    $display("tb_fft: %0d symbols sent, %0d dropped by reset, %0d cycles", symbols_sent,
             symbols_dropped, cycle);
    $display("tb_fft: %0d twiddle sums rounded, %0d of them ties", rounding_checks, rounding_ties);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
