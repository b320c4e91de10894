// =============================================================================
// RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
// Simulation model of the 1024x16 two-port SRAM macro
// =============================================================================
// The BIST inputs other than the enable are not modelled.
// verilator lint_off UNUSEDSIGNAL
module RM_IHPSG13_2P_1024x16_c2_bm_bist (
  input  logic        A_CLK,
  input  logic        A_MEN,
  input  logic        A_WEN,
  input  logic        A_REN,
  input  logic [ 9:0] A_ADDR,
  input  logic [15:0] A_DIN,
  input  logic        A_DLY,
  output logic [15:0] A_DOUT,
  input  logic [15:0] A_BM,
  input  logic        A_BIST_CLK,
  input  logic        A_BIST_EN,
  input  logic        A_BIST_MEN,
  input  logic        A_BIST_WEN,
  input  logic        A_BIST_REN,
  input  logic [ 9:0] A_BIST_ADDR,
  input  logic [15:0] A_BIST_DIN,
  input  logic [15:0] A_BIST_BM,
  input  logic        B_CLK,
  input  logic        B_MEN,
  input  logic        B_WEN,
  input  logic        B_REN,
  input  logic [ 9:0] B_ADDR,
  input  logic [15:0] B_DIN,
  input  logic        B_DLY,
  output logic [15:0] B_DOUT,
  input  logic [15:0] B_BM,
  input  logic        B_BIST_CLK,
  input  logic        B_BIST_EN,
  input  logic        B_BIST_MEN,
  input  logic        B_BIST_WEN,
  input  logic        B_BIST_REN,
  input  logic [ 9:0] B_BIST_ADDR,
  input  logic [15:0] B_BIST_DIN,
  input  logic [15:0] B_BIST_BM
);

`ifndef SYNTHESIS
  ks_sram_2p_model #(
    .ADDR_W(10),
    .DATA_W(16)
  ) u_core (
    .a_clk    (A_CLK),
    .a_men    (A_MEN),
    .a_wen    (A_WEN),
    .a_ren    (A_REN),
    .a_addr   (A_ADDR),
    .a_din    (A_DIN),
    .a_bm     (A_BM),
    .a_dly    (A_DLY),
    .a_bist_en(A_BIST_EN),
    .a_dout   (A_DOUT),
    .b_clk    (B_CLK),
    .b_men    (B_MEN),
    .b_wen    (B_WEN),
    .b_ren    (B_REN),
    .b_addr   (B_ADDR),
    .b_din    (B_DIN),
    .b_bm     (B_BM),
    .b_dly    (B_DLY),
    .b_bist_en(B_BIST_EN),
    .b_dout   (B_DOUT)
  );
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL
