// =============================================================================
// ks_joint_est_cmul.sv
// Pipelined complex multiplier, full-width product
// =============================================================================
module ks_joint_est_cmul
  import ks_joint_est_pkg::*;
#(
  parameter int A_W = 18,
  parameter int B_W = 18
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    en,
  input  logic signed [  A_W-1:0] a_re,
  input  logic signed [  A_W-1:0] a_im,
  input  logic signed [  B_W-1:0] b_re,
  input  logic signed [  B_W-1:0] b_im,
  output logic signed [A_W+B_W:0] p_re,
  output logic signed [A_W+B_W:0] p_im
);

  localparam int P_W = A_W + B_W + 2;

  // Three products, c (a + b), a (d - c) and b (c + d), for (a + jb)(c + jd).
  // The sums are registered ahead of the multipliers at their exact widths,
  // and each product is taken in two halves of its second operand, which
  // keeps every multiplier inside one cycle at the slow corner.
  localparam int LOW_W = (B_W + 1) / 2;
  localparam int HIGH_W = B_W + 1 - LOW_W;

  logic        [       2:0] en_q;
  logic signed [   A_W-1:0] a_re_q;
  logic signed [   A_W-1:0] a_im_q;
  logic signed [     A_W:0] a_sum_q;
  logic signed [     B_W:0] b_re_q;
  logic signed [     B_W:0] b_diff_q;
  logic signed [     B_W:0] b_sum_q;
  logic signed [   P_W-1:0] both_low_q;
  logic signed [   P_W-1:0] both_high_q;
  logic signed [   P_W-1:0] real_low_q;
  logic signed [   P_W-1:0] real_high_q;
  logic signed [   P_W-1:0] imag_low_q;
  logic signed [   P_W-1:0] imag_high_q;
  logic signed [   P_W-1:0] both_q;
  logic signed [   P_W-1:0] real_q;
  logic signed [   P_W-1:0] imag_q;
  logic signed [   LOW_W:0] both_low;
  logic signed [   LOW_W:0] real_low;
  logic signed [   LOW_W:0] imag_low;
  logic signed [HIGH_W-1:0] both_high;
  logic signed [HIGH_W-1:0] real_high;
  logic signed [HIGH_W-1:0] imag_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) en_q <= '0;
    else en_q <= {en_q[1:0], en};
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

  // The low half is unsigned and the high half carries the sign
  assign both_low  = $signed({1'b0, b_re_q[LOW_W-1:0]});
  assign real_low  = $signed({1'b0, b_diff_q[LOW_W-1:0]});
  assign imag_low  = $signed({1'b0, b_sum_q[LOW_W-1:0]});
  assign both_high = b_re_q[B_W:LOW_W];
  assign real_high = b_diff_q[B_W:LOW_W];
  assign imag_high = b_sum_q[B_W:LOW_W];

  always_ff @(posedge clk) begin
    if (en_q[0]) begin
      both_low_q  <= P_W'(a_sum_q) * P_W'(both_low);
      both_high_q <= P_W'(a_sum_q) * P_W'(both_high);
      real_low_q  <= P_W'(a_re_q) * P_W'(real_low);
      real_high_q <= P_W'(a_re_q) * P_W'(real_high);
      imag_low_q  <= P_W'(a_im_q) * P_W'(imag_low);
      imag_high_q <= P_W'(a_im_q) * P_W'(imag_high);
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (en_q[1]) begin
      both_q <= (both_high_q <<< LOW_W) + both_low_q;
      real_q <= (real_high_q <<< LOW_W) + real_low_q;
      imag_q <= (imag_high_q <<< LOW_W) + imag_low_q;
    end
  end

  always_ff @(posedge clk) begin
    if (en_q[2]) begin
      p_re <= (A_W + B_W + 1)'(both_q - imag_q);
      p_im <= (A_W + B_W + 1)'(both_q + real_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_operands_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(
    {a_re, a_im, b_re, b_im}
  ));

  a_latency_matches :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> ##(CMUL_LATENCY-1) en_q[2]);
  // verilator lint_on SYNCASYNCNET

endmodule
