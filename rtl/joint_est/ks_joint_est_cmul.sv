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
  // Each product is taken in three parts of its second operand, the lower
  // two unsigned and the top one signed, so that no cycle holds more than a
  // narrow multiplier or a three-input sum at the slow corner.
  localparam int PARTS = 3;
  localparam int PART_W = (B_W + 1) / PARTS;
  localparam int TOP_W = B_W + 1 - (PARTS - 1) * PART_W;
  localparam int PART_P_W = A_W + PART_W + 2;

  typedef logic signed [PART_P_W-1:0] part_product_t;

  logic          [      2:0] en_q;
  logic signed   [  A_W-1:0] a_re_q;
  logic signed   [  A_W-1:0] a_im_q;
  logic signed   [    A_W:0] a_sum_q;
  logic signed   [    B_W:0] b_re_q;
  logic signed   [    B_W:0] b_diff_q;
  logic signed   [    B_W:0] b_sum_q;
  part_product_t             both_part_q[  PARTS];
  part_product_t             real_part_q[  PARTS];
  part_product_t             imag_part_q[  PARTS];
  logic signed   [  P_W-1:0] both_q;
  logic signed   [  P_W-1:0] real_q;
  logic signed   [  P_W-1:0] imag_q;
  logic signed   [ PART_W:0] both_low   [PARTS-1];
  logic signed   [ PART_W:0] real_low   [PARTS-1];
  logic signed   [ PART_W:0] imag_low   [PARTS-1];
  logic signed   [TOP_W-1:0] both_top;
  logic signed   [TOP_W-1:0] real_top;
  logic signed   [TOP_W-1:0] imag_top;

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

  // Operand parts
  for (genvar k = 0; k < PARTS - 1; k++) begin : g_low
    assign both_low[k] = $signed({1'b0, b_re_q[k*PART_W+:PART_W]});
    assign real_low[k] = $signed({1'b0, b_diff_q[k*PART_W+:PART_W]});
    assign imag_low[k] = $signed({1'b0, b_sum_q[k*PART_W+:PART_W]});
  end

  assign both_top = b_re_q[B_W-:TOP_W];
  assign real_top = b_diff_q[B_W-:TOP_W];
  assign imag_top = b_sum_q[B_W-:TOP_W];

  // Part products
  always_ff @(posedge clk) begin
    if (en_q[0]) begin
      for (int k = 0; k < PARTS - 1; k++) begin
        both_part_q[k] <= a_sum_q * both_low[k];
        real_part_q[k] <= a_re_q * real_low[k];
        imag_part_q[k] <= a_im_q * imag_low[k];
      end
      both_part_q[PARTS-1] <= a_sum_q * both_top;
      real_part_q[PARTS-1] <= a_re_q * real_top;
      imag_part_q[PARTS-1] <= a_im_q * imag_top;
    end
  end

  // Products
  always_ff @(posedge clk) begin
    if (en_q[1]) begin
      both_q <= (P_W'(both_part_q[2]) <<< (2 * PART_W)) + (P_W'(both_part_q[1]) <<< PART_W)
        + P_W'(both_part_q[0]);
      real_q <= (P_W'(real_part_q[2]) <<< (2 * PART_W)) + (P_W'(real_part_q[1]) <<< PART_W)
        + P_W'(real_part_q[0]);
      imag_q <= (P_W'(imag_part_q[2]) <<< (2 * PART_W)) + (P_W'(imag_part_q[1]) <<< PART_W)
        + P_W'(imag_part_q[0]);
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
