// =============================================================================
// RM_IHPSG13_1P_8192x32_c4.sv
// Simulation model of the 8192x32 one-port SRAM macro
// =============================================================================
module RM_IHPSG13_1P_8192x32_c4 (
  input  logic        A_CLK,
  input  logic        A_MEN,
  input  logic        A_WEN,
  input  logic        A_REN,
  input  logic [12:0] A_ADDR,
  input  logic [31:0] A_DIN,
  input  logic        A_DLY,
  output logic [31:0] A_DOUT
);

`ifndef SYNTHESIS
  ks_sram_1p_model #(
    .ADDR_W(13),
    .DATA_W(32)
  ) u_core (
    .clk    (A_CLK),
    .men    (A_MEN),
    .wen    (A_WEN),
    .ren    (A_REN),
    .addr   (A_ADDR),
    .din    (A_DIN),
    .bm     ('1),
    .dly    (A_DLY),
    .bist_en(1'b0),
    .dout   (A_DOUT)
  );
`endif

endmodule
