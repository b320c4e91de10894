// =============================================================================
// sg13g2_cells.v
// Ports of kit cells that the RTL places
// =============================================================================
module sg13g2_slgcp_1 (
  output GCLK,
  input  GATE,
  input  CLK,
  input  SCE
);
endmodule
