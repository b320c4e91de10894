// =============================================================================
// joint_est_gram_from_reset.sv
// Gram unit held in reset for its first cycle
// =============================================================================
module joint_est_gram_from_reset
  import ks_joint_est_pkg::*;
(
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic      [             3:0]                log2n,
  input  logic      [             2:0]                wlog,
  input  logic      [             1:0]                qhalf,
  input  logic      [       TAP_W-1:0]                taps,
  input  logic                                        start_gram,
  input  logic                                        start_taps,
  input  logic                                        start_channel,
  input  pbar_t     [      SLOT_W+1:0]                pbar,
  output logic      [ENGINE_LANES-1:0]                rd_en,
  output logic      [ENGINE_LANES-1:0][WS_BANK_W-1:0] rd_bank,
  output logic      [ENGINE_LANES-1:0][WS_ADDR_W-1:0] rd_addr,
  input  v_lanes_t                                    rd_data,
  output logic      [ENGINE_LANES-1:0]                wr_en,
  output logic      [ENGINE_LANES-1:0][WS_BANK_W-1:0] wr_bank,
  output logic      [ENGINE_LANES-1:0][WS_ADDR_W-1:0] wr_addr,
  output v_lanes_t                                    wr_data,
  output logic                                        mul_valid,
  output logic signed [MUL_A_W-1:0]                   mul_a_re [ENGINE_LANES],
  output logic signed [MUL_A_W-1:0]                   mul_a_im [ENGINE_LANES],
  output logic signed [MUL_B_W-1:0]                   mul_b_re [ENGINE_LANES],
  output logic signed [MUL_B_W-1:0]                   mul_b_im [ENGINE_LANES],
  input  logic signed [MUL_P_W-1:0]                   mul_re   [ENGINE_LANES],
  input  logic signed [MUL_P_W-1:0]                   mul_im   [ENGINE_LANES],
  output logic                                        out_valid,
  output job_tag_t                                    out_tag,
  output in_lanes_t                                   out_data,
  output t_cplx_t   [GRAM_ENTRIES-1:0]                gram,
  output logic      [         E_W-1:0]                energy,
  output logic                                        gram_done,
  output logic                                        taps_done,
  output logic                                        busy
);

  // Both designs start from an arbitrary state, so the first cycle resets them
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  ks_joint_est_gram u_dut (
    .clk          (clk),
    .rst_n        (rst_n && started),
    .log2n        (log2n),
    .wlog         (wlog),
    .qhalf        (qhalf),
    .taps         (taps),
    .start_gram   (start_gram),
    .start_taps   (start_taps),
    .start_channel(start_channel),
    .pbar         (pbar),
    .rd_en        (rd_en),
    .rd_bank      (rd_bank),
    .rd_addr      (rd_addr),
    .rd_data      (rd_data),
    .wr_en        (wr_en),
    .wr_bank      (wr_bank),
    .wr_addr      (wr_addr),
    .wr_data      (wr_data),
    .mul_valid    (mul_valid),
    .mul_a_re     (mul_a_re),
    .mul_a_im     (mul_a_im),
    .mul_b_re     (mul_b_re),
    .mul_b_im     (mul_b_im),
    .mul_re       (mul_re),
    .mul_im       (mul_im),
    .out_valid    (out_valid),
    .out_tag      (out_tag),
    .out_data     (out_data),
    .gram         (gram),
    .energy       (energy),
    .gram_done    (gram_done),
    .taps_done    (taps_done),
    .busy         (busy)
  );

endmodule
