// =============================================================================
// ks_sequencer_span_formal.sv
// Sequencer record-span harness with neighbour models
// =============================================================================
// The framer, back end, header decoder and estimator are replaced by models
// that keep to their contracts and answer within the bounds below. The
// solver picks every choice inside those bounds.
module ks_sequencer_span_formal
  import ks_pkg::*;
#(
  parameter int unsigned WINDOW_LIMIT = 1,
  parameter int unsigned SYMBOL_LIMIT = 1,
  parameter int unsigned BACK_LIMIT   = 2,
  parameter int unsigned HEADER_LIMIT = 27,
  parameter int unsigned EST_LIMIT    = 2,
  parameter int unsigned NSYM_LIMIT   = 2,
  parameter int unsigned PACKET_BOUND = 64,
  parameter int unsigned RECORD_SPAN  = 64
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     rx_enable,
  input logic        [NSYM_W-1:0] max_nsym,
  input logic        [       2:0] timeout,
  input logic                     two_fp,
  input logic                     det_valid,
  input logic                     false_alarm,
  input logic                     power_step,
  input logic                     out_stalled,
  input logic                     units_busy,
  input logic                     m_axis_status_tready,

  // Choices of the models
  input logic                     window_go,
  input logic                     beat_go,
  input logic                     back_go,
  input logic                     back_lost,
  input logic                     back_sent,
  input logic                     header_go,
  input logic        [ CTX_W-1:0] header_pick,
  input logic                     header_crc,
  input logic        [       1:0] header_flags,
  input logic        [NSYM_W-1:0] header_nsym,
  input logic                     est_go
);

  localparam cfg_t CFG = CFG_NOBUF;
  localparam int unsigned DEPTH = CFG.status_depth;
  localparam int unsigned QUEUE = 6;
  localparam int unsigned QUEUE_W = $clog2(QUEUE + 1);
  localparam int unsigned STEP_W = 3;
  localparam int unsigned HEADER_W = $clog2(HEADER_LIMIT + 1);

  // Only the settings that steer the record order are free
  static_set_t static_set;
  pkt_set_t    pkt_set;
  sync_det_t   det;

  always_comb begin
    static_set          = '0;
    static_set.log2n    = 4'd6;
    static_set.max_nsym = max_nsym;
    static_set.timeout  = 16'(timeout);
    pkt_set             = '0;
    pkt_set.two_fp      = two_fp;
    det                 = '0;
  end

  typedef enum logic [1:0] {
    FRAMER_IDLE,
    FRAMER_GAP,
    FRAMER_SYMBOL
  } framer_state_e;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    sym_kind_e        kind;
  } back_item_t;

  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic                       rx_idle;
  logic                       locked;
  logic                       frame_start;
  logic        [   CTX_W-1:0] frame_ctx;
  sync_det_t                  frame_det;
  logic                       frame_two_fp;
  logic                       frame_stop;
  logic                       frame_nsym_valid;
  logic        [  NSYM_W-1:0] frame_nsym;
  logic                       framing;
  logic                       frame_valid;
  frame_beat_t                frame_beat;
  logic                       est_busy;
  logic                       coef_valid;
  coef_wr_t                   coef_wr;
  logic                       inv_valid;
  inv_wr_t                    inv_wr;
  logic                       hdr_valid;
  hdr_result_t                hdr_result;
  logic                       overflow_valid;
  logic        [   CTX_W-1:0] overflow_ctx;
  logic                       sym_done_valid;
  sym_desc_t                  sym_done_desc;
  logic                       sym_done_sent;
  ctx_array_t                 ctx_state;
  logic                       back_needed;
  logic                       est_needed;
  seq_events_t                events;
  logic                       m_axis_status_tvalid;
  status_t                    m_axis_status_tdata;
  logic                       confirm;
  logic        [CONTEXTS-1:0] allocate;
  logic        [CONTEXTS-1:0] release_ctx;
  logic        [CONTEXTS-1:0] free_ctx;
  logic        [CONTEXTS-1:0] complete;
  logic                       record_valid;
  logic                       record_ready;

  ks_sequencer u_sequencer (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .test_mode               (1'b1),
    .rx_enable               (rx_enable),
    .rx_idle                 (rx_idle),
    .static_set              (static_set),
    .pkt_set                 (pkt_set),
    .gain                    ('0),
    .det_valid               (det_valid),
    .det                     (det),
    .false_alarm             (false_alarm),
    .power_step              (power_step),
    .locked                  (locked),
    .frame_start             (frame_start),
    .frame_ctx               (frame_ctx),
    .frame_det               (frame_det),
    .frame_two_fp            (frame_two_fp),
    .frame_stop              (frame_stop),
    .frame_nsym_valid        (frame_nsym_valid),
    .frame_nsym              (frame_nsym),
    .framing                 (framing),
    .frame_valid             (frame_valid),
    .frame_beat              (frame_beat),
    .est_busy                (est_busy),
    .coef_valid              (coef_valid),
    .coef_wr                 (coef_wr),
    .inv_valid               (inv_valid),
    .inv_wr                  (inv_wr),
    .hdr_valid               (hdr_valid),
    .hdr_result              (hdr_result),
    .overflow_valid          (overflow_valid),
    .overflow_ctx            (overflow_ctx),
    .quality_valid           (1'b0),
    .quality_desc            ('0),
    .quality                 ('0),
    .sym_done_valid          (sym_done_valid),
    .sym_done_desc           (sym_done_desc),
    .sym_done_sent           (sym_done_sent),
    .out_stalled             (out_stalled),
    .units_busy              (units_busy),
    .ctx_state               (ctx_state),
    .back_needed             (back_needed),
    .est_needed              (est_needed),
    .events                  (events),
    .m_axis_status_tvalid    (m_axis_status_tvalid),
    .m_axis_status_tready    (m_axis_status_tready),
    .m_axis_status_tdata     (m_axis_status_tdata),
    .confirm                 (confirm),
    .allocate                (allocate),
    .release_ctx             (release_ctx),
    .free_ctx                (free_ctx),
    .complete                (complete),
    .\u_status_fifo.in_valid (record_valid),
    .fifo_ready              (record_ready)
  );

  // ---------------------------------------------------------------------------
  // Framer model
  // ---------------------------------------------------------------------------
  // One beat, the eop, stands for each symbol. A window opens within
  // WINDOW_LIMIT cycles and its symbol ends within SYMBOL_LIMIT more. A stop
  // or a new start lets the open symbol finish.
  framer_state_e              framer_state;
  logic          [ CTX_W-1:0] framer_ctx;
  sym_kind_e                  framer_kind;
  logic          [NSYM_W-1:0] framer_index;
  logic                       framer_two_fp;
  logic                       framer_end;
  logic                       framer_nsym_known;
  logic          [NSYM_W-1:0] framer_nsym;
  logic                       next_valid;
  logic          [ CTX_W-1:0] next_ctx;
  logic                       next_two_fp;
  logic          [STEP_W-1:0] framer_wait;
  logic                       window_open;
  logic                       symbol_end;
  logic                       last_symbol;
  logic                       end_now;

  assign window_open = framer_state == FRAMER_GAP
                    && (window_go || framer_wait == STEP_W'(WINDOW_LIMIT));
  assign symbol_end = framer_state == FRAMER_SYMBOL
                   && (beat_go || framer_wait == STEP_W'(SYMBOL_LIMIT));
  assign last_symbol = framer_kind == SYM_DATA && framer_nsym_known
                    && framer_index >= framer_nsym;
  assign end_now = framer_end || frame_stop || frame_start;

  assign framing     = framer_state != FRAMER_IDLE;
  assign frame_valid = symbol_end;

  always_comb begin
    frame_beat            = '0;
    frame_beat.sop        = 1'b1;
    frame_beat.eop        = 1'b1;
    frame_beat.desc.ctx   = framer_ctx;
    frame_beat.desc.kind  = framer_kind;
    frame_beat.desc.index = framer_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framer_state      <= FRAMER_IDLE;
      framer_ctx        <= '0;
      framer_kind       <= SYM_FULL_PILOT;
      framer_index      <= '0;
      framer_two_fp     <= 1'b0;
      framer_end        <= 1'b0;
      framer_nsym_known <= 1'b0;
      framer_nsym       <= '0;
      next_valid        <= 1'b0;
      next_ctx          <= '0;
      next_two_fp       <= 1'b0;
      framer_wait       <= '0;
    end else begin
      // Controls
      if (frame_start) begin
        next_valid  <= 1'b1;
        next_ctx    <= frame_ctx;
        next_two_fp <= frame_two_fp;
      end else if (frame_stop) begin
        next_valid <= 1'b0;
      end
      if (frame_stop || (frame_start && framing)) framer_end <= 1'b1;
      if (frame_nsym_valid) begin
        framer_nsym_known <= 1'b1;
        framer_nsym       <= frame_nsym;
      end

      // Windows
      framer_wait <= framer_wait + 1'b1;
      case (framer_state)
        FRAMER_IDLE: begin
          framer_wait <= '0;
          if (next_valid && !frame_stop) begin
            framer_state      <= FRAMER_GAP;
            framer_ctx        <= next_ctx;
            framer_two_fp     <= next_two_fp;
            framer_kind       <= SYM_FULL_PILOT;
            framer_index      <= '0;
            framer_end        <= 1'b0;
            framer_nsym_known <= 1'b0;
            next_valid        <= frame_start;
          end
        end
        FRAMER_GAP: begin
          if (end_now || (framer_kind == SYM_DATA && frame_nsym_valid
                          && framer_index > frame_nsym)) begin
            framer_state <= FRAMER_IDLE;
          end else if (window_open) begin
            framer_state <= FRAMER_SYMBOL;
            framer_wait  <= '0;
          end
        end
        FRAMER_SYMBOL: begin
          if (symbol_end) begin
            framer_wait <= '0;
            if (end_now || last_symbol
                || (frame_nsym_valid && framer_kind == SYM_DATA && framer_index >= frame_nsym)) begin
              framer_state <= FRAMER_IDLE;
            end else begin
              framer_state <= FRAMER_GAP;
            end
            case (framer_kind)
              SYM_FULL_PILOT: begin
                if (framer_index == '0 && framer_two_fp) begin
                  framer_index <= 1;
                end else begin
                  framer_kind  <= SYM_HEADER;
                  framer_index <= '0;
                end
              end
              SYM_HEADER: begin
                framer_kind  <= SYM_DATA;
                framer_index <= 1;
              end
              default: framer_index <= framer_index + 1'b1;
            endcase
          end
        end
        default: framer_state <= FRAMER_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Back-end model
  // ---------------------------------------------------------------------------
  // Header and data symbols are reported in framing order, each within
  // BACK_LIMIT cycles of reaching the head, as consumed or as lost. A header
  // goes unsent only for an aborted context.
  back_item_t [QUEUE-1:0]   back_queue;
  logic       [QUEUE_W-1:0] back_count;
  logic       [ STEP_W-1:0] back_wait;
  logic                     back_push;
  logic                     back_report;
  back_item_t               back_head;
  back_item_t               back_item;

  assign back_head = back_queue[0];
  assign back_push = frame_valid && frame_beat.desc.kind != SYM_FULL_PILOT;
  assign back_report = back_count != '0 && (back_go || back_wait == STEP_W'(BACK_LIMIT));

  always_comb begin
    back_item.ctx  = frame_beat.desc.ctx;
    back_item.kind = frame_beat.desc.kind;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_queue <= '0;
      back_count <= '0;
      back_wait  <= '0;
    end else begin
      for (int i = 0; i < QUEUE; i++) begin
        back_item_t item;
        item = back_report ? (i + 1 < QUEUE ? back_queue[i+1] : '0) : back_queue[i];
        if (back_push && QUEUE_W'(i) == back_count - QUEUE_W'(back_report)) item = back_item;
        back_queue[i] <= item;
      end
      back_count <= back_count + QUEUE_W'(back_push) - QUEUE_W'(back_report);
      back_wait  <= back_report || back_count == '0 ? '0 : back_wait + 1'b1;
    end
  end

  always_comb begin
    sym_done_valid      = back_report && !back_lost;
    sym_done_desc       = '0;
    sym_done_desc.ctx   = back_head.ctx;
    sym_done_desc.kind  = back_head.kind;
    sym_done_sent       = back_sent;
    overflow_valid      = back_report && back_lost;
    overflow_ctx        = back_head.ctx;
  end

  // ---------------------------------------------------------------------------
  // Header decoder model
  // ---------------------------------------------------------------------------
  // A sent header has its result within HEADER_LIMIT cycles, context 0 first
  // when both are due. The decoder's own proof gives 28 cycles from the
  // header's last LLR, which the back end sends before it reports the header.
  logic [CONTEXTS-1:0]             header_owed;
  logic [CONTEXTS-1:0][HEADER_W-1:0] header_wait;
  logic [CONTEXTS-1:0]             header_due;
  logic                            header_out;
  logic [   CTX_W-1:0]             header_ctx;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      header_due[c] = header_owed[c] && header_wait[c] >= HEADER_W'(HEADER_LIMIT);
    end
    header_out = 1'b0;
    header_ctx = '0;
    if (header_due != '0) begin
      header_out = 1'b1;
      header_ctx = header_due[0] ? '0 : CTX_W'(1);
    end else if (header_go && header_owed[header_pick]) begin
      header_out = 1'b1;
      header_ctx = header_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_owed <= '0;
      header_wait <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (header_out && header_ctx == CTX_W'(c)) begin
          header_owed[c] <= 1'b0;
          header_wait[c] <= '0;
        end else if (header_owed[c] && header_wait[c] != '1) begin
          header_wait[c] <= header_wait[c] + 1'b1;
        end
        if (sym_done_valid && sym_done_sent && sym_done_desc.kind == SYM_HEADER
            && sym_done_desc.ctx == CTX_W'(c)) begin
          header_owed[c] <= 1'b1;
          header_wait[c] <= '0;
        end
      end
    end
  end

  always_comb begin
    hdr_valid         = header_out;
    hdr_result.ctx    = header_ctx;
    hdr_result.crc_ok = header_crc;
    hdr_result.flags  = header_flags;
    hdr_result.nsym   = header_nsym;
  end

  // ---------------------------------------------------------------------------
  // Estimator model
  // ---------------------------------------------------------------------------
  // The capture symbol starts an estimate, whose last coefficient and last
  // 1/H beat follow within EST_LIMIT cycles.
  logic              est_running;
  logic              est_coef_sent;
  logic [ CTX_W-1:0] est_ctx;
  logic [STEP_W-1:0] est_wait;
  logic              est_capture;
  logic              est_step;

  assign est_capture = frame_valid && frame_beat.desc.kind == SYM_FULL_PILOT
                    && frame_beat.desc.index == NSYM_W'(framer_two_fp);
  assign est_step = est_running && (est_go || est_wait == STEP_W'(EST_LIMIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_running   <= 1'b0;
      est_coef_sent <= 1'b0;
      est_ctx       <= '0;
      est_wait      <= '0;
    end else begin
      est_wait <= est_step || !est_running ? '0 : est_wait + 1'b1;
      if (est_capture) begin
        est_running   <= 1'b1;
        est_coef_sent <= 1'b0;
        est_ctx       <= frame_beat.desc.ctx;
      end else if (est_step) begin
        est_coef_sent <= 1'b1;
        if (est_coef_sent) est_running <= 1'b0;
      end
    end
  end

  always_comb begin
    est_busy       = est_running;
    coef_valid     = est_step && !est_coef_sent;
    coef_wr        = '0;
    coef_wr.ctx    = est_ctx;
    coef_wr.last   = 1'b1;
    inv_valid      = est_step && est_coef_sent;
    inv_wr         = '0;
    inv_wr.ctx     = est_ctx;
    inv_wr.last    = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  ks_sequencer_props #(
    .DEPTH       (DEPTH),
    .PACKET_BOUND(PACKET_BOUND),
    .RECORD_SPAN (RECORD_SPAN)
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
    .head_ready          (1'b0),
    .record_valid        (record_valid),
    .record_ready        (record_ready)
  );

  // ---------------------------------------------------------------------------
  // Assumptions and model checks
  // ---------------------------------------------------------------------------
  logic [NSYM_W-1:0] max_nsym_first;
  logic [       2:0] timeout_first;

  always_ff @(posedge clk) begin
    if (!started) begin
      max_nsym_first <= max_nsym;
      timeout_first  <= timeout;
    end
  end

  // verilog_format: off
  e_reset_first : assume property (@(posedge clk) started || !rst_n);
  e_static : assume property (@(posedge clk)
    !started || (max_nsym == max_nsym_first && timeout == timeout_first));
  e_max_nsym : assume property (@(posedge clk) max_nsym <= NSYM_W'(NSYM_LIMIT));
  e_header_nsym : assume property (@(posedge clk) header_nsym <= NSYM_W'(NSYM_LIMIT + 1));
  e_back_room : assume property (@(posedge clk) !(rst_n && back_push && back_count == QUEUE_W'(QUEUE)));
  e_header_sent : assume property (@(posedge clk)
    !(rst_n && sym_done_valid && sym_done_desc.kind == SYM_HEADER && !sym_done_sent
      && !ctx_state[sym_done_desc.ctx].aborted));

  m_est_single : assert property (@(posedge clk) !(rst_n && est_capture && est_running));
  // verilog_format: on

endmodule
