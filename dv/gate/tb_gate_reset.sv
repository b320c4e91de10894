// =============================================================================
// tb_gate_reset.sv
// Netlist control outputs out of reset from unknown state
// =============================================================================
module tb_gate_reset;

  import ks_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 400;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_if bus (.clk(clk));

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
`ifdef KS_TB_BUFFERED
  ks_ofdm_rx_buf u_dut (
`else
  ks_ofdm_rx_nobuf u_dut (
`endif
    .clk                 (clk),
    .rst_n               (bus.rst_n),
    .test_mode           (bus.test_mode),
    .s_axis_tvalid       (bus.s_axis_tvalid),
    .s_axis_tready       (bus.s_axis_tready),
    .s_axis_tdata        (bus.s_axis_tdata),
    .rf_gain             (bus.rf_gain),
    .m_axis_tvalid       (bus.m_axis_tvalid),
    .m_axis_tready       (bus.m_axis_tready),
    .m_axis_tdata        (bus.m_axis_tdata),
    .m_axis_tlast        (bus.m_axis_tlast),
    .m_axis_tuser        (bus.m_axis_tuser),
    .m_axis_status_tvalid(bus.m_axis_status_tvalid),
    .m_axis_status_tready(bus.m_axis_status_tready),
    .m_axis_status_tdata (bus.m_axis_status_tdata),
    .psel                (bus.psel),
    .penable             (bus.penable),
    .pwrite              (bus.pwrite),
    .paddr               (bus.paddr),
    .pwdata              (bus.pwdata),
    .prdata              (bus.prdata),
    .pready              (bus.pready),
    .pslverr             (bus.pslverr),
    .irq                 (bus.irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  int errors;
  int checks;

  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(bus.s_axis_tready)) names = {names, " s_axis_tready"};
    if ($isunknown(bus.m_axis_tvalid)) names = {names, " m_axis_tvalid"};
    if ($isunknown(bus.m_axis_status_tvalid)) names = {names, " m_axis_status_tvalid"};
    if ($isunknown(bus.pready)) names = {names, " pready"};
    if ($isunknown(bus.pslverr)) names = {names, " pslverr"};
    if ($isunknown(bus.irq)) names = {names, " irq"};
    if ($isunknown(bus.rf_gain)) names = {names, " rf_gain"};
    return names;
  endfunction

  task automatic check_outputs(string phase);
    string names = unknown_outputs();
    checks++;
    if (names != "") begin
      if (errors < 10) $error("gate reset: unknown %s:%s", phase, names);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Every input is known from time zero and only the registers start unknown.
  // The bus stays idle, so the outputs depend on reset values alone.
  initial begin
    errors                   = 0;
    checks                   = 0;
    bus.rst_n                = 1'b0;
    bus.test_mode            = 1'b0;
    bus.s_axis_tvalid        = 1'b0;
    bus.s_axis_tdata         = '0;
    bus.m_axis_tready        = 1'b1;
    bus.m_axis_status_tready = 1'b1;
    bus.psel                 = 1'b0;
    bus.penable              = 1'b0;
    bus.pwrite               = 1'b0;
    bus.paddr                = '0;
    bus.pwdata               = '0;

    repeat (RESET_CYCLES) @(negedge clk);
    check_outputs("in reset");
    bus.rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_outputs("after reset");
    end

    $display("gate reset: %0d checks, %0d with an unknown control output", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
