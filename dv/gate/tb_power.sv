// =============================================================================
// tb_power.sv
// Switching activity of idle listening and 64-QAM reception
// =============================================================================
module tb_power;

  import ks_pkg::*;
  import ks_tb_model_pkg::*;
  import ks_tb_pkg::*;

  localparam longint unsigned CYCLE_LIMIT = 400000;

  // Idle listening is dumped after the settle time, for the window below
  localparam int IDLE_SETTLE = 2048;
  localparam int IDLE_WINDOW = 6000;

  // Active reception is dumped over one packet period at the minimum gap
  localparam int ACTIVE_PACKETS = 3;
  localparam int ACTIVE_SYMBOLS = 8;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_if bus (.clk(clk));

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  ks_ofdm_rx_nobuf u_dut (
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
  // Dump window
  // ---------------------------------------------------------------------------
  string           dump_file;
  longint unsigned window_start;

  // The dump starts at the window and the run ends with it, because the
  // activity is averaged over the whole dump
  task automatic open_window();
    $dumpfile(dump_file);
    $dumpvars(0, u_dut);
    window_start = bus.cycle;
  endtask

  // Packets still owed when the window closes are not counted as lost
  task automatic close_window(ks_tb_env env, string scenario);
    int errors = env.scoreboard.errors + env.apb.errors;
    $dumpflush;
    $display("power %s: window of %0d cycles from cycle %0d, %0d packets ok before it closed",
             scenario, bus.cycle - window_start, window_start, env.scoreboard.packets_ok);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Reception is enabled with the energy gate at its programmed threshold and
  // only noise reaches the input
  task automatic idle(ks_tb_env env);
    ks_tb_pkt_cfg none    [$];
    expect_e      outcomes[$];
    ks_tb_packet  sent    [$];
    ks_tb_channel channel;

    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    channel = env.compose(none, 0, IDLE_SETTLE + IDLE_WINDOW + 1024, sent);
    fork
      env.play(channel, sent, outcomes);
      begin
        repeat (IDLE_SETTLE) @(posedge clk);
        open_window();
        repeat (IDLE_WINDOW) @(posedge clk);
        close_window(env, "idle");
      end
    join
  endtask

  // 64-QAM at N = 512, C = 64, Q = 2. The window runs from the start of the
  // second packet to the start of the third, so it holds one whole period of
  // packet and gap after the pipeline has filled.
  task automatic active(ks_tb_env env);
    ks_tb_pkt_cfg list    [$];
    expect_e      outcomes[$];
    ks_tb_packet  sent    [$];
    ks_tb_channel channel;

    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    for (int p = 0; p < ACTIVE_PACKETS; p++) begin
      ks_tb_pkt_cfg pkt = env.new_pkt();
      pkt.modulation = MOD_QAM64;
      pkt.q          = 2;
      pkt.nsym       = ACTIVE_SYMBOLS;
      pkt.snr_db     = 35.0;
      pkt.cfo_hz     = 40.0e3;
      pkt.gap        = MIN_GAP;
      list.push_back(pkt);
      outcomes.push_back(EXPECT_OK);
    end
    channel = env.compose(list, 512, 4096, sent);
    fork
      env.play(channel, sent, outcomes);
      begin
        wait (env.batch.size() == ACTIVE_PACKETS);
        env.wait_position(env.batch[ACTIVE_PACKETS-2].air_start);
        open_window();
        env.wait_position(env.batch[ACTIVE_PACKETS-1].air_start);
        close_window(env, "active");
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    ks_tb_env        env;
    string           scenario;
    longint unsigned seed;

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "idle";
    if (!$value$plusargs("dump=%s", dump_file)) dump_file = {scenario, ".vcd"};
    seed = {$urandom(), $urandom()};
    $display("power scenario %s, stimulus seed %0d", scenario, seed);
    env = new(bus, 1'b0, seed, CYCLE_LIMIT);
    env.start();
    case (scenario)
      "idle":   idle(env);
      "active": active(env);
      default:  $fatal(1, "unknown scenario %s", scenario);
    endcase
    $fatal(1, "power %s: the window did not close", scenario);
  end

endmodule
