// =============================================================================
// ks_joint_est_power.sv
// Power profile DFT at lags 0 to 4
// =============================================================================
module ks_joint_est_power
  import ks_pkg::*;
  import ks_joint_est_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 clear,
  input  logic                 in_valid,
  input  sample_t [ LANES-1:0] in_lanes,
  input  logic    [BEAT_W-1:0] in_beat,
  input  logic    [       3:0] log2n,
  output g_cplx_t [    LAGS:0] lag,
  output logic                 idle
);

  localparam int POWER_W = 2 * SAMPLE_W;
  localparam int POWER_CUT = 6;
  localparam int SCALED_W = POWER_W - POWER_CUT + 1;
  localparam int PROD_W = SCALED_W + COARSE_W + 1;
  localparam int PAIR_W = PROD_W + 1;
  localparam int QUAD_W = PROD_W + 2;
  localparam int DROP = COARSE_FRAC - G_FRAC - POWER_CUT;
  localparam int STAGES = 6;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [POWER_W-1:0] square_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [QUAD_W-1:0] quad_t;

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-2:0], in_valid};
  end

  assign idle = ~|valid_q & ~in_valid;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  sample_t [LANES-1:0]      sample_q;
  logic    [LANES-1:0][8:0] index_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sample_q <= in_lanes;
      for (int l = 0; l < LANES; l++) index_q[l] <= {in_beat, 2'(l)};
    end
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  square_t [LANES-1:0]      square_i_q;
  square_t [LANES-1:0]      square_q_q;
  logic    [LANES-1:0][8:0] index_hold_q;
  logic    [      3:0]      scale;

  assign scale = 4'(LOG2_NMAX) - log2n;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      index_hold_q <= index_q;
      for (int l = 0; l < LANES; l++) begin
        square_i_q[l] <= sample_q[l].i * sample_q[l].i;
        square_q_q[l] <= sample_q[l].q * sample_q[l].q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power and twiddles
  // ---------------------------------------------------------------------------
  // The products take the power rounded to SCALED_W bits. Lag 0 keeps the
  // full power, because it sets the scale of the profile.
  logic    [LANES-1:0][ POWER_W-1:0] power_q;
  logic    [LANES-1:0][SCALED_W-1:0] scaled_q;
  coarse_t [LANES-1:0][    LAGS-1:0] twiddle_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int l = 0; l < LANES; l++) begin
        logic [POWER_W-1:0] power;
        power = POWER_W'(square_i_q[l] + square_q_q[l]);
        power_q[l] <= power;
        scaled_q[l] <= SCALED_W'(((POWER_W + 1)'(power) + (POWER_W + 1)'(1 << (POWER_CUT - 1))) >> POWER_CUT);
        for (int d = 0; d < LAGS; d++) begin
          twiddle_q[l][d] <= coarse_twiddle(9'((index_hold_q[l] * 3'(d + 1)) << scale));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  prod_t [LANES-1:0][   LAGS-1:0] cosine_q;
  prod_t [LANES-1:0][   LAGS-1:0] sine_q;
  logic  [LANES-1:0][POWER_W-1:0] power_prod_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      power_prod_q <= power_q;
      for (int l = 0; l < LANES; l++) begin
        for (int d = 0; d < LAGS; d++) begin
          cosine_q[l][d] <= $signed({1'b0, scaled_q[l]}) * twiddle_q[l][d].re;
          sine_q[l][d]   <= $signed({1'b0, scaled_q[l]}) * twiddle_q[l][d].im;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane sums
  // ---------------------------------------------------------------------------
  pair_t [        1:0][ LAGS-1:0] cosine_pair_q;
  pair_t [        1:0][ LAGS-1:0] sine_pair_q;
  logic  [        1:0][POWER_W:0] power_pair_q;
  quad_t [   LAGS-1:0]            cosine_quad_q;
  quad_t [   LAGS-1:0]            sine_quad_q;
  logic  [POWER_W+1:0]            power_quad_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int h = 0; h < 2; h++) begin
        power_pair_q[h] <= (POWER_W + 1)'(power_prod_q[2*h]) + (POWER_W + 1)'(power_prod_q[2*h+1]);
        for (int d = 0; d < LAGS; d++) begin
          cosine_pair_q[h][d] <= PAIR_W'(cosine_q[2*h][d]) + PAIR_W'(cosine_q[2*h+1][d]);
          sine_pair_q[h][d]   <= PAIR_W'(sine_q[2*h][d]) + PAIR_W'(sine_q[2*h+1][d]);
        end
      end
    end
    if (valid_q[4]) begin
      power_quad_q <= (POWER_W + 2)'(power_pair_q[0]) + (POWER_W + 2)'(power_pair_q[1]);
      for (int d = 0; d < LAGS; d++) begin
        cosine_quad_q[d] <= QUAD_W'(cosine_pair_q[0][d]) + QUAD_W'(cosine_pair_q[1][d]);
        sine_quad_q[d]   <= QUAD_W'(sine_pair_q[0][d]) + QUAD_W'(sine_pair_q[1][d]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // Lag d collects p_n exp(-j 2 pi d n / N), so the sine term is subtracted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag <= '0;
    end else if (clear) begin
      lag <= '0;
    end else if (valid_q[5]) begin
      lag[0].re <= lag[0].re + (G_W'(power_quad_q) <<< G_FRAC);
      for (int d = 0; d < LAGS; d++) begin
        lag[d+1].re <= lag[d+1].re + G_W'(cosine_quad_q[d] >>> DROP);
        lag[d+1].im <= lag[d+1].im - G_W'(sine_quad_q[d] >>> DROP);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (DROP < 0) begin : g_parameter_check
    $error("ks_joint_est_power: POWER_CUT must not exceed COARSE_FRAC - G_FRAC");
  end

  // verilator lint_off SYNCASYNCNET
  a_lag0_real :
  assert property (@(posedge clk) disable iff (!rst_n) lag[0].im == '0);

  a_lag0_positive :
  assert property (@(posedge clk) disable iff (!rst_n) !lag[0].re[G_W-1]);

  a_no_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> ~|valid_q);
  // verilator lint_on SYNCASYNCNET

endmodule
