// =============================================================================
// ks_tb_regs.svh
// Register map, APB driver and receiver programming
// =============================================================================

// -----------------------------------------------------------------------------
// Register map
// -----------------------------------------------------------------------------
localparam int REG_CTRL          = 'h0000;
localparam int REG_STATUS        = 'h0004;
localparam int REG_BUILD         = 'h0008;
localparam int REG_IRQ_STATUS    = 'h0010;
localparam int REG_IRQ_ENABLE    = 'h0014;
localparam int REG_FRAME         = 'h0020;
localparam int REG_TIMEOUT       = 'h0024;
localparam int REG_PACKET        = 'h0030;
localparam int REG_SYNC_ENERGY   = 'h0040;
localparam int REG_SYNC_DETECT   = 'h0044;
localparam int REG_SYNC_SEARCH   = 'h0048;
localparam int REG_FE_DC         = 'h0050;
localparam int REG_FE_IQ         = 'h0054;
localparam int REG_FE_GAIN       = 'h0058;
localparam int REG_FE_LOOP       = 'h005C;
localparam int REG_FE_DC_LOOP    = 'h0060;
localparam int REG_FE_IQ_LOOP    = 'h0064;
localparam int REG_FE_AGC_LEVEL  = 'h0068;
localparam int REG_FE_AGC_STEP   = 'h006C;
localparam int REG_FE_AGC_SETTLE = 'h0070;
localparam int REG_FE_DC_EST     = 'h0074;
localparam int REG_FE_IQ_EST     = 'h0078;
localparam int REG_FE_AGC_EST    = 'h007C;
localparam int REG_COUNTERS      = 'h0080;
localparam int TABLE_OCC         = 'h1000;
localparam int TABLE_FP          = 'h1200;
localparam int TABLE_PILOT       = 'h1400;
localparam int TABLE_SYNC_REF    = 'h1600;

localparam int BUILD_ID          = 'h4B53;

typedef enum int {
  COUNT_PACKETS,
  COUNT_HEADER_ERRORS,
  COUNT_OVERFLOWS,
  COUNT_TIMEOUTS,
  COUNT_TRUNCATIONS,
  COUNT_FALSE_ALARMS,
  COUNT_DROPS,
  COUNT_DISABLES,
  COUNT_MISSES,
  COUNT_EST_FALLBACKS,
  COUNT_EST_FAILURES
} counter_e;

