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

  localparam int SEARCH_ENERGY_GATE = 16;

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
  // Both scenarios run at N = 512, C = 64 with the energy gate set and the
  // front-end loops enabled
  task automatic program_receiver(ks_tb_env env);
    env.programmer.sync_search[SEARCH_ENERGY_GATE] = 1'b1;
    env.configure(env.new_cfg(512, 64, 8, 16, 16));
    env.apb.write(REG_FE_LOOP, LOOPS_ALL);
  endtask

  // Only noise reaches the input, 3 dB under the wake level of ENERGY_THRESH
  // as at the listening word of the loop tests
  task automatic idle(ks_tb_env env);
    ks_tb_pkt_cfg none    [$];
    expect_e      outcomes[$];
    ks_tb_packet  sent    [$];
    ks_tb_channel channel;
    real          noise_db = db10(real'(env.programmer.sync_energy[15:0])) - LISTEN_MARGIN_DB;

    env.noise_rms        = $sqrt(10.0 ** (noise_db / 10.0));
    env.source.noise_rms = env.noise_rms;
    program_receiver(env);
    channel = env.compose(none, 0, IDLE_SETTLE + IDLE_WINDOW + 2048, sent);
    fork
      env.play(channel, sent, outcomes);
      begin
        repeat (IDLE_SETTLE) @(posedge clk);
        check_listening(env, noise_db);
        open_window();
        repeat (IDLE_WINDOW) @(posedge clk);
        close_window(env, "idle");
      end
    join
  endtask

  // The window opens only with the energy gate read back set and the AGC
  // listening at FE_GAIN, that is with the loops settled and no wake
  task automatic check_listening(ks_tb_env env, real noise_db);
    bit [31:0] search;
    bit [31:0] agc;
    bit [31:0] status;

    env.apb.read(REG_SYNC_SEARCH, search);
    env.apb.read(REG_FE_AGC_EST, agc);
    env.apb.read(REG_STATUS, status);
    $display("power idle: SYNC_SEARCH 0x%08h, AGC state %0d at gain %0d, STATUS 0x%08h",
             search, agc[10:8], agc[5:0], status);
    $display("power idle: noise %0.1f dB over 1 LSB^2, %0.1f dB under the wake level", noise_db,
             LISTEN_MARGIN_DB);
    if (!search[SEARCH_ENERGY_GATE]) env.scoreboard.fail("energy gate not set");
    if (status[2:0] != 3'b001) env.scoreboard.fail("receiver not idle with its back end gated");
    if (agc[10:8] != ks_tb_pkg::AGC_LISTEN || agc[5:0] != env.programmer.gain_word) begin
      env.scoreboard.fail($sformatf("AGC state %0d at gain %0d, expected listening at %0d",
                                    agc[10:8], agc[5:0], env.programmer.gain_word));
    end
  endtask

  // 64-QAM at N = 512, C = 64, Q = 2. The window runs from the start of the
  // second packet to the start of the third, so it holds one whole period of
  // packet and gap after the pipeline has filled.
  task automatic active(ks_tb_env env);
    ks_tb_pkt_cfg list    [$];
    expect_e      outcomes[$];
    ks_tb_packet  sent    [$];
    ks_tb_channel channel;

    program_receiver(env);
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
