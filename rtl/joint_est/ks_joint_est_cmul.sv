// =============================================================================
// ks_joint_est_cmul.sv
// Pipelined complex multiplier, full-width product
// =============================================================================
module ks_joint_est_cmul
  import ks_joint_est_pkg::*;
#(
  parameter int A_W  = 18,
  parameter int B_W  = 18,
  // Low product bits rounded away in the output sum
  parameter int DROP = 0
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         en,
  input  logic signed [       A_W-1:0] a_re,
  input  logic signed [       A_W-1:0] a_im,
  input  logic signed [       B_W-1:0] b_re,
  input  logic signed [       B_W-1:0] b_im,
  output logic signed [A_W+B_W-DROP:0] p_re,
  output logic signed [A_W+B_W-DROP:0] p_im
);

  localparam int P_W = A_W + B_W + 2;
  localparam int PRODUCT_W = A_W + B_W + 1 - DROP;
  localparam logic signed [P_W-1:0] HALF = DROP == 0 ? '0 : P_W'(1) <<< (DROP - 1);

  // Three products, c (a + b), a (d - c) and b (c + d), for (a + jb)(c + jd)
  logic        [    1:0] en_q;
  logic signed [A_W-1:0] a_re_q;
  logic signed [A_W-1:0] a_im_q;
  logic signed [  A_W:0] a_sum_q;
  logic signed [  B_W:0] b_re_q;
  logic signed [  B_W:0] b_diff_q;
  logic signed [  B_W:0] b_sum_q;
  logic signed [P_W-1:0] both_q;
  logic signed [P_W-1:0] real_q;
  logic signed [P_W-1:0] imag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) en_q <= '0;
    else en_q <= {en_q[0], en};
  end

  // Operand sums
  always_ff @(posedge clk) begin
    if (en) begin
      a_re_q   <= a_re;
      a_im_q   <= a_im;
      a_sum_q  <= (A_W + 1)'(a_re) + (A_W + 1)'(a_im);
      b_re_q   <= (B_W + 1)'(b_re);
      b_diff_q <= (B_W + 1)'(b_im) - (B_W + 1)'(b_re);
      b_sum_q  <= (B_W + 1)'(b_re) + (B_W + 1)'(b_im);
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (en_q[0]) begin
      both_q <= a_sum_q * b_re_q;
      real_q <= P_W'(a_re_q * b_diff_q);
      imag_q <= P_W'(a_im_q * b_sum_q);
    end
  end

  // Output sums
  always_ff @(posedge clk) begin
    if (en_q[1]) begin
      p_re <= PRODUCT_W'((both_q - imag_q + HALF) >>> DROP);
      p_im <= PRODUCT_W'((both_q + real_q + HALF) >>> DROP);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (CMUL_LATENCY != 3) begin : g_latency_check
    $error("ks_joint_est_cmul: the multiplier has three stages");
  end

  // verilator lint_off SYNCASYNCNET
  a_operands_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(
    {a_re, a_im, b_re, b_im}
  ));

  a_latency_matches :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> ##(CMUL_LATENCY-1) en_q[1]);
  // verilator lint_on SYNCASYNCNET

endmodule