// =============================================================================
// APB driver
// =============================================================================
class ks_tb_apb;

  virtual ks_tb_if vif;
  semaphore        lock;
  int              errors;
  int              transfers;
  longint unsigned completed;

  function new(virtual ks_tb_if vif);
    this.vif       = vif;
    this.lock      = new(1);
    this.errors    = 0;
    this.transfers = 0;
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
  endfunction

  // One transfer. The setup phase starts in the cycle after the call's edge.
  task automatic transfer(bit write, int address, bit [31:0] wdata, output bit [31:0] rdata,
                          output bit error);
    lock.get();
    @(posedge vif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= address;
    vif.pwdata  <= wdata;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1) break;
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    completed = vif.cycle + 1;
    @(posedge vif.clk);
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    transfers++;
    lock.put();
  endtask

  task automatic write(int address, bit [31:0] data, bit expect_error = 1'b0);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, address, data, unused, error);
    if (error !== expect_error) begin
      errors++;
      $error("APB write 0x%04h = 0x%08h: pslverr %0d, expected %0d", address, data, error,
             expect_error);
    end
  endtask

  task automatic read(int address, output bit [31:0] data, input bit expect_error = 1'b0);
    bit error;
    transfer(1'b0, address, 32'h0, data, error);
    if (error !== expect_error) begin
      errors++;
      $error("APB read 0x%04h: pslverr %0d, expected %0d", address, error, expect_error);
    end
  endtask

endclass

// =============================================================================
// Receiver programming
// =============================================================================
class ks_tb_programmer;

  ks_tb_apb apb;

  // Synchronizer settings, which plusargs can override
  bit [31:0] sync_energy;
  bit [31:0] sync_detect;
  bit [31:0] sync_search;

  // FE_GAIN written with the static settings
  int        gain_word;

  function new(ks_tb_apb apb);
    this.apb = apb;
    gain_word = GAIN_NOMINAL;
    sync_energy = {16'd1024, 16'd600};
    sync_detect = {16'd10486, 16'd16384};
    sync_search = 32'd2048;
    void'($value$plusargs("sync_energy=%h", sync_energy));
    void'($value$plusargs("sync_detect=%h", sync_detect));
    void'($value$plusargs("sync_search=%h", sync_search));
  endfunction

  static function bit [31:0] frame_word(ks_tb_static_cfg cfg);
    bit [31:0] word = '0;
    word[31:24] = cfg.max_nsym;
    word[21:16] = cfg.pilots;
    word[14:8]  = cfg.backoff;
    word[4]     = cfg.prefix == cfg.n / 4;
    word[3:0]   = cfg.log2n;
    return word;
  endfunction

  static function bit [31:0] packet_word(ks_tb_pkt_cfg pkt);
    bit [31:0] word = '0;
    word[31:24] = pkt.llr_scale;
    word[23:16] = pkt.chan_len;
    word[8]     = pkt.two_fp;
    word[5:4]   = pkt.q / 2;
    word[2:0]   = pkt.modulation;
    return word;
  endfunction

  task automatic enable(bit on);
    apb.write(REG_CTRL, {31'h0, on});
  endtask

  task automatic wait_idle(int limit = 200000);
    bit [31:0] value;
    repeat (limit / 8) begin
      apb.read(REG_STATUS, value);
      if (value[0]) return;
      repeat (8) @(posedge apb.vif.clk);
    end
    $fatal(1, "receiver not idle within %0d cycles of the disable", limit);
  endtask

  // Static settings and tables, while disabled and idle
  task automatic configure(ks_tb_static_cfg cfg);
    apb.write(REG_FRAME, frame_word(cfg));
    apb.write(REG_TIMEOUT, cfg.timeout);
    apb.write(REG_FE_GAIN, gain_word);
    apb.write(REG_SYNC_ENERGY, sync_energy);
    apb.write(REG_SYNC_DETECT, sync_detect);
    apb.write(REG_SYNC_SEARCH, sync_search);
    write_tables(cfg);
  endtask

  task automatic write_tables(ks_tb_static_cfg cfg);
    bit [31:0] word;

    // Occupied table, zero beyond N
    for (int base = 0; base < NMAX; base += 4) begin
      word = '0;
      for (int e = 0; e < 4; e++) begin
        int k = base + e;
        if (k < cfg.n) begin
          word[8*e+5 +: 2] = cfg.sc_kind[k];
          word[8*e +: 5]   = cfg.pilot_of[k];
        end
      end
      apb.write(TABLE_OCC + base, word);
    end

    // Full-pilot table
    for (int base = 0; base < NMAX; base += 16) begin
      word = '0;
      for (int e = 0; e < 16; e++) if (base + e < cfg.n) word[2*e +: 2] = cfg.fp_code[base + e];
      apb.write(TABLE_FP + base / 4, word);
    end

    // Pilot table
    for (int p = 0; p < PILOT_MAX; p++) begin
      word = '0;
      if (p < cfg.pilots) begin
        word[17:16] = cfg.pilot_code[p];
        word[8:0]   = cfg.pilot_pos[p];
      end
      apb.write(TABLE_PILOT + 4 * p, word);
    end

    // Sync reference
    for (int base = 0; base < SYNC_REF_LEN; base += 16) begin
      word = '0;
      for (int e = 0; e < 16; e++) word[2*e +: 2] = cfg.sync_ref[base + e];
      apb.write(TABLE_SYNC_REF + base / 4, word);
    end
  endtask

  // Front-end correction that undoes the RF model's DC offset and IQ imbalance
  static function int ideal_iq_gain(ks_tb_rf rf);
    return round_int(16384.0 / ((1.0 + rf.iq_gain) * $cos(rf.iq_phase)));
  endfunction

  static function int ideal_iq_phase(ks_tb_rf rf);
    return round_int(-$tan(rf.iq_phase) * 32768.0);
  endfunction

  task automatic correct_front_end(ks_tb_rf rf);
    bit [31:0] dc = '0;
    bit [31:0] iq = '0;
    rf.dc_i_word     = round_int(rf.dc_i);
    rf.dc_q_word     = round_int(rf.dc_q);
    rf.iq_phase_word = ideal_iq_phase(rf);
    rf.iq_gain_word  = ideal_iq_gain(rf);
    dc[27:16] = rf.dc_q_word;
    dc[11:0]  = rf.dc_i_word;
    iq[31:16] = rf.iq_phase_word;
    iq[15:0]  = rf.iq_gain_word;
    apb.write(REG_FE_DC, dc);
    apb.write(REG_FE_IQ, iq);
  endtask

  task automatic write_packet(ks_tb_pkt_cfg pkt);
    apb.write(REG_PACKET, packet_word(pkt));
  endtask

  task automatic read_counter(counter_e counter, output int value);
    bit [31:0] word;
    apb.read(REG_COUNTERS + 4 * int'(counter), word);
    value = word[15:0];
  endtask

endclass
