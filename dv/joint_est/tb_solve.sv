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
    .busy     (busy)
  );

  // ---------------------------------------------------------------------------
  // System and reference
  // ---------------------------------------------------------------------------
  // With the lags at zero the block is minus the Gram entries and the
  // right-hand side is the Gram entries of the centre column
  real a_re[4] [4];
  real a_im[4] [4];
  real b_re[4];
  real b_im[4];
  real u_re[4];
  real u_im[4];

  function automatic real uniform();
    return real'($urandom % 2000001) / 1.0e6 - 1.0;
  endfunction

  function automatic int entry_of(int row, int column);
    return row * (row + 1) / 2 + column;
  endfunction

  // Gaussian elimination in double precision, no pivoting
  task automatic solve_reference(input int n);
    real m_re[4][5];
    real m_im[4][5];
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        m_re[i][j] = a_re[i][j];
        m_im[i][j] = a_im[i][j];
      end
      m_re[i][n] = b_re[i];
      m_im[i][n] = b_im[i];
    end

    for (int k = 0; k < n; k++) begin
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

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  int  errors;
  real worst;
  int  slowest[2];

  initial begin
    errors    = 0;
    worst     = 0.0;
    slowest   = '{0, 0};
    rst_n     = 1'b0;
    start     = 1'b0;
    qhalf     = 2'd1;
    gram      = '0;
    lag       = '0;
    lag_shift = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int t = 0; t < SYSTEMS; t++) begin
      int  n;
      int  cycles;
      real mix;
      real scale;

      n     = t % 2 == 0 ? 2 : 4;
      mix   = t % 5 == 0 ? 0.98 : 0.5;
      scale = real'(longint'(1) << (20 + int'($urandom % 15)));
      qhalf = 2'(n / 2);
      draw_system(n, mix, scale);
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

      // Q=2 leaves its components in slots 1 and 3, Q=4 in 0, 1, 3 and 4
      for (int i = 0; i < n; i++) begin
        int  slot;
        real error;
        slot = n == 2 ? 2 * i + 1 : (i < 2 ? i : i + 1);
        error = $sqrt((real'(pbar[slot].re) / 2.0 ** PBAR_FRAC - u_re[i]) ** 2
                      + (real'(pbar[slot].im) / 2.0 ** PBAR_FRAC - u_im[i]) ** 2);
        if (error > worst) worst = error;
        if (error > PBAR_LIMIT) begin
          $error("system %0d (Q=%0d, mix %0.2f, scale 2^%0d): component %0d off by %g", t, n, mix,
                 $clog2(longint'(scale)), i, error);
          errors++;
        end
      end
    end

    $display("solve: %0d systems, worst component error %g (limit %g)", SYSTEMS, worst, PBAR_LIMIT);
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
