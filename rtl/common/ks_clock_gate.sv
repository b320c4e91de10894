// =============================================================================
// ks_clock_gate.sv
// Latch-based clock gate model
// =============================================================================
module ks_clock_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_i,
  output logic clk_o
);

  logic enable_latched;

  always_latch begin
    if (!clk_i) enable_latched = en_i | test_i;
  end

  assign clk_o = clk_i & enable_latched;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // An unknown enable would give an unknown clock edge, so the enable must be
  // driven from reset before the first rising edge.
  a_enable_known : assert property (@(posedge clk_i) !$isunknown(en_i | test_i));
  // verilog_format: on

endmodule
