// =============================================================================
// ks_tb_env.svh
// Environment: components, reset, configuration and packet batches
// =============================================================================
class ks_tb_env;

  virtual ks_tb_if   vif;
  bit                buffered;
  ks_rng             rng;
  ks_tb_apb          apb;
  ks_tb_programmer   programmer;
  ks_tb_source       source;
  ks_tb_llr_sink     llr_sink;
  ks_tb_status_sink  status_sink;
  ks_tb_scoreboard   scoreboard;
  ks_tb_watchdog     watchdog;
  ks_tb_static_cfg   cfg;
  ks_tb_transmitter  tx;
  real               noise_rms;
  int                packets;
  bit                enabled;

  // Packets of the batch being sent, set before its first sample goes out
  ks_tb_packet       batch[$];

  function new(virtual ks_tb_if vif, bit buffered, longint unsigned seed,
               longint unsigned cycle_limit);
    this.vif         = vif;
    this.buffered    = buffered;
    this.rng         = new(seed);
    this.noise_rms   = 2.0;
    this.apb         = new(vif);
    this.programmer     = new(apb);
    this.source      = new(vif, rng, noise_rms);
    this.llr_sink    = new(vif, rng);
    this.status_sink = new(vif, rng);
    this.scoreboard  = new(buffered, source, llr_sink, status_sink);
    this.watchdog    = new(vif, cycle_limit);
    this.packets     = 0;
    this.enabled     = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Start and reset
  // ---------------------------------------------------------------------------
  task automatic start();
    string path;
    if ($value$plusargs("adc_replay=%s", path)) source.load_replay(path);
    apb.idle();
    vif.test_mode = 1'b0;
    vif.rst_n     = 1'b0;
    source.run();
    llr_sink.run();
    status_sink.run();
    scoreboard.run();
    watchdog.run();
    reset(16, 1'b1);
  endtask

  // Holds reset for the given cycles, then checks s_axis_tready over the
  // three edges after the release. With early_access the first APB access
  // starts in the first cycle after s_axis_tready rises.
  task automatic reset(int cycles, bit first = 1'b0, bit early_access = 1'b0);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    if (!first) scoreboard.reset_epoch();
    enabled = 1'b0;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      if (edge_count == 3 && early_access) begin
        fork
          check_build_register();
        join_none
      end
      @(negedge vif.clk);
      if (vif.s_axis_tready !== (edge_count == 3)) begin
        scoreboard.fail($sformatf("s_axis_tready %b after rising edge %0d of reset release",
                                  vif.s_axis_tready, edge_count));
      end
      if (edge_count < 3 && (vif.pready !== 1'b0 || vif.m_axis_tvalid !== 1'b0
                             || vif.m_axis_status_tvalid !== 1'b0)) begin
        scoreboard.fail($sformatf("port active after rising edge %0d of reset release",
                                  edge_count));
      end
    end
    watchdog.progress("reset released");
  endtask

  // Called before the third rising edge. The setup phase is the cycle after
  // that edge, so a transfer with no wait state completes two edges later.
  task automatic check_build_register();
    bit [31:0] value;
    longint unsigned third_edge = vif.cycle + 1;
    apb.read(REG_BUILD, value);
    if (value[31:16] != BUILD_ID || value[12] != buffered || value[11:0] != NMAX) begin
      scoreboard.fail($sformatf("BUILD reads 0x%08h", value));
    end
    if (apb.completed != third_edge + 2) begin
      scoreboard.fail($sformatf("first access after reset completed %0d edges after the third",
                                apb.completed - third_edge));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic configure(ks_tb_static_cfg cfg);
    if (enabled) begin
      programmer.enable(1'b0);
      programmer.wait_idle();
    end
    this.cfg = cfg;
    this.tx  = new(cfg, rng);
    tx.count = packets;
    programmer.configure(cfg);
    programmer.enable(1'b1);
    enabled = 1'b1;
    watchdog.progress($sformatf("configured %s", cfg.describe()));
    $display("[%0d] configured %s", vif.cycle, cfg.describe());
  endtask

  function ks_tb_static_cfg new_cfg(int n, int prefix, int backoff, int pilots, int guard);
    ks_tb_static_cfg result = new(n, prefix, backoff, pilots);
    result.build_tables(rng, guard);
    return result;
  endfunction

  function ks_tb_pkt_cfg new_pkt();
    ks_tb_pkt_cfg result = new(cfg.prefix, cfg.backoff, cfg.max_nsym);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Packet batches
  // ---------------------------------------------------------------------------
  // Builds the air stream of the batch, loads it into the source, and writes
  // each packet's settings once the previous packet has ended in the air
  task automatic send(ks_tb_pkt_cfg list[$], expect_e outcomes[$], int lead = 512,
                      int tail = 4096, output ks_tb_packet sent[$]);
    ks_tb_channel channel = compose(list, lead, tail, sent);
    play(channel, sent, outcomes);
  endtask

  // Air stream of a batch. The packets' settings can still change before play.
  function ks_tb_channel compose(ks_tb_pkt_cfg list[$], int lead, int tail,
                                 output ks_tb_packet sent[$]);
    ks_tb_channel channel = new(rng, noise_rms);
    sent.delete();
    channel.append_silence(lead);
    foreach (list[p]) begin
      ks_tb_packet packet = tx.build(list[p]);
      channel.append_packet(packet);
      channel.append_silence(list[p].gap);
      sent.push_back(packet);
    end
    channel.append_silence(tail);
    channel.finish();
    packets = tx.count;
    return channel;
  endfunction

  task automatic play(ks_tb_channel channel, ks_tb_packet sent[$], expect_e outcomes[$]);
    int offset;

    batch.delete();
    if (sent.size() > 0) programmer.write_packet(sent[0].pkt);
    offset = source.load(channel);
    foreach (sent[p]) begin
      sent[p].air_start   += offset;
      sent[p].air_fp_body += offset;
      scoreboard.add(sent[p], outcomes[p]);
      batch.push_back(sent[p]);
      $display("[%0d] sending %s at air %0d, expecting %s", vif.cycle, sent[p].describe(),
               sent[p].air_start, expect_name(outcomes[p]));
    end

    for (int p = 1; p < sent.size(); p++) begin
      wait_position(sent[p-1].air_start + sent[p-1].samples.size());
      programmer.write_packet(sent[p].pkt);
    end
    while (!source.stream_done()) @(posedge vif.clk);
    watchdog.progress("batch sent");
  endtask

  task automatic wait_position(int position);
    while (source.position < position) @(posedge vif.clk);
  endtask

  // Waits for every record and stream owed
  task automatic drain(int limit = 40000);
    int waited = 0;
    while (scoreboard.pending() > 0 && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    repeat (200) @(posedge vif.clk);
    watchdog.progress("drained");
  endtask

  task automatic expect_counter(counter_e counter, int low, int high, string name);
    int value;
    programmer.read_counter(counter, value);
    if (value < low || value > high) begin
      scoreboard.fail($sformatf("counter %s reads %0d, expected %0d to %0d", name, value, low,
                                high));
    end else begin
      $display("[%0d] counter %s reads %0d", vif.cycle, name, value);
    end
  endtask

  task automatic show_counters();
    string names[9] = '{"packets", "header errors", "overflows", "timeouts", "truncations",
                        "false alarms", "drops", "disables", "misses"};
    string text = "";
    foreach (names[c]) begin
      int value;
      programmer.read_counter(counter_e'(c), value);
      text = {text, $sformatf(" %s %0d", names[c], value)};
    end
    $display("[%0d] counters:%s", vif.cycle, text);
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function void report(string test);
    int worst = -1;
    string path;
    if ($value$plusargs("adc_record=%s", path)) source.save_adc(path);
    scoreboard.final_check();
    $display("%s: %0d records, %0d packets ok, %0d LLRs checked, %0d APB transfers", test,
             scoreboard.records, scoreboard.packets_ok, scoreboard.llrs_checked, apb.transfers);
    foreach (scoreboard.latency[i]) if (scoreboard.latency[i] > worst) worst = scoreboard.latency[i];
    if (scoreboard.errors + apb.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", scoreboard.errors + apb.errors);
  endfunction

endclass
