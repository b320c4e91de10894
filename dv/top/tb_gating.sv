// =============================================================================
// tb_gating.sv
// Gated and test-mode receivers compared cycle by cycle
// =============================================================================
module tb_gating;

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
  // Outputs of the test-mode instance
  // ---------------------------------------------------------------------------
  logic                           open_s_axis_tready;
  logic [GAIN_W-1:0]              open_rf_gain;
  logic                           open_m_axis_tvalid;
  logic [LLRS_PER_BEAT*LLR_W-1:0] open_m_axis_tdata;
  logic                           open_m_axis_tlast;
  logic [LLR_USER_W-1:0]          open_m_axis_tuser;
  logic                           open_m_axis_status_tvalid;
  logic [STATUS_W-1:0]            open_m_axis_status_tdata;
  logic [APB_DATA_W-1:0]          open_prdata;
  logic                           open_pready;
  logic                           open_pslverr;
  logic                           open_irq;

  // ---------------------------------------------------------------------------
  // Design with its clock gates working, driven by the environment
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
  // Same design with every clock gate held open, same inputs
  // ---------------------------------------------------------------------------
`ifdef KS_TB_BUFFERED
  ks_ofdm_rx_buf u_open (
`else
  ks_ofdm_rx_nobuf u_open (
`endif
    .clk                 (clk),
    .rst_n               (bus.rst_n),
    .test_mode           (1'b1),
    .s_axis_tvalid       (bus.s_axis_tvalid),
    .s_axis_tready       (open_s_axis_tready),
    .s_axis_tdata        (bus.s_axis_tdata),
    .rf_gain             (open_rf_gain),
    .m_axis_tvalid       (open_m_axis_tvalid),
    .m_axis_tready       (bus.m_axis_tready),
    .m_axis_tdata        (open_m_axis_tdata),
    .m_axis_tlast        (open_m_axis_tlast),
    .m_axis_tuser        (open_m_axis_tuser),
    .m_axis_status_tvalid(open_m_axis_status_tvalid),
    .m_axis_status_tready(bus.m_axis_status_tready),
    .m_axis_status_tdata (open_m_axis_status_tdata),
    .psel                (bus.psel),
    .penable             (bus.penable),
    .pwrite              (bus.pwrite),
    .paddr               (bus.paddr),
    .pwdata              (bus.pwdata),
    .prdata              (open_prdata),
    .pready              (open_pready),
    .pslverr             (open_pslverr),
    .irq                 (open_irq)
  );

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------
  // Outputs are sampled between edges. Stream payloads are compared while
  // either instance offers a beat, because they carry no meaning otherwise.
  longint unsigned compared;

  initial compared = 0;

  function automatic void compare(string name, logic [255:0] gated, logic [255:0] open);
    if (gated !== open) begin
      $fatal(1, "cycle %0d: %s is 0x%0h with test_mode low and 0x%0h with test_mode high",
             bus.cycle, name, gated, open);
    end
  endfunction

  always @(negedge clk) begin
    compare("s_axis_tready", bus.s_axis_tready, open_s_axis_tready);
    compare("rf_gain", bus.rf_gain, open_rf_gain);
    compare("m_axis_tvalid", bus.m_axis_tvalid, open_m_axis_tvalid);
    if (bus.m_axis_tvalid !== 1'b0 || open_m_axis_tvalid !== 1'b0) begin
      compare("m_axis_tdata", bus.m_axis_tdata, open_m_axis_tdata);
      compare("m_axis_tlast", bus.m_axis_tlast, open_m_axis_tlast);
      compare("m_axis_tuser", bus.m_axis_tuser, open_m_axis_tuser);
    end
    compare("m_axis_status_tvalid", bus.m_axis_status_tvalid, open_m_axis_status_tvalid);
    if (bus.m_axis_status_tvalid !== 1'b0 || open_m_axis_status_tvalid !== 1'b0) begin
      compare("m_axis_status_tdata", bus.m_axis_status_tdata, open_m_axis_status_tdata);
    end
    compare("prdata", bus.prdata, open_prdata);
    compare("pready", bus.pready, open_pready);
    compare("pslverr", bus.pslverr, open_pslverr);
    compare("irq", bus.irq, open_irq);
    compared++;
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    ks_tb_env   env;
    ks_tb_tests tests;
    string      name;
    longint unsigned seed;

    if (!$value$plusargs("test=%s", name)) name = "gating_transparent";
    seed = {$urandom(), $urandom()};
    $display("test %s, %s build, stimulus seed %0d, test_mode low against high", name,
             BUFFERED ? "buffered" : "no-buffer", seed);
    env   = new(bus, BUFFERED, seed, CYCLE_LIMIT);
    tests = new(env);

    // Reset falls 1 ns in, so that a random start state sees its edge
    bus.rst_n = 1'b1;
    #1;
    env.start();
    tests.run(name);
    $display("outputs of the two instances agreed over %0d cycles", compared);
    $finish;
  end

endmodule
