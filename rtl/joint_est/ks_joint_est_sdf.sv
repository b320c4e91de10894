// =============================================================================
// ks_joint_est_sdf.sv
// Radix-2 delay-feedback stage on eight lanes
// =============================================================================
module ks_joint_est_sdf
  import ks_joint_est_pkg::*;
#(
  parameter int SPAN  = 1,
  parameter int IN_DW = 22
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    in_valid,
  input  job_tag_t                in_tag,
  input  logic signed [IN_DW-1:0] in_re    [ENGINE_LANES],
  input  logic signed [IN_DW-1:0] in_im    [ENGINE_LANES],
  output logic                    out_valid,
  output job_tag_t                out_tag,
  output logic signed [  IN_DW:0] out_re   [ENGINE_LANES],
  output logic signed [  IN_DW:0] out_im   [ENGINE_LANES]
);

  localparam int OUT_DW = IN_DW + 1;
  localparam int HALF_BIT = $clog2(SPAN);

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  // It shifts every cycle. Jobs enter as unbroken blocks of at least 2 SPAN
  // elements, so a second-half element always meets its partner at the head.
  logic                     line_valid [        SPAN];
  job_tag_t                 line_tag   [        SPAN];
  logic signed [OUT_DW-1:0] line_re    [        SPAN] [ENGINE_LANES];
  logic signed [OUT_DW-1:0] line_im    [        SPAN] [ENGINE_LANES];

  logic                     second;
  logic                     push_valid;
  job_tag_t                 push_tag;
  logic signed [OUT_DW-1:0] push_re    [ENGINE_LANES];
  logic signed [OUT_DW-1:0] push_im    [ENGINE_LANES];
  logic signed [OUT_DW-1:0] pass_re    [ENGINE_LANES];
  logic signed [OUT_DW-1:0] pass_im    [ENGINE_LANES];

  assign second = in_valid & in_tag.step[HALF_BIT];

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  always_comb begin
    push_valid = in_valid;
    push_tag   = in_tag;
    for (int l = 0; l < ENGINE_LANES; l++) begin
      if (second) begin
        pass_re[l] = line_re[SPAN-1][l] + OUT_DW'(in_re[l]);
        pass_im[l] = line_im[SPAN-1][l] + OUT_DW'(in_im[l]);
        push_re[l] = line_re[SPAN-1][l] - OUT_DW'(in_re[l]);
        push_im[l] = line_im[SPAN-1][l] - OUT_DW'(in_im[l]);
      end else begin
        pass_re[l] = line_re[SPAN-1][l];
        pass_im[l] = line_im[SPAN-1][l];
        push_re[l] = OUT_DW'(in_re[l]);
        push_im[l] = OUT_DW'(in_im[l]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SPAN; s++) line_valid[s] <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      line_valid[0] <= push_valid;
      for (int s = 1; s < SPAN; s++) line_valid[s] <= line_valid[s-1];
      out_valid <= line_valid[SPAN-1];
    end
  end

  always_ff @(posedge clk) begin
    line_tag[0] <= push_tag;
    line_re[0]  <= push_re;
    line_im[0]  <= push_im;
    for (int s = 1; s < SPAN; s++) begin
      line_tag[s] <= line_tag[s-1];
      line_re[s]  <= line_re[s-1];
      line_im[s]  <= line_im[s-1];
    end
    out_tag <= line_tag[SPAN-1];
    out_re  <= pass_re;
    out_im  <= pass_im;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_partner_present :
  assert property (@(posedge clk) disable iff (!rst_n) second |-> line_valid[SPAN-1]);

  a_partner_same_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    second |-> line_tag[SPAN-1].step == (in_tag.step ^ STEP_W'(SPAN))
               && line_tag[SPAN-1].slot == in_tag.slot
               && line_tag[SPAN-1].cls == in_tag.cls);
  // verilator lint_on SYNCASYNCNET

endmodule
