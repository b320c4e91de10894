// =============================================================================
// tb_regs.sv
// Register block testbench
// =============================================================================
module tb_regs;

  import ks_pkg::*;
  import ks_regs_map_pkg::*;

  localparam int RANDOM_ACCESSES = 3000;
  localparam int TRANSPARENCY_CYCLES = 40000;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n_raw;
  logic                          rst_n;
  logic                          psel;
  logic                          psel_buf;
  logic                          penable;
  logic                          pwrite;
  logic         [APB_ADDR_W-1:0] paddr;
  logic         [APB_DATA_W-1:0] pwdata;
  logic         [APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic                          rx_enable;
  logic                          rx_idle;
  static_set_t                   static_set;
  pkt_set_t                      pkt_set;
  sync_set_t                     sync_set;
  fe_set_t                       fe_set;
  fe_status_t                    fe_status;
  occ_table_t                    occ_table;
  fp_table_t                     fp_table;
  pilot_table_t                  pilot_table;
  sync_ref_t                     sync_ref;
  seq_events_t                   events;
  logic                          back_needed;
  logic                          est_needed;
  logic                          en_back;
  logic                          en_est;

  // The reset checks take the status inputs from a sequencer with no
  // traffic, so that the first transfer sees its reset values
  logic status_from_sequencer;
  logic sequencer_rx_idle;
  logic sequencer_back_needed;
  logic sequencer_est_needed;
  logic idle_in;
  logic back_in;
  logic est_in;

  assign idle_in = status_from_sequencer ? sequencer_rx_idle : rx_idle;
  assign back_in = status_from_sequencer ? sequencer_back_needed : back_needed;
  assign est_in  = status_from_sequencer ? sequencer_est_needed : est_needed;

  ks_reset_sync u_reset_sync (
    .clk   (clk),
    .rst_ni(rst_n_raw),
    .rst_no(rst_n)
  );

  ks_regs #(
    .CFG(CFG_NOBUF)
  ) u_regs (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_mode  (1'b0),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr),
    .irq        (irq),
    .rx_enable  (rx_enable),
    .rx_idle    (idle_in),
    .static_set (static_set),
    .pkt_set    (pkt_set),
    .sync_set   (sync_set),
    .fe_set     (fe_set),
    .fe_status  (fe_status),
    .occ_table  (occ_table),
    .fp_table   (fp_table),
    .pilot_table(pilot_table),
    .sync_ref   (sync_ref),
    .events     (events),
    .back_needed(back_in),
    .est_needed (est_in),
    .en_back    (en_back),
    .en_est     (en_est)
  );

  // The buffered build differs only in its build word
  logic [APB_DATA_W-1:0] prdata_buf;
  logic                  pready_buf;
  logic                  pslverr_buf;

  ks_regs #(
    .CFG(CFG_BUF)
  ) u_regs_buf (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_mode  (1'b0),
    .psel       (psel_buf),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .prdata     (prdata_buf),
    .pready     (pready_buf),
    .pslverr    (pslverr_buf),
    .irq        (),
    .rx_enable  (),
    .rx_idle    (1'b1),
    .static_set (),
    .pkt_set    (),
    .sync_set   (),
    .fe_set     (),
    .fe_status  (fe_status),
    .occ_table  (),
    .fp_table   (),
    .pilot_table(),
    .sync_ref   (),
    .events     ('0),
    .back_needed(1'b0),
    .est_needed (1'b0),
    .en_back    (),
    .en_est     ()
  );

  // The same block with its clock gates held open, on the same stimulus
  logic         [APB_DATA_W-1:0] prdata_open;
  logic                          pready_open;
  logic                          pslverr_open;
  logic                          irq_open;
  logic                          rx_enable_open;
  static_set_t                   static_set_open;
  pkt_set_t                      pkt_set_open;
  sync_set_t                     sync_set_open;
  fe_set_t                       fe_set_open;
  occ_table_t                    occ_table_open;
  fp_table_t                     fp_table_open;
  pilot_table_t                  pilot_table_open;
  sync_ref_t                     sync_ref_open;
  logic                          en_back_open;
  logic                          en_est_open;

  ks_regs #(
    .CFG(CFG_NOBUF)
  ) u_regs_open (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_mode  (1'b1),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .prdata     (prdata_open),
    .pready     (pready_open),
    .pslverr    (pslverr_open),
    .irq        (irq_open),
    .rx_enable  (rx_enable_open),
    .rx_idle    (idle_in),
    .static_set (static_set_open),
    .pkt_set    (pkt_set_open),
    .sync_set   (sync_set_open),
    .fe_set     (fe_set_open),
    .fe_status  (fe_status),
    .occ_table  (occ_table_open),
    .fp_table   (fp_table_open),
    .pilot_table(pilot_table_open),
    .sync_ref   (sync_ref_open),
    .events     (events),
    .back_needed(back_in),
    .est_needed (est_in),
    .en_back    (en_back_open),
    .en_est     (en_est_open)
  );

  ks_sequencer #(
    .CFG(CFG_NOBUF)
  ) u_sequencer (
    .clk                 (clk),
    .rst_n               (rst_n),
    .test_mode           (1'b0),
    .rx_enable           (rx_enable),
    .rx_idle             (sequencer_rx_idle),
    .static_set          (static_set),
    .pkt_set             (pkt_set),
    .gain                ('0),
    .det_valid           (1'b0),
    .det                 ('0),
    .false_alarm         (1'b0),
    .power_step          (1'b0),
    .locked              (),
    .frame_start         (),
    .frame_ctx           (),
    .frame_det           (),
    .frame_two_fp        (),
    .frame_stop          (),
    .frame_nsym_valid    (),
    .frame_nsym          (),
    .framing             (1'b0),
    .frame_valid         (1'b0),
    .frame_beat          ('0),
    .est_busy            (1'b0),
    .coef_valid          (1'b0),
    .coef_wr             ('0),
    .inv_valid           (1'b0),
    .inv_wr              ('0),
    .hdr_valid           (1'b0),
    .hdr_result          ('0),
    .overflow_valid      (1'b0),
    .overflow_ctx        ('0),
    .quality_valid       (1'b0),
    .quality_desc        ('0),
    .quality             ('0),
    .sym_done_valid      (1'b0),
    .sym_done_desc       ('0),
    .sym_done_sent       (1'b0),
    .out_stalled         (1'b0),
    .units_busy          (1'b0),
    .ctx_state           (),
    .back_needed         (sequencer_back_needed),
    .est_needed          (sequencer_est_needed),
    .events              (),
    .m_axis_status_tvalid(),
    .m_axis_status_tready(1'b1),
    .m_axis_status_tdata ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // A two-state start gives the reset no falling edge at time zero, and a
  // gated register that sees no clock in reset needs one, so the reset is
  // held high for the first nanosecond
  initial begin
    force rst_n = 1'b1;
    #1;
    release rst_n;
  end

  // ---------------------------------------------------------------------------
  // Bus functions
  // ---------------------------------------------------------------------------
  localparam logic [31:0] IRQ_ALL = (32'(1) << EVENT_COUNT) - 1;

  int                 errors;
  logic        [31:0] read_data;
  logic               read_error;
  seq_events_t        access_pulse;
  pkt_set_t           pkt_at_completion;

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("regs: %s", what);
      errors++;
    end
  endtask

  // One transfer with its setup cycle, waiting while pready is low. The
  // access_pulse events are driven during the cycle in which it completes.
  task automatic apb(bit write, int unsigned addr, logic [31:0] data, bit to_buffered = 1'b0,
                     bit now = 1'b0);
    if (!now) @(negedge clk);
    psel     = !to_buffered;
    psel_buf = to_buffered;
    penable  = 1'b0;
    pwrite   = write;
    paddr    = APB_ADDR_W'(addr);
    pwdata   = write ? data : 'x;
    @(negedge clk);
    penable = 1'b1;
    events  = access_pulse;
    forever begin
      @(posedge clk);
      if (to_buffered ? pready_buf : pready) break;
      @(negedge clk);
      events = '0;
    end
    read_data         = to_buffered ? prdata_buf : prdata;
    read_error        = to_buffered ? pslverr_buf : pslverr;
    pkt_at_completion = pkt_set;
    @(negedge clk);
    psel     = 1'b0;
    psel_buf = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    paddr    = 'x;
    pwdata   = 'x;
    events   = '0;
  endtask

  task automatic write_ok(int unsigned addr, logic [31:0] data);
    apb(1'b1, addr, data);
    check(!read_error, $sformatf("write of 0x%04x refused", addr));
  endtask

  task automatic read_expect(int unsigned addr, logic [31:0] expected, logic [31:0] mask = '1);
    apb(1'b0, addr, '0);
    check(!read_error, $sformatf("read of 0x%04x refused", addr));
    check((read_data & mask) === (expected & mask), $sformatf(
          "0x%04x reads %08h, expected %08h under %08h", addr, read_data, expected, mask));
  endtask

  task automatic pulse(seq_events_t bits, int cycles = 1);
    @(negedge clk);
    events = bits;
    repeat (cycles) @(negedge clk);
    events = '0;
  endtask

  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  // ---------------------------------------------------------------------------
  // Register indexes
  // ---------------------------------------------------------------------------
  int reg_ctrl;
  int reg_status;
  int reg_build;
  int reg_irq_status;
  int reg_irq_enable;
  int reg_frame;
  int reg_timeout;
  int reg_packet;
  int reg_sync_energy;
  int reg_sync_detect;
  int reg_sync_search;
  int reg_fe_dc;
  int reg_fe_iq;
  int reg_fe_gain;
  int reg_fe_loop;
  int reg_fe_dc_loop;
  int reg_fe_iq_loop;
  int reg_fe_agc_level;
  int reg_fe_agc_step;
  int reg_fe_agc_settle;

  function automatic int index_of(string name);
    for (int r = 0; r < REGISTERS; r++) begin
      if (REGISTER_MAP[r].name == name) return r;
    end
    $fatal(1, "regs: no register %s in the map", name);
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of the readable state
  // ---------------------------------------------------------------------------
  logic [31:0] model_register[REGISTERS];
  logic [31:0] model_table   [   TABLES] [];

  task automatic model_reset();
    for (int r = 0; r < REGISTERS; r++) model_register[r] = REGISTER_MAP[r].reset;
    for (int t = 0; t < TABLES; t++) begin
      model_table[t] = new[TABLE_MAP[t].words];
      for (int w = 0; w < TABLE_MAP[t].words; w++) model_table[t][w] = '0;
    end
  endtask

  // Expected response of one access: known data, its mask and the error
  task automatic model_access(bit write, int unsigned addr, logic [31:0] data,
                              output logic [31:0] expected, output logic [31:0] mask,
                              output bit error);
    bit unlocked;
    unlocked = !rx_enable && rx_idle;
    expected = '0;
    mask     = '1;
    error    = 1'b1;
    if (addr % 4 != 0) return;
    for (int r = 0; r < REGISTERS; r++) begin
      if (addr == REGISTER_MAP[r].offset) begin
        error    = write && REGISTER_MAP[r].locked && !unlocked;
        expected = error ? '0 : model_register[r];
        mask     = REGISTER_MAP[r].known;
        if (write && !error) begin
          model_register[r] = (data & REGISTER_MAP[r].rw)
                              | (model_register[r] & ~REGISTER_MAP[r].rw);
          model_register[r] = model_register[r] & ~(data & REGISTER_MAP[r].w1c);
        end
        if (write) expected = '0;
        return;
      end
    end
    for (int c = 0; c < COUNTERS; c++) begin
      if (addr == COUNTER_OFFSET + 4 * c) begin
        error = 1'b0;
        return;
      end
    end
    for (int t = 0; t < TABLES; t++) begin
      if (addr >= TABLE_MAP[t].offset && addr < TABLE_MAP[t].offset + 4 * TABLE_MAP[t].words) begin
        error    = write && !unlocked;
        expected = (write || error) ? '0 : model_table[t][(addr-TABLE_MAP[t].offset)/4];
        if (write && !error) begin
          model_table[t][(addr-TABLE_MAP[t].offset)/4] = data & TABLE_MAP[t].mask;
        end
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the outputs against the register fields
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] field(logic [31:0] word, int unsigned shift, int width);
    return (word >> shift) & ((32'd1 << width) - 1);
  endfunction

  task automatic check_outputs();
    logic [31:0] frame;
    logic [31:0] packet;
    frame  = model_register[reg_frame];
    packet = model_register[reg_packet];
    check(static_set.log2n == field(frame, FRAME_LOG2N_SHIFT, 4), "static_set.log2n");
    check(static_set.cp_quarter == field(frame, FRAME_CP_QUARTER_SHIFT, 1), "cp_quarter");
    check(static_set.backoff == field(frame, FRAME_BACKOFF_SHIFT, 7), "static_set.backoff");
    check(static_set.pilot_count == field(frame, FRAME_PILOT_COUNT_SHIFT, 6), "pilot_count");
    check(static_set.max_nsym == field(frame, FRAME_MAX_NSYM_SHIFT, 8), "static_set.max_nsym");
    check(static_set.timeout == field(model_register[reg_timeout], TIMEOUT_CYCLES_SHIFT, 16),
          "timeout");
    check(pkt_set.modulation == field(packet, PACKET_MODULATION_SHIFT, 3), "pkt_set.modulation");
    check(pkt_set.q_half == field(packet, PACKET_Q_HALF_SHIFT, 2), "pkt_set.q_half");
    check(pkt_set.two_fp == field(packet, PACKET_TWO_FP_SHIFT, 1), "pkt_set.two_fp");
    check(pkt_set.chan_len == field(packet, PACKET_CHAN_LEN_SHIFT, 8), "pkt_set.chan_len");
    check(pkt_set.llr_scale == field(packet, PACKET_LLR_SCALE_SHIFT, 8), "pkt_set.llr_scale");
    check(sync_set.energy_thresh == field(
          model_register[reg_sync_energy], SYNC_ENERGY_ENERGY_THRESH_SHIFT, 16),
          "sync_set.energy_thresh");
    check(sync_set.step_thresh == field(
          model_register[reg_sync_energy], SYNC_ENERGY_STEP_THRESH_SHIFT, 16),
          "sync_set.step_thresh");
    check(sync_set.auto_thresh == field(
          model_register[reg_sync_detect], SYNC_DETECT_AUTO_THRESH_SHIFT, 16),
          "sync_set.auto_thresh");
    check(sync_set.xcorr_thresh == field(
          model_register[reg_sync_detect], SYNC_DETECT_XCORR_THRESH_SHIFT, 16),
          "sync_set.xcorr_thresh");
    check(sync_set.search_window == field(
          model_register[reg_sync_search], SYNC_SEARCH_SEARCH_WINDOW_SHIFT, 12),
          "sync_set.search_window");
    check(sync_set.energy_gate == field(
          model_register[reg_sync_search], SYNC_SEARCH_ENERGY_GATE_SHIFT, 1),
          "sync_set.energy_gate");
    check(fe_set.dc_i == field(model_register[reg_fe_dc], FE_DC_DC_I_SHIFT, 12), "fe_set.dc_i");
    check(fe_set.dc_q == field(model_register[reg_fe_dc], FE_DC_DC_Q_SHIFT, 12), "fe_set.dc_q");
    check(fe_set.iq_gain == field(model_register[reg_fe_iq], FE_IQ_IQ_GAIN_SHIFT, 16),
          "fe_set.iq_gain");
    check(fe_set.iq_phase == field(model_register[reg_fe_iq], FE_IQ_IQ_PHASE_SHIFT, 16),
          "iq_phase");
    check(fe_set.gain == field(model_register[reg_fe_gain], FE_GAIN_GAIN_SHIFT, 6), "fe_set.gain");
    check(fe_set.dc_en == model_register[reg_fe_loop][FE_LOOP_DC_EN_SHIFT], "fe_set.dc_en");
    check(fe_set.dc_freeze == model_register[reg_fe_loop][FE_LOOP_DC_FREEZE_SHIFT],
          "fe_set.dc_freeze");
    check(fe_set.dc_train == model_register[reg_fe_loop][FE_LOOP_DC_TRAIN_SHIFT],
          "fe_set.dc_train");
    check(fe_set.iq_en == model_register[reg_fe_loop][FE_LOOP_IQ_EN_SHIFT], "fe_set.iq_en");
    check(fe_set.iq_freeze == model_register[reg_fe_loop][FE_LOOP_IQ_FREEZE_SHIFT],
          "fe_set.iq_freeze");
    check(fe_set.agc_en == model_register[reg_fe_loop][FE_LOOP_AGC_EN_SHIFT], "fe_set.agc_en");
    check(fe_set.agc_freeze == model_register[reg_fe_loop][FE_LOOP_AGC_FREEZE_SHIFT],
          "fe_set.agc_freeze");
    check(fe_set.dc_shift == field(model_register[reg_fe_dc_loop], FE_DC_LOOP_SHIFT_SHIFT, 3),
          "fe_set.dc_shift");
    check(fe_set.iq_window == field(model_register[reg_fe_iq_loop], FE_IQ_LOOP_WINDOW_SHIFT, 4),
          "fe_set.iq_window");
    check(fe_set.iq_shift == field(model_register[reg_fe_iq_loop], FE_IQ_LOOP_SHIFT_SHIFT, 3),
          "fe_set.iq_shift");
    check(fe_set.agc_target == field(model_register[reg_fe_agc_level], FE_AGC_LEVEL_TARGET_SHIFT, 9
          ), "fe_set.agc_target");
    check(fe_set.agc_coarse_max == field(
          model_register[reg_fe_agc_step], FE_AGC_STEP_COARSE_MAX_SHIFT, 6),
          "fe_set.agc_coarse_max");
    check(fe_set.agc_fine_max == field(
          model_register[reg_fe_agc_step], FE_AGC_STEP_FINE_MAX_SHIFT, 6), "fe_set.agc_fine_max");
    check(fe_set.agc_clip_step == field(
          model_register[reg_fe_agc_step], FE_AGC_STEP_CLIP_STEP_SHIFT, 6), "fe_set.agc_clip_step");
    check(fe_set.agc_settle == field(
          model_register[reg_fe_agc_settle], FE_AGC_SETTLE_SETTLE_SHIFT, 8), "fe_set.agc_settle");
    check(rx_enable == model_register[reg_ctrl][CTRL_RX_ENABLE_SHIFT], "rx_enable");

    for (int k = 0; k < NMAX; k++) begin
      check(occ_table[k] == 7'(model_table[0][k/4] >> (8 * (k % 4))), $sformatf("occ_table[%0d]", k
            ));
      check(fp_table[k] == 2'(model_table[1][k/16] >> (2 * (k % 16))), $sformatf("fp_table[%0d]", k
            ));
    end
    for (int p = 0; p < PILOT_MAX; p++) begin
      check(pilot_table[p].position == 9'(model_table[2][p]), $sformatf("pilot position %0d", p));
      check(pilot_table[p].value == 2'(model_table[2][p] >> 16), $sformatf("pilot code %0d", p));
    end
    for (int n = 0; n < SYNC_REF_LEN; n++) begin
      check(sync_ref[n] == 2'(model_table[3][n/16] >> (2 * (n % 16))), $sformatf("sync_ref[%0d]", n
            ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Gated against open
  // ---------------------------------------------------------------------------
  localparam int GATES = 3;

  int    compares;
  int    mismatches;
  int    gated_edges [GATES];
  int    open_edges;
  logic  bus_done;
  bit    reset_seen;
  logic  bus_refused;
  string gate_names  [GATES] = '{"settings", "tables", "events"};

  // Every output of the gated block must equal the open one after each edge
  task automatic compare_open();
    string differ;
    differ = "";
    if (prdata !== prdata_open) differ = {differ, " prdata"};
    if (pready !== pready_open) differ = {differ, " pready"};
    if (pslverr !== pslverr_open) differ = {differ, " pslverr"};
    if (irq !== irq_open) differ = {differ, " irq"};
    if (rx_enable !== rx_enable_open) differ = {differ, " rx_enable"};
    if (en_back !== en_back_open) differ = {differ, " en_back"};
    if (en_est !== en_est_open) differ = {differ, " en_est"};
    if (static_set !== static_set_open) differ = {differ, " static_set"};
    if (pkt_set !== pkt_set_open) differ = {differ, " pkt_set"};
    if (sync_set !== sync_set_open) differ = {differ, " sync_set"};
    if (fe_set !== fe_set_open) differ = {differ, " fe_set"};
    if (occ_table !== occ_table_open) differ = {differ, " occ_table"};
    if (fp_table !== fp_table_open) differ = {differ, " fp_table"};
    if (pilot_table !== pilot_table_open) differ = {differ, " pilot_table"};
    if (sync_ref !== sync_ref_open) differ = {differ, " sync_ref"};
    compares++;
    if (differ != "") begin
      mismatches++;
      errors++;
      if (mismatches <= 10) $error("regs: gated and open blocks differ at %0t in%s", $time, differ);
    end
  endtask

  // Compared from the first reset on, because the two blocks start from
  // different states in a two-state run
  always @(clk or rst_n) begin
    #1;
    if (reset_seen) compare_open();
  end

  always @(negedge rst_n) reset_seen = 1'b1;

  always @(posedge u_regs.clk_settings) gated_edges[0]++;
  always @(posedge u_regs.clk_tables) gated_edges[1]++;
  always @(posedge u_regs.clk_events) gated_edges[2]++;
  always @(posedge u_regs_open.clk_tables) open_edges++;

  // Completed transfers as seen at the edge, for the random master
  always @(posedge clk) begin
    bus_done    <= psel && penable && pready;
    bus_refused <= psel && penable && pready && pslverr;
  end

  // ---------------------------------------------------------------------------
  // Directed parts
  // ---------------------------------------------------------------------------
  task automatic check_reset_values();
    for (int r = 0; r < REGISTERS; r++) begin
      read_expect(REGISTER_MAP[r].offset, REGISTER_MAP[r].reset, REGISTER_MAP[r].known);
    end
    for (int c = 0; c < COUNTERS; c++) read_expect(COUNTER_OFFSET + 4 * c, '0);
    for (int t = 0; t < TABLES; t++) begin
      for (int w = 0; w < TABLE_MAP[t].words; w++) read_expect(TABLE_MAP[t].offset + 4 * w, '0);
    end
    check_outputs();
    check(!irq, "irq set after reset");
    check(!en_back && !en_est, "clock enables set after reset");
  endtask

  task automatic check_access_types();
    logic [31:0] value;
    for (int r = 0; r < REGISTERS; r++) begin
      if (REGISTER_MAP[r].w1c != '0) continue;
      value = random_word();
      if (r == reg_ctrl) value[CTRL_RX_ENABLE_SHIFT] = 1'b0;
      apb(1'b1, REGISTER_MAP[r].offset, value);
      check(!read_error, $sformatf("write to %s refused", REGISTER_MAP[r].name));
      model_register[r] = (value & REGISTER_MAP[r].rw) | (model_register[r] & ~REGISTER_MAP[r].rw);
      read_expect(REGISTER_MAP[r].offset, model_register[r], REGISTER_MAP[r].known);
    end
    check_outputs();
    write_ok(REGISTER_MAP[reg_ctrl].offset, '0);
    write_ok(REGISTER_MAP[reg_irq_enable].offset, '0);
    model_register[reg_ctrl]       = '0;
    model_register[reg_irq_enable] = '0;

    // Read-only bits follow their sources
    read_expect(REGISTER_MAP[reg_status].offset, 32'h1, 32'h7);
    back_needed = 1'b1;
    read_expect(REGISTER_MAP[reg_status].offset, 32'h3, 32'h7);
    check(en_back && !en_est, "en_back follows back_needed");
    est_needed = 1'b1;
    rx_idle    = 1'b0;
    read_expect(REGISTER_MAP[reg_status].offset, 32'h6, 32'h7);
    check(en_est, "en_est follows est_needed");
    back_needed = 1'b0;
    est_needed  = 1'b0;
    rx_idle     = 1'b1;
    @(negedge clk);
    check(!en_back && !en_est, "clock enables drop with the requests");

    // Overrides hold the gates open
    write_ok(REGISTER_MAP[reg_ctrl].offset, 32'h6);
    model_register[reg_ctrl] = 32'h6;
    check(en_back && en_est, "clock overrides");
    write_ok(REGISTER_MAP[reg_ctrl].offset, 32'h0);
    model_register[reg_ctrl] = 32'h0;
    check(!en_back && !en_est, "clock overrides released");

    // Build words of both builds
    apb(1'b0, REGISTER_MAP[reg_build].offset, '0, 1'b1);
    check(read_data == 32'h4B53_1200, $sformatf("buffered build word %08h", read_data));
    read_expect(REGISTER_MAP[reg_build].offset, 32'h4B53_0200);
  endtask

  task automatic check_errors();
    logic [31:0] frame;
    int unsigned unmapped[] = '{
      'h00C,
      'h018,
      'h028,
      'h034,
      'h03C,
      'h02C,
      'h0AC,
      'h0FC,
      'h1280,
      'h1480,
      'h1600 + SYNC_REF_LEN / 4,
      'h2000,
      'h3FFC,
      'h001,
      'h022,
      'h1003
    };

    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0);
      check(read_error && read_data == '0, $sformatf("read of unmapped 0x%04x", unmapped[i]));
      apb(1'b1, unmapped[i], '1);
      check(read_error, $sformatf("write to unmapped 0x%04x", unmapped[i]));
    end

    // Locked while enabled, then while busy
    frame = model_register[reg_frame];
    write_ok(REGISTER_MAP[reg_ctrl].offset, 32'h1);
    model_register[reg_ctrl] = 32'h1;
    apb(1'b1, REGISTER_MAP[reg_frame].offset, ~frame);
    check(read_error, "FRAME write while enabled");
    apb(1'b1, REGISTER_MAP[reg_timeout].offset, '0);
    check(read_error, "TIMEOUT write while enabled");
    for (int t = 0; t < TABLES; t++) begin
      apb(1'b1, TABLE_MAP[t].offset, '1);
      check(read_error, $sformatf("%s write while enabled", TABLE_MAP[t].name));
    end
    write_ok(REGISTER_MAP[reg_packet].offset, model_register[reg_packet]);
    read_expect(REGISTER_MAP[reg_frame].offset, frame);

    write_ok(REGISTER_MAP[reg_ctrl].offset, 32'h0);
    model_register[reg_ctrl] = 32'h0;
    rx_idle                  = 1'b0;
    apb(1'b1, REGISTER_MAP[reg_frame].offset, ~frame);
    check(read_error, "FRAME write while busy");
    apb(1'b1, TABLE_MAP[2].offset + 8, '1);
    check(read_error, "table write while busy");
    rx_idle = 1'b1;
    read_expect(REGISTER_MAP[reg_frame].offset, frame);
    read_expect(TABLE_MAP[2].offset + 8, model_table[2][2]);
    check_outputs();
  endtask

  task automatic check_shadow();
    pkt_set_t        previous;
    logic     [31:0] value;
    previous = pkt_set;
    value    = random_word();
    apb(1'b1, REGISTER_MAP[reg_packet].offset, value);
    check(pkt_at_completion == previous, "pkt_set changed before the write completed");
    model_register[reg_packet] = value & REGISTER_MAP[reg_packet].rw;
    check_outputs();
  endtask

  task automatic check_interrupts();
    seq_events_t bits;
    bits = '0;
    write_ok(REGISTER_MAP[reg_irq_enable].offset, '0);

    // Each event sets its bit in the next cycle, enabled or not
    for (int b = 0; b < EVENT_COUNT; b++) begin
      bits    = '0;
      bits[b] = 1'b1;
      pulse(bits);
      read_expect(REGISTER_MAP[reg_irq_status].offset, 32'(1) << b, IRQ_ALL);
      check(!irq, "irq without an enable");
      apb(1'b1, REGISTER_MAP[reg_irq_status].offset, 32'(1) << b);
      read_expect(REGISTER_MAP[reg_irq_status].offset, '0);
    end

    // irq rises with the enabled status bit and falls after its clear
    write_ok(REGISTER_MAP[reg_irq_enable].offset, 32'h24);
    bits             = '0;
    bits.false_alarm = 1'b1;
    @(negedge clk);
    events = bits;
    @(negedge clk);
    events = '0;
    check(irq, "irq with its status bit");
    check(u_regs.irq_status_q == EVENT_COUNT'(32'h20), "status with irq");
    write_ok(REGISTER_MAP[reg_irq_status].offset, 32'h20);
    check(!irq, "irq after the clear");

    // W1C in the cycle of a new event of the same bit
    access_pulse = bits;
    apb(1'b1, REGISTER_MAP[reg_irq_status].offset, IRQ_ALL);
    access_pulse = '0;
    read_expect(REGISTER_MAP[reg_irq_status].offset, 32'h20);
    check(irq, "irq after the race");
    write_ok(REGISTER_MAP[reg_irq_status].offset, 32'h20);
    read_expect(REGISTER_MAP[reg_irq_status].offset, '0);

    // Disabling the source drops irq
    pulse(bits);
    check(irq, "irq again");
    write_ok(REGISTER_MAP[reg_irq_enable].offset, 32'h0);
    check(!irq, "irq after disable");
    read_expect(REGISTER_MAP[reg_irq_status].offset, 32'h20);
    write_ok(REGISTER_MAP[reg_irq_status].offset, IRQ_ALL);
    model_register[reg_irq_status] = '0;
    model_register[reg_irq_enable] = '0;
  endtask

  task automatic check_counters();
    seq_events_t bits;
    int          counts[EVENT_COUNT];

    // Clear everything counted by the interrupt part first
    for (int c = 0; c < COUNTERS; c++) write_ok(COUNTER_OFFSET + 4 * c, '0);

    for (int c = 0; c < COUNTERS; c++) begin
      counts[c] = $urandom_range(5, 1);
      bits      = '0;
      bits[c]   = 1'b1;
      for (int n = 0; n < counts[c]; n++) pulse(bits);
    end
    for (int c = 0; c < COUNTERS; c++) read_expect(COUNTER_OFFSET + 4 * c, counts[c]);

    // Saturation
    bits         = '0;
    bits.timeout = 1'b1;
    pulse(bits, 65540);
    read_expect(COUNTER_OFFSET + 4 * 3, 32'hFFFF);
    pulse(bits, 3);
    read_expect(COUNTER_OFFSET + 4 * 3, 32'hFFFF);

    // A clear in the cycle of an event leaves one
    access_pulse = bits;
    apb(1'b1, COUNTER_OFFSET + 4 * 3, '0);
    access_pulse = '0;
    check(!read_error, "counter clear refused");
    read_expect(COUNTER_OFFSET + 4 * 3, 32'h1);
    write_ok(COUNTER_OFFSET + 4 * 3, 32'h1234);
    read_expect(COUNTER_OFFSET + 4 * 3, 32'h0);

    // Events that came with the saturation test are cleared again
    write_ok(REGISTER_MAP[reg_irq_status].offset, IRQ_ALL);
  endtask

  task automatic check_tables();
    logic [31:0] value;
    for (int t = 0; t < TABLES; t++) begin
      for (int w = 0; w < TABLE_MAP[t].words; w++) begin
        value = random_word();
        write_ok(TABLE_MAP[t].offset + 4 * w, value);
        model_table[t][w] = value & TABLE_MAP[t].mask;
      end
      for (int w = 0; w < TABLE_MAP[t].words; w++) begin
        read_expect(TABLE_MAP[t].offset + 4 * w, model_table[t][w]);
      end
    end
    check_outputs();
  endtask

  // Random addresses over the map and its holes, against the reference
  task automatic random_traffic(int accesses);
    int unsigned        addr;
    bit                 write;
    logic        [31:0] data;
    logic        [31:0] expected;
    logic        [31:0] mask;
    bit                 error;
    int                 pick;

    for (int n = 0; n < accesses; n++) begin
      pick = $urandom_range(9);
      if (pick < 4) addr = REGISTER_MAP[$urandom_range(REGISTERS-1)].offset;
      else if (pick < 8) begin
        int t;
        t    = $urandom_range(TABLES - 1);
        addr = TABLE_MAP[t].offset + 4 * $urandom_range(TABLE_MAP[t].words - 1);
      end else addr = $urandom_range(2 ** APB_ADDR_W - 1);
      // Counters and the status register are covered by their own checks
      if (addr >= COUNTER_OFFSET && addr < COUNTER_OFFSET + 4 * COUNTERS) continue;
      write = $urandom_range(1);
      if (addr == REGISTER_MAP[reg_ctrl].offset && write) begin
        data = $urandom_range(1);
      end else begin
        data = random_word();
      end
      if ($urandom_range(15) == 0) rx_idle = !rx_idle;
      model_access(write, addr, data, expected, mask, error);
      apb(write, addr, data);
      check(read_error == error, $sformatf(
            "error %0d at 0x%04x, expected %0d", read_error, addr, error));
      if (!write) begin
        check((read_data & mask) === (expected & mask), $sformatf(
              "0x%04x reads %08h, expected %08h", addr, read_data, expected));
      end
    end
    rx_idle = 1'b1;
    check_outputs();
  endtask

  // Reset falling in the middle of a write. The master is reset with the
  // block, so its transfer is dropped.
  task automatic reset_during_write(logic [31:0] data);
    fork
      apb(1'b1, REGISTER_MAP[reg_sync_energy].offset, data);
      begin
        @(posedge clk);
        #2 rst_n_raw = 1'b0;
      end
    join_any
    disable fork;
    psel    = 1'b0;
    penable = 1'b0;
    events  = '0;
  endtask

  // Reset in the middle of a write, then a read in the first cycle after it
  task automatic check_reset_under_traffic();
    int ready_edge;

    reset_during_write(32'h5a5a_a5a5);
    #1;
    check(!pready, "pready in reset");
    model_reset();
    repeat (3) @(negedge clk);

    // Release, and open a transfer in the same cycle
    rst_n_raw  = 1'b1;
    ready_edge = 0;
    fork
      apb(1'b0, REGISTER_MAP[reg_packet].offset, '0, 1'b0, 1'b1);
      begin
        for (int e = 1; e <= 4; e++) begin
          @(posedge clk);
          if (pready && ready_edge == 0) ready_edge = e;
        end
      end
    join
    check(!read_error && read_data == REGISTER_MAP[reg_packet].reset, $sformatf(
          "first read after reset gave %08h", read_data));
    check(ready_edge == 4, $sformatf("pready seen at edge %0d after release", ready_edge));
    check_reset_values();

    // Again, with the transfer opened in the first cycle that pready is high
    @(negedge clk);
    rst_n_raw = 1'b0;
    repeat (2) @(negedge clk);
    rst_n_raw = 1'b1;
    repeat (3) @(negedge clk);
    check(pready, "pready three edges after release");
    apb(1'b1, REGISTER_MAP[reg_fe_gain].offset, 32'h15, 1'b0, 1'b1);
    check(!read_error, "first write after reset refused");
    model_register[reg_fe_gain] = 32'h15;
    read_expect(REGISTER_MAP[reg_fe_gain].offset, 32'h15);
    check_outputs();
  endtask

  // First transfer after a reset, with its setup phase in the cycle after the
  // second rising edge, the first cycle that pready can be low in. The reset
  // falls in the middle of a transfer.
  task automatic reset_in_transfer();
    reset_during_write(32'h1234_4321);
    model_reset();
    repeat (3) @(negedge clk);
    rst_n_raw = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic check_first_transfer();
    logic [31:0] expected;
    logic [31:0] mask;
    logic [31:0] frame;
    bit          error;
    status_from_sequencer = 1'b1;

    // STATUS reads idle with both clock requests low
    reset_in_transfer();
    apb(1'b0, REGISTER_MAP[reg_status].offset, '0, 1'b0, 1'b1);
    check(!read_error && read_data == 32'h1, $sformatf(
          "first STATUS read after reset gave %08h, error %0d", read_data, read_error));

    // A locked register is written
    reset_in_transfer();
    frame = 32'h0800_0008;
    model_access(1'b1, REGISTER_MAP[reg_frame].offset, frame, expected, mask, error);
    apb(1'b1, REGISTER_MAP[reg_frame].offset, frame, 1'b0, 1'b1);
    check(!read_error, "first FRAME write after reset refused");
    read_expect(REGISTER_MAP[reg_frame].offset, frame, REGISTER_MAP[reg_frame].known);
    check_outputs();

    // Again from a quiet bus
    rst_n_raw = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n_raw = 1'b1;
    repeat (2) @(negedge clk);
    apb(1'b0, REGISTER_MAP[reg_status].offset, '0, 1'b0, 1'b1);
    check(!read_error && read_data == 32'h1, $sformatf(
          "first STATUS read after a quiet reset gave %08h, error %0d", read_data, read_error));
    check_reset_values();
    status_from_sequencer = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------
  typedef int gate_counts_t[GATES];

  task automatic expect_edges(gate_counts_t earlier, gate_counts_t expected, string what);
    for (int g = 0; g < GATES; g++) begin
      check(gated_edges[g] - earlier[g] == expected[g], $sformatf(
            "%s: %0d edges on the %s clock, expected %0d",
            what,
            gated_edges[g] - earlier[g],
            gate_names[g],
            expected[g]
            ));
    end
  endtask

  // One access through the reference, so the later checks keep their model
  task automatic modelled_access(bit write, int unsigned addr, logic [31:0] data);
    logic [31:0] expected;
    logic [31:0] mask;
    bit          error;
    model_access(write, addr, data, expected, mask, error);
    apb(write, addr, data);
    check(read_error == error, $sformatf(
          "error %0d at 0x%04x, expected %0d", read_error, addr, error));
  endtask

  // Each gate opens for exactly the writes of its own domain, and stays shut
  // for reads, refused writes and a quiet bus
  task automatic check_gates();
    gate_counts_t earlier;
    int           open_earlier;
    int unsigned  table_word;

    earlier      = gated_edges;
    open_earlier = open_edges;
    repeat (64) @(negedge clk);
    expect_edges(earlier, '{0, 0, 0}, "quiet bus");
    check(open_edges - open_earlier == 64, "the open block's gate runs with test_mode");

    earlier = gated_edges;
    for (int r = 0; r < REGISTERS; r++) modelled_access(1'b0, REGISTER_MAP[r].offset, '0);
    for (int c = 0; c < COUNTERS; c++) modelled_access(1'b0, COUNTER_OFFSET + 4 * c, '0);
    for (int t = 0; t < TABLES; t++) modelled_access(1'b0, TABLE_MAP[t].offset, '0);
    expect_edges(earlier, '{0, 0, 0}, "reads");

    modelled_access(1'b1, REGISTER_MAP[reg_ctrl].offset, 32'h1);
    earlier = gated_edges;
    modelled_access(1'b1, REGISTER_MAP[reg_frame].offset, random_word());
    modelled_access(1'b1, REGISTER_MAP[reg_timeout].offset, random_word());
    for (int t = 0; t < TABLES; t++) modelled_access(1'b1, TABLE_MAP[t].offset, random_word());
    modelled_access(1'b1, 'h2000, random_word());
    modelled_access(1'b1, REGISTER_MAP[reg_fe_gain].offset + 1, random_word());
    expect_edges(earlier, '{0, 0, 0}, "refused writes");
    modelled_access(1'b1, REGISTER_MAP[reg_ctrl].offset, 32'h0);

    for (int t = 0; t < TABLES; t++) begin
      table_word = $urandom_range(TABLE_MAP[t].words - 1);
      earlier    = gated_edges;
      modelled_access(1'b1, TABLE_MAP[t].offset + 4 * table_word, random_word());
      expect_edges(earlier, '{0, 1, 0}, $sformatf("%s write", TABLE_MAP[t].name));
    end

    earlier = gated_edges;
    modelled_access(1'b1, REGISTER_MAP[reg_fe_gain].offset, random_word());
    expect_edges(earlier, '{1, 0, 0}, "FE_GAIN write");

    earlier = gated_edges;
    pulse(seq_events_t'(1));
    expect_edges(earlier, '{0, 0, 1}, "one event");
    write_ok(REGISTER_MAP[reg_irq_status].offset, IRQ_ALL);
    model_register[reg_irq_status] = '0;

    earlier = gated_edges;
    write_ok(COUNTER_OFFSET, '0);
    expect_edges(earlier, '{0, 0, 1}, "counter clear");
    check_outputs();
  endtask

  // Random traffic on both blocks at once, checked by compare_open: transfers
  // back to back, the same address written and read again, refused writes,
  // events, and the raw reset dropped at any point of a transfer
  task automatic check_transparency(int cycles);
    typedef enum {
      BUS_IDLE,
      BUS_SETUP,
      BUS_ACCESS
    } bus_phase_e;

    bus_phase_e  phase;
    int unsigned addr;
    bit          last_write;
    int          reset_left;
    int          reset_delay;
    int          compares_before;
    int          accepted_writes;
    int          refused_writes;
    int          chained;
    int          same_address;
    int          resets;

    phase           = BUS_IDLE;
    addr            = 0;
    last_write      = 1'b0;
    reset_left      = 0;
    compares_before = compares;
    accepted_writes = 0;
    refused_writes  = 0;
    chained         = 0;
    same_address    = 0;
    resets          = 0;

    // Past the cycle count no transfer or reset starts, and the loop ends
    // once the bus is idle and the block out of reset
    for (int c = 0; c < cycles || phase != BUS_IDLE || reset_left > 0; c++) begin
      @(negedge clk);

      // Inputs other than the bus. The sequencer's events are low in reset,
      // and the block cannot leave idle while reception is disabled.
      events = rst_n && $urandom_range(7) == 0 ? seq_events_t'($urandom()) : '0;
      if (!rx_idle && $urandom_range(31) == 0) rx_idle = 1'b1;
      else if (rx_enable && $urandom_range(31) == 0) rx_idle = 1'b0;
      if ($urandom_range(15) == 0) back_needed = $urandom_range(1);
      if ($urandom_range(15) == 0) est_needed = $urandom_range(1);
      if ($urandom_range(63) == 0) fe_status = fe_status_t'({$urandom(), $urandom(), $urandom()});

      // Count what the last edge completed
      if (bus_done && pwrite) begin
        if (bus_refused) refused_writes++;
        else accepted_writes++;
      end

      // Release of a reset that started in an earlier cycle
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n_raw = 1'b1;
      end

      // The bus, dropped by a master that is reset with the block
      if (!rst_n_raw) phase = BUS_IDLE;
      else if (phase == BUS_SETUP) begin
        penable = 1'b1;
        phase   = BUS_ACCESS;
      end else if (phase == BUS_ACCESS && bus_done) begin
        phase = BUS_IDLE;
      end

      if (phase == BUS_IDLE) begin
        if (!rst_n_raw || c >= cycles || $urandom_range(3) == 0) begin
          psel    = 1'b0;
          penable = 1'b0;
          pwrite  = 1'bx;
          paddr   = 'x;
          pwdata  = 'x;
        end else begin
          if (psel) chained++;
          if ($urandom_range(2) == 0 || (last_write && $urandom_range(1) == 0)) begin
            same_address++;
          end else begin
            int pick;
            pick = $urandom_range(9);
            if (pick < 3) addr = REGISTER_MAP[$urandom_range(REGISTERS-1)].offset;
            else if (pick < 4) addr = COUNTER_OFFSET + 4 * $urandom_range(COUNTERS - 1);
            else if (pick < 8) begin
              int t;
              t    = $urandom_range(TABLES - 1);
              addr = TABLE_MAP[t].offset + 4 * $urandom_range(TABLE_MAP[t].words - 1);
            end else addr = $urandom_range(2 ** APB_ADDR_W - 1);
          end
          last_write = $urandom_range(1);
          psel       = 1'b1;
          penable    = 1'b0;
          pwrite     = last_write;
          paddr      = APB_ADDR_W'(addr);
          pwdata     = last_write ? random_word() : 'x;
          phase      = BUS_SETUP;
        end
      end

      // Reset at any time within this cycle, whatever the bus is doing
      if (reset_left == 0 && c < cycles && $urandom_range(399) == 0) begin
        reset_left  = $urandom_range(4, 1);
        reset_delay = $urandom_range(9);
        resets++;
        fork
          begin
            #(reset_delay);
            rst_n_raw = 1'b0;
          end
        join_none
      end
    end

    pwrite = 1'b0;
    events = '0;
    repeat (4) @(negedge clk);
    $display(
      "regs: transparency over %0d cycles: %0d writes accepted, %0d refused, %0d chained, %0d same address, %0d resets",
      cycles, accepted_writes, refused_writes, chained, same_address, resets);
    check(compares - compares_before >= 2 * cycles, "the comparison did not run");
    check(
      accepted_writes > 0 && refused_writes > 0 && chained > 0 && same_address > 0 && resets > 0,
      "the random traffic missed one of its cases");
  endtask

  // ---------------------------------------------------------------------------
  // Front-end readback
  // ---------------------------------------------------------------------------
  task automatic check_fe_readback();
    logic [31:0] expected;
    for (int n = 0; n < 32; n++) begin
      fe_status = fe_status_t'({$urandom(), $urandom(), $urandom()});
      expected = '0;
      expected[FE_DC_EST_DC_I_SHIFT+:12] = fe_status.dc_i;
      expected[FE_DC_EST_DC_Q_SHIFT+:12] = fe_status.dc_q;
      read_expect(REGISTER_MAP[index_of("FE_DC_EST")].offset, expected);
      expected = '0;
      expected[FE_IQ_EST_IQ_GAIN_SHIFT+:16] = fe_status.iq_gain;
      expected[FE_IQ_EST_IQ_PHASE_SHIFT+:16] = fe_status.iq_phase;
      read_expect(REGISTER_MAP[index_of("FE_IQ_EST")].offset, expected);
      expected = '0;
      expected[FE_AGC_EST_GAIN_SHIFT+:6] = fe_status.gain;
      expected[FE_AGC_EST_STATE_SHIFT+:3] = fe_status.agc_state;
      expected[FE_AGC_EST_LEVEL_SHIFT+:9] = fe_status.agc_level;
      read_expect(REGISTER_MAP[index_of("FE_AGC_EST")].offset, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors            = 0;
    rst_n_raw         = 1'b0;
    psel              = 1'b0;
    psel_buf          = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    rx_idle           = 1'b1;
    status_from_sequencer = 1'b0;
    events            = '0;
    access_pulse      = '0;
    back_needed       = 1'b0;
    est_needed        = 1'b0;
    reg_ctrl          = index_of("CTRL");
    reg_status        = index_of("STATUS");
    reg_build         = index_of("BUILD");
    reg_irq_status    = index_of("IRQ_STATUS");
    reg_irq_enable    = index_of("IRQ_ENABLE");
    reg_frame         = index_of("FRAME");
    reg_timeout       = index_of("TIMEOUT");
    reg_packet        = index_of("PACKET");
    reg_sync_energy   = index_of("SYNC_ENERGY");
    reg_sync_detect   = index_of("SYNC_DETECT");
    reg_sync_search   = index_of("SYNC_SEARCH");
    reg_fe_dc         = index_of("FE_DC");
    reg_fe_iq         = index_of("FE_IQ");
    reg_fe_gain       = index_of("FE_GAIN");
    reg_fe_loop       = index_of("FE_LOOP");
    reg_fe_dc_loop    = index_of("FE_DC_LOOP");
    reg_fe_iq_loop    = index_of("FE_IQ_LOOP");
    reg_fe_agc_level  = index_of("FE_AGC_LEVEL");
    reg_fe_agc_step   = index_of("FE_AGC_STEP");
    reg_fe_agc_settle = index_of("FE_AGC_SETTLE");
    fe_status         = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n_raw = 1'b1;

    // A map generated before a change of the package would leave words of
    // the reference out of every table check
    check(TABLE_MAP[3].name == "SYNC_REF" && TABLE_MAP[3].words == SYNC_REF_LEN / 16, $sformatf(
          "SYNC_REF has %0d words in the map", TABLE_MAP[3].words));

    check_reset_values();
    check_access_types();
    check_errors();
    check_shadow();
    check_interrupts();
    check_counters();
    check_tables();
    check_gates();
    check_fe_readback();
    random_traffic(RANDOM_ACCESSES);
    check_reset_under_traffic();
    check_first_transfer();
    random_traffic(RANDOM_ACCESSES / 4);
    check_transparency(TRANSPARENCY_CYCLES);

    // Back to a known state after the random resets
    rst_n_raw = 1'b0;
    repeat (2) @(negedge clk);
    rst_n_raw = 1'b1;
    model_reset();
    rx_idle     = 1'b1;
    back_needed = 1'b0;
    est_needed  = 1'b0;
    fe_status   = '0;
    repeat (3) @(negedge clk);
    check_reset_values();
    check(mismatches == 0, $sformatf("%0d of %0d comparisons differ", mismatches, compares));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
