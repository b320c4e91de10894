// =============================================================================
// ks_joint_est_cmul.sv
// Pipelined complex multiplier, full-width product
// =============================================================================
module ks_joint_est_cmul #(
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

  localparam int P_W = A_W + B_W;

  logic                  en_q;
  logic signed [P_W-1:0] rr_q;
  logic signed [P_W-1:0] ii_q;
  logic signed [P_W-1:0] ri_q;
  logic signed [P_W-1:0] ir_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) en_q <= 1'b0;
    else en_q <= en;
  end

  // Partial products
  always_ff @(posedge clk) begin
    if (en) begin
      rr_q <= P_W'(a_re) * P_W'(b_re);
      ii_q <= P_W'(a_im) * P_W'(b_im);
      ri_q <= P_W'(a_re) * P_W'(b_im);
      ir_q <= P_W'(a_im) * P_W'(b_re);
    end
  end

  // Sums
  always_ff @(posedge clk) begin
    if (en_q) begin
      p_re <= (P_W + 1)'(rr_q) - (P_W + 1)'(ii_q);
      p_im <= (P_W + 1)'(ri_q) + (P_W + 1)'(ir_q);
    end
  end

endmodule
