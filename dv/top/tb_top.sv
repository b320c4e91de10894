// =============================================================================
// tb_top.sv
// Receiver top-level testbench
// =============================================================================
module tb_top;

  import ks_pkg::*;
  import ks_tb_model_pkg::*;
  import ks_tb_pkg::*;

`ifdef KS_TB_BUFFERED
  localparam bit BUFFERED = 1'b1;
`else
  localparam bit BUFFERED = 1'b0;
`endif

  localparam longint unsigned CYCLE_LIMIT = 400000;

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
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    ks_tb_env   env;
    ks_tb_tests tests;
    string      name;
    longint unsigned seed;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    seed = {$urandom(), $urandom()};
    void'($value$plusargs("stimulus_seed=%d", seed));
    $display("test %s, %s build, stimulus seed %0d", name, BUFFERED ? "buffered" : "no-buffer",
             seed);
    env   = new(bus, BUFFERED, seed, CYCLE_LIMIT);
    tests = new(env);
    env.start();
    tests.run(name);
    $finish;
  end

endmodule
