// =============================================================================
// RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
// Simulation model of the 4096x16 one-port SRAM macro
// =============================================================================
// The BIST inputs other than the enable are not modelled.
// verilator lint_off UNUSEDSIGNAL
module RM_IHPSG13_1P_4096x16_c3_bm_bist (
  input  logic        A_CLK,
  input  logic        A_MEN,
  input  logic        A_WEN,
  input  logic        A_REN,
  input  logic [11:0] A_ADDR,
  input  logic [15:0] A_DIN,
  input  logic        A_DLY,
  output logic [15:0] A_DOUT,
  input  logic [15:0] A_BM,
  input  logic        A_BIST_CLK,
  input  logic        A_BIST_EN,
  input  logic        A_BIST_MEN,
  input  logic        A_BIST_WEN,
  input  logic        A_BIST_REN,
  input  logic [11:0] A_BIST_ADDR,
  input  logic [15:0] A_BIST_DIN,
  input  logic [15:0] A_BIST_BM
);

`ifndef SYNTHESIS
  ks_sram_1p_model #(
    .ADDR_W(12),
    .DATA_W(16)
  ) u_core (
    .clk    (A_CLK),
    .men    (A_MEN),
    .wen    (A_WEN),
    .ren    (A_REN),
    .addr   (A_ADDR),
    .din    (A_DIN),
    .bm     (A_BM),
    .dly    (A_DLY),
    .bist_en(A_BIST_EN),
    .dout   (A_DOUT)
  );
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL
