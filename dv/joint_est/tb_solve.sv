// =============================================================================
// tb_solve.sv
// Reduced-system solve against a double-precision solution
// =============================================================================
module tb_solve;
  import ks_joint_est_pkg::*;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  // Components, the same limit as the estimator's test
  localparam real PBAR_LIMIT = 2.0e-3;
  localparam int CYCLES_Q2 = 24;
  localparam int CYCLES_Q4 = 50;
  localparam int SYSTEMS = 4000;
  // Estimate checks of the interface specification, Section 8.1
  localparam real PIVOT_FRACTION = 1.0 / 16.0;
  localparam real COMPONENT_BOUND = 4.0;
  // Values this close to a limit may go either way
  localparam real LIMIT_BAND = 0.01;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                           clk;
  logic                           rst_n;
  logic                           start;
  logic        [             1:0] qhalf;
  t_cplx_t     [GRAM_ENTRIES-1:0] gram;
  g_cplx_t     [          LAGS:0] lag;
  logic signed [ LAG_SHIFT_W-1:0] lag_shift;
  pbar_t       [      SLOT_W+1:0] pbar;
  logic                           done;
  logic                           fallback;
  logic                           busy;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_joint_est_solve u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .qhalf    (qhalf),
    .gram     (gram),
    .lag      (lag),
    .lag_shift(lag_shift),
    .pbar     (pbar),
    .done     (done),
    .fallback (fallback),
    .busy     (busy)
  );

  // ---------------------------------------------------------------------------
  // System and reference
  // ---------------------------------------------------------------------------
  // With the lags at zero the block is minus the Gram entries and the
  // right-hand side is the Gram entries of the centre column
  real a_re[4][4];
  real a_im[4][4];
  real b_re[4];
  real b_im[4];
  real u_re[4];
  real u_im[4];

  // Expected outcome of the checks, and whether a value lies in the band
  // around a limit
  bit expect_fallback;
  bit near_limit;
  real smallest_ratio;

  function automatic real uniform();
    return real'($urandom % 2000001) / 1.0e6 - 1.0;
  endfunction

  function automatic int entry_of(int row, int column);
    return row * (row + 1) / 2 + column;
  endfunction

  // Gaussian elimination in double precision, no pivoting. Its pivots are
  // those of LDL^H in the order of the unknowns.
  task automatic solve_reference(input int n);
    real m_re[4][5];
    real m_im[4][5];
    real diagonal_max;

    expect_fallback = 1'b0;
    near_limit      = 1'b0;
    diagonal_max    = a_re[0][0];
    for (int i = 1; i < n; i++) if (a_re[i][i] > diagonal_max) diagonal_max = a_re[i][i];
    smallest_ratio = 1.0e30;
    for (int i = 0; i < n; i++) begin
      u_re[i] = 0.0;
      u_im[i] = 0.0;
    end
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        m_re[i][j] = a_re[i][j];
        m_im[i][j] = a_im[i][j];
      end
      m_re[i][n] = b_re[i];
      m_im[i][n] = b_im[i];
    end

    for (int k = 0; k < n; k++) begin
      real limit;
      limit = PIVOT_FRACTION * diagonal_max;
      if (diagonal_max > 0.0 && m_re[k][k] / diagonal_max < smallest_ratio) begin
        smallest_ratio = m_re[k][k] / diagonal_max;
      end
      if (m_re[k][k] <= 0.0 || m_re[k][k] < limit) begin
        expect_fallback = 1'b1;
        if (m_re[k][k] > limit * (1.0 - LIMIT_BAND)) near_limit = 1'b1;
        return;
      end
      if (m_re[k][k] < limit * (1.0 + LIMIT_BAND)) near_limit = 1'b1;
      for (int i = k + 1; i < n; i++) begin
        real power;
        real f_re;
        real f_im;
        power = m_re[k][k] * m_re[k][k] + m_im[k][k] * m_im[k][k];
        f_re  = (m_re[i][k] * m_re[k][k] + m_im[i][k] * m_im[k][k]) / power;
        f_im  = (m_im[i][k] * m_re[k][k] - m_re[i][k] * m_im[k][k]) / power;
        for (int j = k; j <= n; j++) begin
          real t_re;
          real t_im;
          t_re = f_re * m_re[k][j] - f_im * m_im[k][j];
          t_im = f_re * m_im[k][j] + f_im * m_re[k][j];
          m_re[i][j] -= t_re;
          m_im[i][j] -= t_im;
        end
      end
    end

    for (int i = n - 1; i >= 0; i--) begin
      real s_re;
      real s_im;
      real power;
      s_re = m_re[i][n];
      s_im = m_im[i][n];
      for (int j = i + 1; j < n; j++) begin
        s_re -= m_re[i][j] * u_re[j] - m_im[i][j] * u_im[j];
        s_im -= m_re[i][j] * u_im[j] + m_im[i][j] * u_re[j];
      end
      power   = m_re[i][i] * m_re[i][i] + m_im[i][i] * m_im[i][i];
      u_re[i] = (s_re * m_re[i][i] + s_im * m_im[i][i]) / power;
      u_im[i] = (s_im * m_re[i][i] - s_re * m_im[i][i]) / power;
    end

    for (int i = 0; i < n; i++) begin
      real largest;
      largest = u_re[i] < 0.0 ? -u_re[i] : u_re[i];
      if ((u_im[i] < 0.0 ? -u_im[i] : u_im[i]) > largest)
        largest = u_im[i] < 0.0 ? -u_im[i] : u_im[i];
      if (largest >= COMPONENT_BOUND) expect_fallback = 1'b1;
      if (largest > COMPONENT_BOUND * (1.0 - LIMIT_BAND) && largest < COMPONENT_BOUND * (1.0 + LIMIT_BAND)) begin
        near_limit = 1'b1;
      end
    end
  endtask

  // A = R R^H + 0.05 I with rows of R drawn towards the first one, so that a
  // mix near 1 gives a badly conditioned system. The entries are rounded to
  // the Gram format, and the reference solves the rounded system.
  task automatic draw_system(input int n, input real mix, input real scale);
    real r_re[4] [4];
    real r_im[4] [4];
    real p_re[4];
    real p_im[4];

    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        r_re[i][j] = uniform();
        r_im[i][j] = uniform();
        if (i > 0) begin
          r_re[i][j] = mix * r_re[0][j] + (1.0 - mix) * r_re[i][j];
          r_im[i][j] = mix * r_im[0][j] + (1.0 - mix) * r_im[i][j];
        end
      end
    end

    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        a_re[i][j] = 0.0;
        a_im[i][j] = 0.0;
        for (int k = 0; k < n; k++) begin
          a_re[i][j] += r_re[i][k] * r_re[j][k] + r_im[i][k] * r_im[j][k];
          a_im[i][j] += r_im[i][k] * r_re[j][k] - r_re[i][k] * r_im[j][k];
        end
      end
      a_re[i][i] += 0.05;
      a_im[i][i] = 0.0;
    end

    for (int i = 0; i < n; i++) begin
      p_re[i] = 0.2 * uniform();
      p_im[i] = 0.2 * uniform();
    end
    for (int i = 0; i < n; i++) begin
      b_re[i] = 0.0;
      b_im[i] = 0.0;
      for (int j = 0; j < n; j++) begin
        b_re[i] += a_re[i][j] * p_re[j] - a_im[i][j] * p_im[j];
        b_im[i] += a_re[i][j] * p_im[j] + a_im[i][j] * p_re[j];
      end
    end

    load_gram(n, scale);
  endtask

  // The entries are rounded to the Gram format, and the reference solves the
  // rounded system
  task automatic load_gram(input int n, input real scale);
    gram = '0;
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j <= i; j++) begin
        int e;
        e          = entry_of(i, j);
        gram[e].re = -T_W'(longint'(a_re[i][j] * scale));
        gram[e].im = -T_W'(longint'(a_im[i][j] * scale));
        a_re[i][j] = -real'(gram[e].re) / scale;
        a_im[i][j] = -real'(gram[e].im) / scale;
        a_re[j][i] = a_re[i][j];
        a_im[j][i] = -a_im[i][j];
      end
      gram[10+i].re = T_W'(longint'(b_re[i] * scale));
      gram[10+i].im = T_W'(longint'(b_im[i] * scale));
      b_re[i]       = real'(gram[10+i].re) / scale;
      b_im[i]       = real'(gram[10+i].im) / scale;
    end
  endtask

  // A = L D L^H with unit lower L and the given pivots D, so that the pivots
  // of the reference are D in the order of the unknowns. The right-hand side
  // is A p.
  real l_re[4][4];
  real l_im[4][4];
  // Built in the reverse order of the unknowns, so that its given pivots are
  // those of the lower lane and not those that the checks use
  bit reverse_order;

  task automatic draw_factor(input int n);
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        l_re[i][j] = i == j ? 1.0 : (j < i ? 0.3 * uniform() : 0.0);
        l_im[i][j] = j < i ? 0.3 * uniform() : 0.0;
      end
    end
  endtask

  task automatic draw_pivots(input int n, input real pivot[4], input real p_re[4],
                             input real p_im[4], input real scale);
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        a_re[i][j] = 0.0;
        a_im[i][j] = 0.0;
        for (int k = 0; k < n; k++) begin
          a_re[i][j] += pivot[k] * (l_re[i][k] * l_re[j][k] + l_im[i][k] * l_im[j][k]);
          a_im[i][j] += pivot[k] * (l_im[i][k] * l_re[j][k] - l_re[i][k] * l_im[j][k]);
        end
      end
      a_im[i][i] = 0.0;
    end
    for (int i = 0; i < n; i++) begin
      b_re[i] = 0.0;
      b_im[i] = 0.0;
      for (int j = 0; j < n; j++) begin
        b_re[i] += a_re[i][j] * p_re[j] - a_im[i][j] * p_im[j];
        b_im[i] += a_re[i][j] * p_im[j] + a_im[i][j] * p_re[j];
      end
    end
    if (reverse_order) begin
      real t_re[4] [4];
      real t_im[4] [4];
      real c_re[4];
      real c_im[4];
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          t_re[i][j] = a_re[n-1-i][n-1-j];
          t_im[i][j] = a_im[n-1-i][n-1-j];
        end
        c_re[i] = b_re[n-1-i];
        c_im[i] = b_im[n-1-i];
      end
      a_re = t_re;
      a_im = t_im;
      b_re = c_re;
      b_im = c_im;
    end
    load_gram(n, scale);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  int errors;
  real worst;
  int slowest[2];
  int solved;
  int fell_back;
  int in_band;

  // One system through the unit, checked against the reference
  task automatic run_system(input string name, input int n);
    int cycles;

    qhalf = 2'(n / 2);
    solve_reference(n);

    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycles = 1;
    while (!done) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles > slowest[n/2-1]) slowest[n/2-1] = cycles;

    if (near_limit) begin
      in_band++;
      return;
    end

    if (expect_fallback) begin
      fell_back++;
      if (!fallback || pbar != unit_pbar()) begin
        $error("%s (Q=%0d): fallback %0b, components %h, expected the unit centre", name, n,
               fallback, pbar);
        errors++;
      end
      return;
    end

    solved++;
    if (fallback) begin
      $error("%s (Q=%0d): fallback on a system whose smallest pivot is %0.3f of the diagonal",
             name, n, smallest_ratio);
      errors++;
    end

    // Q=2 leaves its components in slots 1 and 3, Q=4 in 0, 1, 3 and 4
    for (int i = 0; i < n; i++) begin
      int  slot;
      real error;
      slot = n == 2 ? 2 * i + 1 : (i < 2 ? i : i + 1);
      error = $sqrt((real'(pbar[slot].re) / 2.0 ** PBAR_FRAC - u_re[i]) ** 2
                    + (real'(pbar[slot].im) / 2.0 ** PBAR_FRAC - u_im[i]) ** 2);
      if (error > worst) worst = error;
      if (error > PBAR_LIMIT) begin
        $error("%s (Q=%0d): component %0d off by %g", name, n, i, error);
        errors++;
      end
    end
  endtask

  function automatic pbar_t [SLOT_W+1:0] unit_pbar();
    unit_pbar       = '0;
    unit_pbar[2].re = PBAR_W'(1 << PBAR_FRAC);
  endfunction

  // A system of the given pivots, with small components unless one is set.
  // A ratio puts the pivot at that position at the ratio of the largest
  // diagonal entry.
  task automatic run_pivots(input string name, input int n, input real pivot[4], input bit expected,
                            input real component = 0.0, input int position = 0,
                            input real ratio = 0.0);
    real p_re[4];
    real p_im[4];
    for (int i = 0; i < 4; i++) begin
      p_re[i] = 0.2 * uniform();
      p_im[i] = 0.2 * uniform();
    end
    if (component != 0.0) p_re[n-1] = component;
    draw_factor(n);
    draw_pivots(n, pivot, p_re, p_im, real'(longint'(1) << 28));
    for (int pass = 0; pass < 4 && ratio > 0.0; pass++) begin
      real diagonal_max;
      diagonal_max = 0.0;
      for (int i = 0; i < n; i++) if (a_re[i][i] > diagonal_max) diagonal_max = a_re[i][i];
      pivot[position] = ratio * diagonal_max;
      draw_pivots(n, pivot, p_re, p_im, real'(longint'(1) << 28));
    end
    run_system(name, n);
    $display("  %s, Q=%0d: smallest pivot %0.4f of the largest diagonal entry, fallback %0b", name,
             n, smallest_ratio, fallback);
    if (expect_fallback != expected || near_limit) begin
      $error("%s (Q=%0d): the reference expects fallback %0b, the case was built for %0b", name, n,
             expect_fallback, expected);
      errors++;
    end
  endtask

  initial begin
    reverse_order = 1'b0;
    errors        = 0;
    worst         = 0.0;
    slowest       = '{0, 0};
    solved        = 0;
    fell_back     = 0;
    in_band       = 0;
    rst_n         = 1'b0;
    start         = 1'b0;
    qhalf         = 2'd1;
    gram          = '0;
    lag           = '0;
    lag_shift     = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Random systems, a fifth of them badly conditioned
    for (int t = 0; t < SYSTEMS; t++) begin
      int  n;
      real mix;
      real scale;

      n     = t % 2 == 0 ? 2 : 4;
      mix   = t % 5 == 0 ? 0.98 : 0.5;
      scale = real'(longint'(1) << (20 + int'($urandom % 15)));
      draw_system(n, mix, scale);
      run_system($sformatf("system %0d (mix %0.2f, scale 2^%0d)", t, mix, $clog2(longint'(scale))),
                 n);
    end
    $display("solve: %0d random systems, %0d solved, %0d fell back, %0d within %0.0f %% of a limit",
             SYSTEMS, solved, fell_back, in_band, 100.0 * LIMIT_BAND);

    // Singular, indefinite and 100-to-1 systems, each weak pivot in every
    // position, and healthy systems 6 and 12 dB weaker than the rest
    for (int n = 2; n <= 4; n += 2) begin
      for (int position = 0; position < n; position++) begin
        real pivot[4];
        pivot = '{1.0, 1.0, 1.0, 1.0};
        pivot[position] = 0.0;
        run_pivots($sformatf("singular at %0d", position), n, pivot, 1'b1);
        pivot[position] = -0.25;
        run_pivots($sformatf("indefinite at %0d", position), n, pivot, 1'b1);
        pivot[position] = 0.01;
        run_pivots($sformatf("100 to 1 at %0d", position), n, pivot, 1'b1);
        pivot[position] = 1.0;
        run_pivots($sformatf("just under the limit at %0d", position), n, pivot, 1'b1, 0.0,
                   position, 0.9 * PIVOT_FRACTION);
        run_pivots($sformatf("just over the limit at %0d", position), n, pivot, 1'b0, 0.0, position,
                   1.1 * PIVOT_FRACTION);
      end
      run_pivots("6 dB weaker", n, '{0.25, 0.25, 0.25, 0.25}, 1'b0);
      run_pivots("12 dB weaker", n, '{0.0625, 0.0625, 0.0625, 0.0625}, 1'b0);
      run_pivots("component at its bound", n, '{1.0, 1.0, 1.0, 1.0}, 1'b1, 5.0);

      // A pivot of 0.05 in the reverse order, which the lower lane meets, while
      // every pivot in the order of the unknowns stays over the limit
      begin
        real pivot[4];
        pivot = '{1.0, 1.0, 1.0, 1.0};
        pivot[n-1] = 0.05;
        reverse_order = 1'b1;
        run_pivots("weak pivot in the reverse order", n, pivot, 1'b0);
        reverse_order = 1'b0;
      end
      run_pivots("component under its bound", n, '{1.0, 1.0, 1.0, 1.0}, 1'b0, 3.5);
    end

    $display("solve: worst component error %g (limit %g)", worst, PBAR_LIMIT);
    $display("solve: start to done at most %0d cycles at Q=2 (limit %0d), %0d at Q=4 (limit %0d)",
             slowest[0], CYCLES_Q2, slowest[1], CYCLES_Q4);
    if (slowest[0] > CYCLES_Q2 || slowest[1] > CYCLES_Q4) begin
      $error("solve: start to done over its limit");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
