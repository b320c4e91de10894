// =============================================================================
// ks_joint_est_cmul.sv
// Pipelined complex multiplier, full-width product
// =============================================================================
module ks_joint_est_cmul
  import ks_joint_est_pkg::*;
#(
  parameter int A_W   = 18,
  parameter int B_W   = 18,
  parameter int PARTS = 1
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
  // Each can be taken in PARTS parts of its second operand, the lower ones
  // unsigned and the top one signed. One part meets the clock at the slow
  // corner in the whole estimator and takes the fewest cells. More parts
  // shorten the product stage at the cost of their registers and sums.
  localparam int PART_W = (B_W + 1) / PARTS;
  localparam int TOP_W = B_W + 1 - (PARTS - 1) * PART_W;
  localparam int PART_P_W = A_W + PART_W + 2;

  typedef logic signed [PART_P_W-1:0] part_product_t;

  logic          [    2:0] en_q;
  logic signed   [A_W-1:0] a_re_q;
  logic signed   [A_W-1:0] a_im_q;
  logic signed   [  A_W:0] a_sum_q;
  logic signed   [  B_W:0] b_re_q;
  logic signed   [  B_W:0] b_diff_q;
  logic signed   [  B_W:0] b_sum_q;
  part_product_t           both_part_q[PARTS];
  part_product_t           real_part_q[PARTS];
  part_product_t           imag_part_q[PARTS];
  logic signed   [P_W-1:0] both_q;
  logic signed   [P_W-1:0] real_q;
  logic signed   [P_W-1:0] imag_q;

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

  // Part products
  always_ff @(posedge clk) begin
    if (en_q[0]) begin
      for (int k = 0; k < PARTS - 1; k++) begin
        both_part_q[k] <= a_sum_q * $signed({1'b0, b_re_q[k*PART_W+:PART_W]});
        real_part_q[k] <= a_re_q * $signed({1'b0, b_diff_q[k*PART_W+:PART_W]});
        imag_part_q[k] <= a_im_q * $signed({1'b0, b_sum_q[k*PART_W+:PART_W]});
      end
      both_part_q[PARTS-1] <= a_sum_q * $signed(b_re_q[B_W-:TOP_W]);
      real_part_q[PARTS-1] <= a_re_q * $signed(b_diff_q[B_W-:TOP_W]);
      imag_part_q[PARTS-1] <= a_im_q * $signed(b_sum_q[B_W-:TOP_W]);
    end
  end

  function automatic logic signed [P_W-1:0] joined(input part_product_t parts[PARTS]);
    joined = '0;
    for (int k = 0; k < PARTS; k++) joined += P_W'(parts[k]) <<< (k * PART_W);
  endfunction

  // Products
  always_ff @(posedge clk) begin
    if (en_q[1]) begin
      both_q <= joined(both_part_q);
      real_q <= joined(real_part_q);
      imag_q <= joined(imag_part_q);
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
  if (PARTS < 1 || B_W + 1 < PARTS) begin : g_parameter_check
    $error("ks_joint_est_cmul: PARTS must be from 1 to B_W + 1");
  end

  // verilator lint_off SYNCASYNCNET
  a_operands_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(
    {a_re, a_im, b_re, b_im}
  ));

  a_latency_matches :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> ##(CMUL_LATENCY-1) en_q[2]);
  // verilator lint_on SYNCASYNCNET

endmodule
