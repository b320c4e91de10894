// =============================================================================
// tb_sva_sequencer.sv
// Sequencer under random packets with the proof properties
// =============================================================================
module tb_sva_sequencer;
  import ks_pkg::*;

  localparam int CYCLES = 60000;
  localparam int DRAIN = 4000;
  localparam int BEATS = 4;

  localparam int MIN_RECORDS = 100;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic                     rx_enable;
  logic                     rx_idle;
  static_set_t              static_set;
  pkt_set_t                 pkt_set;
  logic        [GAIN_W-1:0] gain;
  logic                     det_valid;
  sync_det_t                det;
  logic                     false_alarm;
  logic                     power_step;
  logic                     locked;
  logic                     frame_start;
  logic        [ CTX_W-1:0] frame_ctx;
  sync_det_t                frame_det;
  logic                     frame_two_fp;
  logic                     frame_stop;
  logic                     frame_nsym_valid;
  logic        [NSYM_W-1:0] frame_nsym;
  logic                     framing;
  logic                     frame_valid;
  frame_beat_t              frame_beat;
  logic                     est_busy;
  logic                     coef_valid;
  coef_wr_t                 coef_wr;
  logic                     inv_valid;
  inv_wr_t                  inv_wr;
  logic                     hdr_valid;
  hdr_result_t              hdr_result;
  logic                     overflow_valid;
  logic        [ CTX_W-1:0] overflow_ctx;
  logic                     quality_valid;
  sym_desc_t                quality_desc;
  quality_t                 quality;
  logic                     sym_done_valid;
  sym_desc_t                sym_done_desc;
  logic                     sym_done_sent;
  logic                     out_stalled;
  logic                     units_busy;
  ctx_array_t               ctx_state;
  logic                     back_needed;
  logic                     est_needed;
  seq_events_t              events;
  logic                     m_axis_status_tvalid;
  logic                     m_axis_status_tready;
  status_t                  m_axis_status_tdata;

  ks_sequencer #(
    .CFG(CFG_NOBUF)
  ) dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .test_mode           (1'b0),
    .rx_enable           (rx_enable),
    .rx_idle             (rx_idle),
    .static_set          (static_set),
    .pkt_set             (pkt_set),
    .gain                (gain),
    .det_valid           (det_valid),
    .det                 (det),
    .false_alarm         (false_alarm),
    .power_step          (power_step),
    .locked              (locked),
    .frame_start         (frame_start),
    .frame_ctx           (frame_ctx),
    .frame_det           (frame_det),
    .frame_two_fp        (frame_two_fp),
    .frame_stop          (frame_stop),
    .frame_nsym_valid    (frame_nsym_valid),
    .frame_nsym          (frame_nsym),
    .framing             (framing),
    .frame_valid         (frame_valid),
    .frame_beat          (frame_beat),
    .est_busy            (est_busy),
    .coef_valid          (coef_valid),
    .coef_wr             (coef_wr),
    .inv_valid           (inv_valid),
    .inv_wr              (inv_wr),
    .hdr_valid           (hdr_valid),
    .hdr_result          (hdr_result),
    .overflow_valid      (overflow_valid),
    .overflow_ctx        (overflow_ctx),
    .quality_valid       (quality_valid),
    .quality_desc        (quality_desc),
    .quality             (quality),
    .sym_done_valid      (sym_done_valid),
    .sym_done_desc       (sym_done_desc),
    .sym_done_sent       (sym_done_sent),
    .out_stalled         (out_stalled),
    .units_busy          (units_busy),
    .ctx_state           (ctx_state),
    .back_needed         (back_needed),
    .est_needed          (est_needed),
    .events              (events),
    .m_axis_status_tvalid(m_axis_status_tvalid),
    .m_axis_status_tready(m_axis_status_tready),
    .m_axis_status_tdata (m_axis_status_tdata)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The packet and record bounds here cover the slower units of this
  // testbench
  bind ks_sequencer ks_sequencer_props #(
    .DEPTH       (4),
    .PACKET_BOUND(1500),
    .RECORD_SPAN (1600)
  ) u_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctx_state           (ctx_state),
    .m_axis_status_tvalid(m_axis_status_tvalid),
    .m_axis_status_tready(m_axis_status_tready),
    .m_axis_status_tdata (m_axis_status_tdata),
    .confirm             (confirm),
    .allocate            (allocate),
    .release_ctx         (release_ctx),
    .free_ctx            (free_ctx),
    .complete            (complete),
    .head_ready          (head_valid && (head.immediate || complete[head.ctx])),
    .record_valid        (u_status_fifo.in_valid),
    .record_ready        (fifo_ready)
  );

  // ---------------------------------------------------------------------------
  // Clock and settings
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;

  always #5 clk = !clk;

  initial begin
    static_set          = '0;
    static_set.log2n    = 4'd6;
    static_set.max_nsym = NSYM_W'(3);
    static_set.timeout  = 16'(60);
  end

  // ---------------------------------------------------------------------------
  // Framer
  // ---------------------------------------------------------------------------
  // Symbols of BEATS beats: one or two full-pilot symbols, the header and data
  // symbols. A started symbol is always completed.
  logic                   frame_on;
  logic                   frame_halt;
  logic                   frame_known;
  logic      [NSYM_W-1:0] frame_last;
  logic      [ CTX_W-1:0] frame_owner;
  logic                   frame_second;
  sym_kind_e              frame_kind;
  logic      [NSYM_W-1:0] frame_index;
  int                     frame_beat_count;
  logic                   frame_pause;

  assign framing = frame_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_on         <= 1'b0;
      frame_halt       <= 1'b0;
      frame_known      <= 1'b0;
      frame_last       <= '0;
      frame_owner      <= '0;
      frame_second     <= 1'b0;
      frame_kind       <= SYM_FULL_PILOT;
      frame_index      <= '0;
      frame_beat_count <= 0;
      frame_valid      <= 1'b0;
      frame_beat       <= '0;
    end else begin
      frame_valid <= 1'b0;
      if (frame_stop) frame_halt <= 1'b1;
      if (frame_nsym_valid) begin
        frame_known <= 1'b1;
        frame_last  <= frame_nsym;
      end

      if (frame_start) begin
        frame_on         <= 1'b1;
        frame_halt       <= 1'b0;
        frame_known      <= 1'b0;
        frame_owner      <= frame_ctx;
        frame_second     <= frame_two_fp;
        frame_kind       <= SYM_FULL_PILOT;
        frame_index      <= '0;
        frame_beat_count <= 0;
      end else if (frame_on && frame_beat_count == 0 &&
                   (frame_halt || frame_stop ||
                    (frame_kind == SYM_DATA && frame_known && frame_index > frame_last) ||
                    (frame_kind == SYM_DATA && frame_nsym_valid && frame_index > frame_nsym))) begin
        frame_on <= 1'b0;
      end else if (frame_on && !frame_pause) begin
        frame_valid           <= 1'b1;
        frame_beat.sop        <= frame_beat_count == 0;
        frame_beat.eop        <= frame_beat_count == BEATS - 1;
        frame_beat.desc.ctx   <= frame_owner;
        frame_beat.desc.kind  <= frame_kind;
        frame_beat.desc.index <= frame_index;
        if (frame_beat_count == BEATS - 1) begin
          frame_beat_count <= 0;
          case (frame_kind)
            SYM_FULL_PILOT: begin
              if (frame_second && frame_index == '0) begin
                frame_index <= 1;
              end else begin
                frame_kind  <= SYM_HEADER;
                frame_index <= '0;
              end
            end
            SYM_HEADER: begin
              frame_kind  <= SYM_DATA;
              frame_index <= 1;
            end
            default: frame_index <= frame_index + 1'b1;
          endcase
        end else begin
          frame_beat_count <= frame_beat_count + 1;
        end
      end
    end
  end

  always_ff @(posedge clk) frame_pause <= $urandom_range(3) == 0;

  // ---------------------------------------------------------------------------
  // Back end
  // ---------------------------------------------------------------------------
  // Header and data symbols are consumed in order. A header of a packet that
  // is not aborted is sent and answered, and data symbols wait for that
  // answer. A few symbols are lost instead of stored.
  sym_desc_t back_queue  [$];
  logic      answer_due;
  sym_desc_t answer_desc;
  int        answer_wait;
  int        back_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_queue.delete();
      answer_due     <= 1'b0;
      answer_wait    <= 0;
      back_wait      <= 0;
      sym_done_valid <= 1'b0;
      overflow_valid <= 1'b0;
      hdr_valid      <= 1'b0;
      quality_valid  <= 1'b0;
      hdr_result     <= '0;
      sym_done_desc  <= '0;
      sym_done_sent  <= 1'b0;
      overflow_ctx   <= '0;
      quality_desc   <= '0;
      quality        <= '0;
    end else begin
      sym_done_valid <= 1'b0;
      overflow_valid <= 1'b0;
      hdr_valid      <= 1'b0;
      quality_valid  <= 1'b0;

      if (frame_valid && frame_beat.eop && frame_beat.desc.kind != SYM_FULL_PILOT) begin
        if ($urandom_range(40) == 0) begin
          overflow_valid <= 1'b1;
          overflow_ctx   <= frame_beat.desc.ctx;
        end else begin
          back_queue.push_back(frame_beat.desc);
        end
      end

      if (answer_due) begin
        if (answer_wait == 0) begin
          hdr_valid         <= 1'b1;
          hdr_result.ctx    <= answer_desc.ctx;
          hdr_result.crc_ok <= $urandom_range(7) != 0;
          hdr_result.nsym   <= NSYM_W'($urandom_range(4));
          hdr_result.flags  <= 2'($urandom);
          answer_due        <= 1'b0;
        end else begin
          answer_wait <= answer_wait - 1;
        end
      end else if (back_queue.size() != 0 && !overflow_valid) begin
        if (back_wait == 0) begin
          sym_done_valid <= 1'b1;
          sym_done_desc <= back_queue[0];
          sym_done_sent  <= back_queue[0].kind == SYM_HEADER ?
            !ctx_state[back_queue[0].ctx].aborted : 1'($urandom);
          quality_valid <= $urandom_range(1) == 0;
          quality_desc <= back_queue[0];
          quality.evm <= 16'($urandom);
          quality.snr <= 16'($urandom);
          if (back_queue[0].kind == SYM_HEADER && !ctx_state[back_queue[0].ctx].aborted) begin
            answer_due  <= 1'b1;
            answer_desc <= back_queue[0];
            answer_wait <= $urandom_range(20);
          end
          void'(back_queue.pop_front());
          back_wait <= $urandom_range(30);
        end else begin
          back_wait <= back_wait - 1;
        end
      end
    end
  end

  assign units_busy  = back_queue.size() != 0 || answer_due;
  assign out_stalled = 1'b0;

  // ---------------------------------------------------------------------------
  // Estimator
  // ---------------------------------------------------------------------------
  // The capture symbol starts an estimate of its context, which writes its
  // coefficients and then its 1/H beats
  logic             est_on;
  int               est_step;
  logic [CTX_W-1:0] est_ctx;

  assign est_busy = est_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_on     <= 1'b0;
      est_step   <= 0;
      coef_valid <= 1'b0;
      inv_valid  <= 1'b0;
      est_ctx    <= '0;
      coef_wr    <= '0;
      inv_wr     <= '0;
    end else begin
      coef_valid <= 1'b0;
      inv_valid  <= 1'b0;
      if (frame_valid && frame_beat.sop && frame_beat.desc.kind == SYM_FULL_PILOT &&
          frame_beat.desc.index == NSYM_W'(frame_second)) begin
        est_on   <= 1'b1;
        est_step <= 0;
        est_ctx  <= frame_beat.desc.ctx;
      end else if (est_on && $urandom_range(1) == 0) begin
        est_step <= est_step + 1;
        if (est_step >= 20 && est_step < 28) begin
          coef_valid   <= 1'b1;
          coef_wr.ctx  <= est_ctx;
          coef_wr.last <= est_step == 27;
        end else if (est_step >= 28 && est_step < 32) begin
          inv_valid   <= 1'b1;
          inv_wr.ctx  <= est_ctx;
          inv_wr.beat <= BEAT_W'(est_step - 28);
          inv_wr.last <= est_step == 31;
        end else if (est_step >= 32) begin
          est_on <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Detections, status and counts
  // ---------------------------------------------------------------------------
  logic sources_on;
  int   confirms = 0;
  int   records = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_valid            <= 1'b0;
      false_alarm          <= 1'b0;
      power_step           <= 1'b0;
      m_axis_status_tready <= 1'b0;
      rx_enable            <= 1'b1;
      det                  <= '0;
      pkt_set              <= '0;
      gain                 <= '0;
    end else begin
      det_valid            <= sources_on && $urandom_range(299) == 0;
      det.start            <= TIME_W'($urandom);
      det.cfo              <= PHASE_W'($urandom);
      det.metric           <= 16'($urandom);
      false_alarm          <= $urandom_range(499) == 0;
      power_step           <= sources_on && $urandom_range(999) == 0;
      m_axis_status_tready <= $urandom_range(2) != 0;
      if ($urandom_range(4999) == 0) rx_enable <= 1'b0;
      else if (!rx_enable && $urandom_range(99) == 0) rx_enable <= 1'b1;
      pkt_set.two_fp <= 1'($urandom);
      pkt_set.q_half <= 2'($urandom_range(2));
      gain           <= GAIN_W'($urandom);
    end
  end

  always_ff @(posedge clk) begin
    if (dut.confirm) confirms <= confirms + 1;
    if (m_axis_status_tvalid && m_axis_status_tready) records <= records + 1;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    sources_on = 1'b1;
    rst_n      = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    repeat (CYCLES) @(posedge clk);
    sources_on = 1'b0;
    repeat (DRAIN) @(posedge clk);

    $display("confirmations %0d, records %0d", confirms, records);
    if (records != confirms) begin
      $error("%0d confirmations have no record after the drain", confirms - records);
    end else if (records < MIN_RECORDS) begin
      $error("too few records for the properties");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
