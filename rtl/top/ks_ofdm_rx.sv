// =============================================================================
// ks_ofdm_rx.sv
// Kinsale-OFDM receiver top level
// =============================================================================
module ks_ofdm_rx
  import ks_pkg::*;
#(
  parameter cfg_t CFG = CFG_NOBUF
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                test_mode,

  // ADC sample stream
  input  logic                                s_axis_tvalid,
  output logic                                s_axis_tready,
  input  logic [LANES*2*ADC_W-1:0]            s_axis_tdata,

  // RF gain word
  output logic [GAIN_W-1:0]                   rf_gain,

  // LLR stream
  output logic                                m_axis_tvalid,
  input  logic                                m_axis_tready,
  output logic [LLRS_PER_BEAT*LLR_W-1:0]      m_axis_tdata,
  output logic                                m_axis_tlast,
  output logic [LLR_USER_W-1:0]               m_axis_tuser,

  // Status records
  output logic                                m_axis_status_tvalid,
  input  logic                                m_axis_status_tready,
  output logic [STATUS_W-1:0]                 m_axis_status_tdata,

  // APB
  input  logic                                psel,
  input  logic                                penable,
  input  logic                                pwrite,
  input  logic [APB_ADDR_W-1:0]               paddr,
  input  logic [APB_DATA_W-1:0]               pwdata,
  output logic [APB_DATA_W-1:0]               prdata,
  output logic                                pready,
  output logic                                pslverr,

  output logic                                irq
);

  // ---------------------------------------------------------------------------
  // Reset and clocks
  // ---------------------------------------------------------------------------
  logic rst_sync_n;
  logic en_back;
  logic en_est;
  logic clk_back;
  logic clk_est;

  ks_reset_sync u_reset_sync (
    .clk    (clk),
    .rst_ni (rst_n),
    .rst_no (rst_sync_n)
  );

  ks_clock_gate u_gate_back (
    .clk_i  (clk),
    .en_i   (en_back),
    .test_i (test_mode),
    .clk_o  (clk_back)
  );

  ks_clock_gate u_gate_est (
    .clk_i  (clk),
    .en_i   (en_est),
    .test_i (test_mode),
    .clk_o  (clk_est)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  static_set_t   static_set;
  pkt_set_t      pkt_set;
  sync_set_t     sync_set;
  fe_set_t       fe_set;
  occ_table_t    occ_table;
  fp_table_t     fp_table;
  pilot_table_t  pilot_table;
  sync_ref_t     sync_ref;
  logic          rx_enable;
  logic          rx_idle;

  logic          fe_valid;
  fe_beat_t      fe_beat;
  logic          energy_wake;
  logic          power_step;
  logic [TIME_W-1:0] settle_stamp;
  fe_status_t    fe_status;
  logic          searching;

  logic          det_valid;
  sync_det_t     det;
  logic          false_alarm;
  logic          corr_active;

  logic          frame_start;
  logic [CTX_W-1:0] frame_ctx;
  sync_det_t     frame_det;
  logic          frame_two_fp;
  logic          frame_stop;
  logic          frame_nsym_valid;
  logic [NSYM_W-1:0] frame_nsym;
  logic          framing;
  logic          frame_valid;
  frame_beat_t   frame_beat;

  logic          fft_valid;
  fft_beat_t     fft_beat;
  logic          fft_busy;

  logic          coef_valid;
  coef_wr_t      coef_wr;
  logic          inv_valid;
  inv_wr_t       inv_wr;
  logic          est_busy;

  logic          avail_valid;
  logic          avail_ready;
  sym_avail_t    avail;
  logic          pilot_req_valid;
  pilot_req_t    pilot_req;
  logic          pilot_rsp_valid;
  pilot_rsp_t    pilot_rsp;
  logic          release_valid;
  logic [ENTRY_W-1:0] release_entry;
  logic          traj_valid;
  logic          traj_ready;
  traj_t         traj;
  logic          cpe_busy;

  logic          eq_valid;
  logic          eq_ready;
  eq_beat_t      eq_beat;
  logic          overflow_valid;
  logic [CTX_W-1:0] overflow_ctx;
  logic          quality_valid;
  sym_desc_t     quality_desc;
  quality_t      quality;
  logic          eq_busy;

  logic          hdr_llr_valid;
  hdr_llr_t      hdr_llr;
  logic          hdr_valid;
  hdr_result_t   hdr_result;
  logic          sym_done_valid;
  sym_desc_t     sym_done_desc;
  logic          sym_done_sent;
  logic          demap_busy;

  ctx_array_t    ctx_state;
  logic          locked;
  logic          back_needed;
  logic          est_needed;
  seq_events_t   events;
  status_t       status_data;

  assign m_axis_status_tdata  = status_data;

  // Nothing is accepted while the logic behind the port is in reset
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) s_axis_tready <= 1'b0;
    else             s_axis_tready <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Registers and power control
  // ---------------------------------------------------------------------------
  ks_regs #(
    .CFG (CFG)
  ) u_regs (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .test_mode   (test_mode),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .rx_enable   (rx_enable),
    .rx_idle     (rx_idle),
    .static_set  (static_set),
    .pkt_set     (pkt_set),
    .sync_set    (sync_set),
    .fe_set      (fe_set),
    .fe_status   (fe_status),
    .occ_table   (occ_table),
    .fp_table    (fp_table),
    .pilot_table (pilot_table),
    .sync_ref    (sync_ref),
    .events      (events),
    .back_needed (back_needed),
    .est_needed  (est_needed),
    .en_back     (en_back),
    .en_est      (en_est)
  );

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  ks_front_end #(
    .CFG (CFG)
  ) u_front_end (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .test_mode   (test_mode),
    .in_valid    (s_axis_tvalid & s_axis_tready),
    .in_data     (s_axis_tdata),
    .fe_set      (fe_set),
    .sync_set    (sync_set),
    .static_set  (static_set),
    .two_fp      (pkt_set.two_fp),
    .locked      (locked),
    .framing     (framing),
    .det_valid   (det_valid),
    .det_start   (det.start),
    .searching   (searching),
    .false_alarm (false_alarm),
    .det_dropped (events.dropped | events.missed),
    .out_valid   (fe_valid),
    .out_beat    (fe_beat),
    .energy_wake (energy_wake),
    .power_step  (power_step),
    .rf_gain     (rf_gain),
    .settle_stamp(settle_stamp),
    .fe_status   (fe_status)
  );

  // ---------------------------------------------------------------------------
  // Synchronizer
  // ---------------------------------------------------------------------------
  ks_sync #(
    .CFG (CFG)
  ) u_sync (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .test_mode   (test_mode),
    .rx_enable   (rx_enable),
    .static_set  (static_set),
    .sync_set    (sync_set),
    .sync_ref    (sync_ref),
    .chan_len    (pkt_set.chan_len),
    .in_valid    (fe_valid),
    .in_beat     (fe_beat),
    .energy_wake (energy_wake),
    .power_step  (power_step),
    .settle_stamp(settle_stamp),
    .det_valid   (det_valid),
    .det         (det),
    .false_alarm (false_alarm),
    .search      (searching),
    .corr_active (corr_active)
  );

  // ---------------------------------------------------------------------------
  // Derotator and framer
  // ---------------------------------------------------------------------------
  ks_derot_framer #(
    .CFG (CFG)
  ) u_derot_framer (
    .clk        (clk),
    .clk_core   (clk_back),
    .rst_n      (rst_sync_n),
    .test_mode  (test_mode),
    .corr_active(corr_active),
    .static_set (static_set),
    .in_valid   (fe_valid),
    .in_beat    (fe_beat),
    .start      (frame_start),
    .start_ctx  (frame_ctx),
    .start_det  (frame_det),
    .start_two_fp (frame_two_fp),
    .stop       (frame_stop),
    .nsym_valid (frame_nsym_valid),
    .nsym       (frame_nsym),
    .framing    (framing),
    .out_valid  (frame_valid),
    .out_beat   (frame_beat)
  );

  // ---------------------------------------------------------------------------
  // FFT
  // ---------------------------------------------------------------------------
  ks_fft #(
    .CFG (CFG)
  ) u_fft (
    .clk        (clk_back),
    .rst_n      (rst_sync_n),
    .static_set (static_set),
    .in_valid   (frame_valid),
    .in_beat    (frame_beat),
    .out_valid  (fft_valid),
    .out_beat   (fft_beat),
    .busy       (fft_busy)
  );

  // ---------------------------------------------------------------------------
  // Joint estimator
  // ---------------------------------------------------------------------------
  ks_joint_est #(
    .CFG (CFG)
  ) u_joint_est (
    .clk         (clk_est),
    .rst_n       (rst_sync_n),
    .static_set  (static_set),
    .ctx_state   (ctx_state),
    .fp_table    (fp_table),
    .occ_table   (occ_table),
    .pilot_table (pilot_table),
    .frame_valid (frame_valid),
    .frame_beat  (frame_beat),
    .fft_valid   (fft_valid),
    .fft_beat    (fft_beat),
    .coef_valid  (coef_valid),
    .coef_wr     (coef_wr),
    .inv_valid   (inv_valid),
    .inv_wr      (inv_wr),
    .busy        (est_busy)
  );

  // ---------------------------------------------------------------------------
  // CPE and interpolator
  // ---------------------------------------------------------------------------
  ks_cpe_interp #(
    .CFG         (CFG),
    .PILOT_REQ_T (pilot_req_t),
    .PILOT_RSP_T (pilot_rsp_t)
  ) u_cpe_interp (
    .clk             (clk_back),
    .rst_n           (rst_sync_n),
    .static_set      (static_set),
    .ctx_state       (ctx_state),
    .avail_valid     (avail_valid),
    .avail_ready     (avail_ready),
    .avail           (avail),
    .pilot_req_valid (pilot_req_valid),
    .pilot_req       (pilot_req),
    .pilot_rsp_valid (pilot_rsp_valid),
    .pilot_rsp       (pilot_rsp),
    .release_valid   (release_valid),
    .release_entry   (release_entry),
    .traj_valid      (traj_valid),
    .traj_ready      (traj_ready),
    .traj            (traj),
    .busy            (cpe_busy)
  );

  // ---------------------------------------------------------------------------
  // Phase-noise equalizer
  // ---------------------------------------------------------------------------
  ks_pn_eq #(
    .CFG         (CFG),
    .PILOT_REQ_T (pilot_req_t),
    .PILOT_RSP_T (pilot_rsp_t),
    .COEF_WR_T   (coef_wr_t),
    .INV_WR_T    (inv_wr_t)
  ) u_pn_eq (
    .clk             (clk_back),
    .rst_n           (rst_sync_n),
    .static_set      (static_set),
    .ctx_state       (ctx_state),
    .occ_table       (occ_table),
    .pilot_table     (pilot_table),
    .fft_valid       (fft_valid),
    .fft_beat        (fft_beat),
    .coef_valid      (coef_valid),
    .coef_wr         (coef_wr),
    .inv_valid       (inv_valid),
    .inv_wr          (inv_wr),
    .avail_valid     (avail_valid),
    .avail_ready     (avail_ready),
    .avail           (avail),
    .pilot_req_valid (pilot_req_valid),
    .pilot_req       (pilot_req),
    .pilot_rsp_valid (pilot_rsp_valid),
    .pilot_rsp       (pilot_rsp),
    .release_valid   (release_valid),
    .release_entry   (release_entry),
    .traj_valid      (traj_valid),
    .traj_ready      (traj_ready),
    .traj            (traj),
    .out_valid       (eq_valid),
    .out_ready       (eq_ready),
    .out_beat        (eq_beat),
    .overflow_valid  (overflow_valid),
    .overflow_ctx    (overflow_ctx),
    .quality_valid   (quality_valid),
    .quality_desc    (quality_desc),
    .quality         (quality),
    .busy            (eq_busy)
  );

  // ---------------------------------------------------------------------------
  // Demapper
  // ---------------------------------------------------------------------------
  ks_demapper #(
    .CFG (CFG)
  ) u_demapper (
    .clk            (clk_back),
    .rst_n          (rst_sync_n),
    .static_set     (static_set),
    .ctx_state      (ctx_state),
    .in_valid       (eq_valid),
    .in_ready       (eq_ready),
    .in_beat        (eq_beat),
    .hdr_valid      (hdr_llr_valid),
    .hdr_llr        (hdr_llr),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .sym_done_valid (sym_done_valid),
    .sym_done_desc  (sym_done_desc),
    .sym_done_sent  (sym_done_sent),
    .busy           (demap_busy)
  );

  // ---------------------------------------------------------------------------
  // Header decoder
  // ---------------------------------------------------------------------------
  ks_header_dec #(
    .CFG (CFG)
  ) u_header_dec (
    .clk       (clk_back),
    .rst_n     (rst_sync_n),
    .in_valid  (hdr_llr_valid),
    .in_llr    (hdr_llr),
    .out_valid (hdr_valid),
    .out       (hdr_result)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  ks_sequencer #(
    .CFG (CFG)
  ) u_sequencer (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .test_mode            (test_mode),
    .rx_enable            (rx_enable),
    .rx_idle              (rx_idle),
    .static_set           (static_set),
    .pkt_set              (pkt_set),
    .gain                 (rf_gain),
    .det_valid            (det_valid),
    .det                  (det),
    .false_alarm          (false_alarm),
    .power_step           (power_step),
    .locked               (locked),
    .frame_start          (frame_start),
    .frame_ctx            (frame_ctx),
    .frame_det            (frame_det),
    .frame_two_fp         (frame_two_fp),
    .frame_stop           (frame_stop),
    .frame_nsym_valid     (frame_nsym_valid),
    .frame_nsym           (frame_nsym),
    .framing              (framing),
    .frame_valid          (frame_valid),
    .frame_beat           (frame_beat),
    .est_busy             (est_busy),
    .coef_valid           (coef_valid),
    .coef_wr              (coef_wr),
    .inv_valid            (inv_valid),
    .inv_wr               (inv_wr),
    .hdr_valid            (hdr_valid),
    .hdr_result           (hdr_result),
    .overflow_valid       (overflow_valid),
    .overflow_ctx         (overflow_ctx),
    .quality_valid        (quality_valid),
    .quality_desc         (quality_desc),
    .quality              (quality),
    .sym_done_valid       (sym_done_valid),
    .sym_done_desc        (sym_done_desc),
    .sym_done_sent        (sym_done_sent),
    .out_stalled          (m_axis_tvalid & ~m_axis_tready),
    .units_busy           (fft_busy | cpe_busy | eq_busy | demap_busy),
    .ctx_state            (ctx_state),
    .back_needed          (back_needed),
    .est_needed           (est_needed),
    .events               (events),
    .m_axis_status_tvalid (m_axis_status_tvalid),
    .m_axis_status_tready (m_axis_status_tready),
    .m_axis_status_tdata  (status_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The checks sample the synchronized reset on the clock. The reset check
  // itself has no disable, since it holds only while reset is asserted.
  logic apb_access;
  logic apb_read_done;

  assign apb_access    = psel && penable;
  assign apb_read_done = apb_access && pready && !pwrite;

  // Reset
  a_reset_outputs : assert property (@(posedge clk)
    !rst_sync_n |-> !s_axis_tready && !pready && !m_axis_tvalid && !m_axis_status_tvalid);

  a_sample_ready : assert property (@(posedge clk) disable iff (!rst_sync_n)
    $past(rst_sync_n) |-> s_axis_tready);

  // LLR stream
  a_llr_held : assert property (@(posedge clk) disable iff (!rst_sync_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_llr_stable : assert property (@(posedge clk) disable iff (!rst_sync_n)
    m_axis_tvalid && !m_axis_tready |=> $stable(m_axis_tdata) && $stable(m_axis_tlast)
                                        && $stable(m_axis_tuser));

  a_llr_known : assert property (@(posedge clk) disable iff (!rst_sync_n)
    m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tlast, m_axis_tuser}));

  // Status stream
  a_status_held : assert property (@(posedge clk) disable iff (!rst_sync_n)
    m_axis_status_tvalid && !m_axis_status_tready |=> m_axis_status_tvalid);

  a_status_stable : assert property (@(posedge clk) disable iff (!rst_sync_n)
    m_axis_status_tvalid && !m_axis_status_tready |=> $stable(m_axis_status_tdata));

  a_status_known : assert property (@(posedge clk) disable iff (!rst_sync_n)
    m_axis_status_tvalid |-> !$isunknown(m_axis_status_tdata));

  // APB
  a_apb_no_wait : assert property (@(posedge clk) disable iff (!rst_sync_n)
    $past(rst_sync_n) |-> pready);

  a_apb_error_in_access : assert property (@(posedge clk) disable iff (!rst_sync_n)
    pslverr |-> apb_access && pready);

  a_apb_read_known : assert property (@(posedge clk) disable iff (!rst_sync_n)
    apb_read_done |-> !$isunknown({prdata, pslverr}));

  a_apb_data_idle : assert property (@(posedge clk) disable iff (!rst_sync_n)
    !apb_read_done |-> prdata == '0);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
