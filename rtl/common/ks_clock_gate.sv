// =============================================================================
// ks_clock_gate.sv
// Clock gate, kit cell or latch model
// =============================================================================
module ks_clock_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_i,
  output logic clk_o
);

`ifdef SYNTHESIS

  // The kit's integrated gate with its test enable, so that synthesis times
  // the enable against the clock as a gating check and builds no latch
  sg13g2_slgcp_1 u_cell (
    .CLK (clk_i),
    .GATE(en_i),
    .SCE (test_i),
    .GCLK(clk_o)
  );

`else

  // ---------------------------------------------------------------------------
  // Latch model
  // ---------------------------------------------------------------------------
  logic enable_latched;

  always_latch begin
    if (!clk_i) enable_latched = en_i | test_i;
  end

  assign clk_o = clk_i & enable_latched;

`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // An unknown enable would give an unknown clock edge, so the enable must be
  // driven from reset before the first rising edge.
  a_enable_known : assert property (@(posedge clk_i) !$isunknown(en_i | test_i));
  // verilog_format: on

endmodule
