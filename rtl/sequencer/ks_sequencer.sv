// =============================================================================
// ks_sequencer.sv
// Packet sequencer: contexts, framing control and status records
// =============================================================================
module ks_sequencer
  import ks_pkg::*;
#(
  parameter cfg_t CFG = CFG_NOBUF
) (
  input logic clk,
  // The assertions disable on the reset, which Verilator takes for a second use
  // verilator lint_off SYNCASYNCNET
  input logic rst_n,
  // verilator lint_on SYNCASYNCNET
  input logic test_mode,

  input  logic                     rx_enable,
  output logic                     rx_idle,
  // The back-off and pilot count of the settings are not used
  // verilator lint_off UNUSEDSIGNAL
  input  static_set_t              static_set,
  // verilator lint_on UNUSEDSIGNAL
  input  pkt_set_t                 pkt_set,
  input  logic        [GAIN_W-1:0] gain,

  // Synchronizer and front end
  input  logic      det_valid,
  // The peak metric is not recorded
  // verilator lint_off UNUSEDSIGNAL
  input  sync_det_t det,
  // verilator lint_on UNUSEDSIGNAL
  input  logic      false_alarm,
  input  logic      power_step,
  output logic      locked,

  // Framer
  output logic                     frame_start,
  output logic        [ CTX_W-1:0] frame_ctx,
  output sync_det_t                frame_det,
  output logic                     frame_two_fp,
  output logic                     frame_stop,
  output logic                     frame_nsym_valid,
  output logic        [NSYM_W-1:0] frame_nsym,
  input  logic                     framing,
  input  logic                     frame_valid,
  input  frame_beat_t              frame_beat,

  // Estimator
  input logic     est_busy,
  input logic     coef_valid,
  input coef_wr_t coef_wr,
  input logic     inv_valid,
  input inv_wr_t  inv_wr,

  // Back end
  input logic                    hdr_valid,
  input hdr_result_t             hdr_result,
  input logic                    overflow_valid,
  input logic        [CTX_W-1:0] overflow_ctx,
  input logic                    quality_valid,
  input sym_desc_t               quality_desc,
  input quality_t                quality,
  input logic                    sym_done_valid,
  input sym_desc_t               sym_done_desc,
  input logic                    sym_done_sent,
  input logic                    out_stalled,
  input logic                    units_busy,

  // Contexts, power and events
  output ctx_array_t  ctx_state,
  output logic        back_needed,
  output logic        est_needed,
  output seq_events_t events,

  // Status records
  output logic    m_axis_status_tvalid,
  input  logic    m_axis_status_tready,
  output status_t m_axis_status_tdata
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  localparam int unsigned DEPTH = CFG.status_depth;
  localparam int unsigned DEPTH_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = NSYM_W + 1;
  localparam int unsigned SUM_W = 16 + NSYM_W;
  localparam int unsigned TIMEOUT_W = $bits(static_set.timeout);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [DEPTH_W:0] fill_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [TIMEOUT_W-1:0] timer_t;

  localparam ptr_t LAST_SLOT = ptr_t'(DEPTH - 1);

  // One per confirmation, in confirmation order. An immediate token carries a
  // dropped or disabled record, the others wait for their context.
  typedef struct packed {
    logic                      immediate;
    outcome_e                  outcome;
    ctx_t                      ctx;
    logic [TAG_W-1:0]          tag;
    logic signed [PHASE_W-1:0] cfo;
    logic [TIME_W-1:0]         timing;
    logic [GAIN_W-1:0]         gain;
  } token_t;

  typedef enum logic [1:0] {
    RECORD_IDLE,
    RECORD_MEAN,
    RECORD_PUSH
  } record_state_e;

  // ---------------------------------------------------------------------------
  // Packet clock
  // ---------------------------------------------------------------------------
  // Contexts, tokens, records, the mean and the status FIFO run on clk_packet,
  // which stops while no detection, back-end report, context, token, record
  // or queued status is present. Every register of that domain loads only
  // under one of these terms.
  logic packet_en;
  logic clk_packet;

  ks_clock_gate u_gate_packet (
    .clk_i (clk),
    .en_i  (packet_en),
    .test_i(test_mode),
    .clk_o (clk_packet)
  );

  // ---------------------------------------------------------------------------
  // Back-end reports
  // ---------------------------------------------------------------------------
  // The reports of the back end are registered once, all alike, so that their
  // order is kept and the header check starts from a register. The fields
  // load only with their valid, because they are read only with it.
  logic                    back_hdr_valid;
  hdr_result_t             back_hdr;
  logic                    back_hdr_ok;
  logic                    back_lost_valid;
  logic        [CTX_W-1:0] back_lost_ctx;
  logic                    back_quality_valid;
  sym_desc_t               back_quality_desc;
  quality_t                back_quality;
  logic                    back_done_valid;
  sym_desc_t               back_done_desc;
  logic                    back_done_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_hdr_valid     <= 1'b0;
      back_lost_valid    <= 1'b0;
      back_quality_valid <= 1'b0;
      back_done_valid    <= 1'b0;
    end else begin
      back_hdr_valid     <= hdr_valid;
      back_lost_valid    <= overflow_valid;
      back_quality_valid <= quality_valid;
      back_done_valid    <= sym_done_valid;
    end
  end

  logic hdr_check;

  assign hdr_check = hdr_result.crc_ok && hdr_result.nsym != '0
                  && hdr_result.nsym <= static_set.max_nsym;

  always_ff @(posedge clk_packet) begin
    if (hdr_valid) begin
      back_hdr    <= hdr_result;
      back_hdr_ok <= hdr_check;
    end
    if (overflow_valid) back_lost_ctx <= overflow_ctx;
    if (quality_valid) begin
      back_quality_desc <= quality_desc;
      back_quality      <= quality;
    end
    if (sym_done_valid) begin
      back_done_desc <= sym_done_desc;
      back_done_sent <= sym_done_sent;
    end
  end

  // The units see each context through its view, and only the progress fields
  // of the full state are read here.
  // verilog_format: off
  // verilator lint_off UNUSEDSIGNAL
  ctx_array_t context_state;
  // verilator lint_on UNUSEDSIGNAL
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  logic     [CONTEXTS-1:0]              allocate;
  logic     [CONTEXTS-1:0]              release_ctx;
  logic     [CONTEXTS-1:0]              framing_end;
  logic     [CONTEXTS-1:0]              abort_timeout;
  logic     [CONTEXTS-1:0]              abort_disabled;
  logic     [CONTEXTS-1:0]              header_pending;
  logic     [CONTEXTS-1:0]              header_passed;
  logic     [CONTEXTS-1:0]              abort_now;
  logic     [CONTEXTS-1:0]              chan_wait;
  logic     [CONTEXTS-1:0]              ended;
  logic     [CONTEXTS-1:0]              complete;
  logic     [CONTEXTS-1:0]              free_ctx;
  logic     [CONTEXTS-1:0]              active;
  outcome_e [CONTEXTS-1:0]              outcome;
  logic     [CONTEXTS-1:0][        1:0] flags;
  logic     [CONTEXTS-1:0]              est_fallback;
  logic     [CONTEXTS-1:0][ NSYM_W-1:0] delivered;
  logic     [CONTEXTS-1:0][  SUM_W-1:0] evm_sum;
  logic     [CONTEXTS-1:0][COUNT_W-1:0] quality_count;
  logic     [   TAG_W-1:0]              next_tag;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    ks_sequencer_context #(
      .INDEX(ctx_t'(c))
    ) u_context (
      .clk           (clk_packet),
      .rst_n         (rst_n),
      .allocate      (allocate[c]),
      .allocate_tag  (next_tag),
      .allocate_set  (pkt_set),
      .release_ctx   (release_ctx[c]),
      .frame_valid   (frame_valid),
      .frame_beat    (frame_beat),
      .framing_end   (framing_end[c]),
      .est_busy      (est_busy),
      .coef_valid    (coef_valid),
      .coef_wr       (coef_wr),
      .inv_valid     (inv_valid),
      .inv_wr        (inv_wr),
      .hdr_valid     (back_hdr_valid),
      .hdr_result    (back_hdr),
      .hdr_ok        (back_hdr_ok),
      .overflow_valid(back_lost_valid),
      .overflow_ctx  (back_lost_ctx),
      .quality_valid (back_quality_valid),
      .quality_desc  (back_quality_desc),
      .quality       (back_quality),
      .sym_done_valid(back_done_valid),
      .sym_done_desc (back_done_desc),
      .sym_done_sent (back_done_sent),
      .abort_timeout (abort_timeout[c]),
      .abort_disabled(abort_disabled[c]),
      .state         (context_state[c]),
      .view          (ctx_state[c]),
      .header_pending(header_pending[c]),
      .header_passed (header_passed[c]),
      .abort_now     (abort_now[c]),
      .chan_wait     (chan_wait[c]),
      .ended         (ended[c]),
      .complete      (complete[c]),
      .free          (free_ctx[c]),
      .outcome       (outcome[c]),
      .flags         (flags[c]),
      .est_fallback  (est_fallback[c]),
      .delivered     (delivered[c]),
      .evm_sum       (evm_sum[c]),
      .quality_count (quality_count[c])
    );

    assign active[c] = context_state[c].active;
  end

  // ---------------------------------------------------------------------------
  // Detection
  // ---------------------------------------------------------------------------
  depth_t record_count;
  depth_t token_count;
  logic   can_reserve;
  logic   free_any;
  ctx_t   free_index;
  logic   est_idle;
  logic   owner_valid;
  ctx_t   owner;
  logic   replaced_valid;
  ctx_t   replaced_ctx;
  logic   owner_done_now;
  logic   passed_framing;
  logic   allocate_now;
  logic   confirm;
  logic   missed;
  logic   inside_extent;

  assign can_reserve = fill_t'(record_count) + fill_t'(token_count) < fill_t'(DEPTH);

  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (!active[c]) begin
        free_any   = 1'b1;
        free_index = ctx_t'(c);
      end
    end
  end

  // The estimator takes one packet at a time, and a packet whose header has
  // passed is framed to its end.
  assign est_idle = !est_busy && chan_wait == '0;
  assign passed_framing = owner_valid && !owner_done_now && context_state[owner].hdr_ok
                       && !context_state[owner].aborted;

  assign confirm = det_valid && !inside_extent && can_reserve;
  assign missed = det_valid && !inside_extent && !can_reserve;
  assign allocate_now = confirm && rx_enable && free_any && est_idle && !passed_framing
                     && !replaced_valid;

  always_comb begin
    allocate = '0;
    allocate[free_index] = allocate_now;
  end

  always_ff @(posedge clk_packet or negedge rst_n) begin
    if (!rst_n) next_tag <= '0;
    else if (confirm) next_tag <= next_tag + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Token queue
  // ---------------------------------------------------------------------------
  token_t tokens[DEPTH];
  token_t token_in;
  token_t head;
  logic head_valid;
  ptr_t token_write;
  ptr_t token_read;
  logic record_push;

  always_comb begin
    token_in.immediate = !allocate_now;
    token_in.outcome   = rx_enable ? OUT_DROPPED : OUT_DISABLED;
    token_in.ctx       = free_index;
    token_in.tag       = next_tag;
    token_in.cfo       = det.cfo;
    token_in.timing    = det.start;
    token_in.gain      = gain;
  end

  always_ff @(posedge clk_packet or negedge rst_n) begin
    if (!rst_n) begin
      token_write <= '0;
      token_read  <= '0;
      token_count <= '0;
    end else begin
      if (confirm) token_write <= token_write == LAST_SLOT ? '0 : token_write + 1'b1;
      if (record_push) token_read <= token_read == LAST_SLOT ? '0 : token_read + 1'b1;
      token_count <= token_count + depth_t'(confirm) - depth_t'(record_push);
    end
  end

  always_ff @(posedge clk_packet) begin
    if (confirm) tokens[token_write] <= token_in;
  end

  assign head       = tokens[token_read];
  assign head_valid = token_count != '0;

  // ---------------------------------------------------------------------------
  // Framer control
  // ---------------------------------------------------------------------------
  // A start goes out two cycles after its detection, so that a stop of the
  // packet it replaces reaches the framer first. A stop asked for while a
  // start is on its way waits one cycle, so that the two never share a cycle.
  logic      start_pending;
  logic      start_sent;
  logic      owner_live;
  logic      owner_stopped;
  logic      owner_stop_seen;
  logic      stop_owed;
  logic      stop_for_owner;
  logic      replaced_done_now;
  logic      replacing;
  logic      stop_request;
  logic      stop_out;
  logic      nsym_out;
  ctx_t      start_ctx;
  sync_det_t start_det;
  logic      start_two_fp;

  assign start_sent = frame_start;

  assign owner_done_now = owner_valid && !start_pending && !start_sent && !framing
                       && (owner_live || owner_stop_seen);
  assign replaced_done_now = replaced_valid
                          && (!framing || (frame_valid && frame_beat.desc.ctx != replaced_ctx));
  assign replacing = allocate_now && owner_valid && !owner_done_now;

  assign stop_request = owner_valid && !owner_done_now && !owner_stopped
                     && ((power_step && header_pending[owner]) || abort_now[owner] || !rx_enable
                         || replacing);

  assign stop_out = (stop_request || stop_owed) && !start_pending;
  assign nsym_out = owner_valid && !owner_done_now && !owner_stopped && header_passed[owner];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid      <= 1'b0;
      owner            <= '0;
      owner_live       <= 1'b0;
      owner_stopped    <= 1'b0;
      owner_stop_seen  <= 1'b0;
      replaced_valid   <= 1'b0;
      replaced_ctx     <= '0;
      start_pending    <= 1'b0;
      stop_owed        <= 1'b0;
      stop_for_owner   <= 1'b0;
      frame_start      <= 1'b0;
      frame_stop       <= 1'b0;
      frame_nsym_valid <= 1'b0;
    end else begin
      start_pending    <= allocate_now;
      frame_start      <= start_pending;
      frame_stop       <= stop_out;
      stop_owed        <= (stop_request || stop_owed) && start_pending;
      stop_for_owner   <= stop_out && !replacing;
      frame_nsym_valid <= nsym_out;

      // Packet being framed
      if (allocate_now) begin
        owner_valid     <= 1'b1;
        owner           <= free_index;
        owner_live      <= 1'b0;
        owner_stopped   <= 1'b0;
        owner_stop_seen <= 1'b0;
      end else if (owner_done_now) begin
        owner_valid <= 1'b0;
      end else begin
        if ((framing && !replaced_valid && !start_pending && !start_sent)
            || (frame_valid && frame_beat.desc.ctx == owner)) begin
          owner_live <= 1'b1;
        end
        if (stop_request) owner_stopped <= 1'b1;
        if (frame_stop && stop_for_owner) owner_stop_seen <= 1'b1;
      end

      // Packet being replaced, which finishes its current symbol
      if (replacing) begin
        replaced_valid <= 1'b1;
        replaced_ctx   <= owner;
      end else if (replaced_done_now) begin
        replaced_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_packet or negedge rst_n) begin
    if (!rst_n) begin
      start_ctx    <= '0;
      start_det    <= '0;
      start_two_fp <= 1'b0;
      frame_nsym   <= '0;
    end else begin
      if (allocate_now) begin
        start_ctx    <= free_index;
        start_det    <= det;
        start_two_fp <= pkt_set.two_fp;
      end
      if (nsym_out) frame_nsym <= back_hdr.nsym;
    end
  end

  assign frame_ctx    = start_ctx;
  assign frame_det    = start_det;
  assign frame_two_fp = start_two_fp;

  always_comb begin
    framing_end = '0;
    if (owner_done_now) framing_end[owner] = 1'b1;
    if (replaced_done_now) framing_end[replaced_ctx] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Extent of the packet being framed
  // ---------------------------------------------------------------------------
  // Once a header has passed, the packet ends with the body of its last data
  // symbol. A detection that starts before that end is a trigger on the
  // packet's own data, so it is taken as a false alarm. The end is ready three
  // cycles after the header result, and a detection before then is dropped.
  localparam int unsigned SYMBOLS_W = NSYM_W + 1;
  localparam int unsigned SPAN_W = 18;
  // Covers the longest packet either side of its end
  localparam int unsigned GAP_W = SPAN_W + 2;

  logic [          3:0] prefix_shift;
  logic [SYMBOLS_W-1:0] extent_symbols;
  logic [   SPAN_W-1:0] extent_span;
  logic [    GAP_W-1:0] extent_end;
  logic [          2:0] extent_known;
  logic [    GAP_W-1:0] extent_gap;

  assign prefix_shift = static_set.log2n - (static_set.cp_quarter ? 4'd2 : 4'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) extent_known <= '0;
    else extent_known <= {extent_known[1:0], 1'b1} & {3{passed_framing}};
  end

  // The end is read only after three cycles of passed_framing, so it is
  // computed only while a packet is owned.
  always_ff @(posedge clk_packet) begin
    if (owner_valid) begin
      extent_symbols <= SYMBOLS_W'(context_state[owner].nsym)
                      + (context_state[owner].set.two_fp ? SYMBOLS_W'(2) : SYMBOLS_W'(1));
      extent_span    <= (SPAN_W'(extent_symbols) << static_set.log2n)
                      + (SPAN_W'(extent_symbols) << prefix_shift)
                      + (SPAN_W'(1) << static_set.log2n);
      extent_end <= start_det.start[GAP_W-1:0] + GAP_W'(extent_span);
    end
  end

  assign extent_gap = det.start[GAP_W-1:0] - extent_end;
  assign inside_extent = det_valid && passed_framing && extent_known[2] && extent_gap[GAP_W-1];

  // ---------------------------------------------------------------------------
  // Timeout and disable
  // ---------------------------------------------------------------------------
  logic   [CONTEXTS-1:0] eligible;
  ctx_t                  oldest;
  ctx_t                  timeout_target;
  logic                  progress;
  logic                  counting;
  logic                  timeout_fire;
  timer_t                timer;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      eligible[c] = active[c] && !complete[c] && !context_state[c].aborted && !ended[c];
    end
  end

  assign progress = frame_valid | sym_done_valid | hdr_valid | quality_valid | coef_valid
                  | inv_valid | overflow_valid;
  // The timer counts down from the setting, so that the setting only loads it.
  // A zero setting never fires.
  assign counting = eligible != '0 && (out_stalled || !progress);
  assign timeout_fire = counting && timer == timer_t'(1);
  assign timeout_target = eligible[oldest] ? oldest : ~oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timer <= '0;
    else if (!counting || timeout_fire) timer <= static_set.timeout;
    else if (timer != '0) timer <= timer - 1'b1;
  end

  // The oldest active context owns the output port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest <= '0;
    end else if (allocate_now && active == '0) begin
      oldest <= free_index;
    end else if (free_ctx[oldest]) begin
      oldest <= ~oldest;
    end
  end

  always_comb begin
    abort_timeout = '0;
    abort_timeout[timeout_target] = timeout_fire;
  end

  assign abort_disabled = {CONTEXTS{!rx_enable}};

  // ---------------------------------------------------------------------------
  // Status records
  // ---------------------------------------------------------------------------
  record_state_e        record_state;
  status_t              record;
  logic                 fifo_ready;
  logic                 mean_start;
  logic                 mean_busy;
  logic                 mean_valid;
  logic          [15:0] snr_mean;
  logic          [15:0] evm_mean;
  status_t              context_record;

  assign mean_start = record_state == RECORD_IDLE && head_valid && !head.immediate
                   && complete[head.ctx];

  ks_sequencer_mean #(
    .SUM_W  (SUM_W),
    .COUNT_W(COUNT_W)
  ) u_mean (
    .clk      (clk_packet),
    .rst_n    (rst_n),
    .in_valid (mean_start),
    .in_evm   (evm_sum[head.ctx]),
    .in_count (quality_count[head.ctx]),
    .busy     (mean_busy),
    .out_valid(mean_valid),
    .out_snr  (snr_mean),
    .out_evm  (evm_mean)
  );

  always_comb begin
    context_record              = '0;
    context_record.tag          = head.tag;
    context_record.outcome      = outcome[head.ctx];
    context_record.flags        = flags[head.ctx];
    context_record.est_fallback = est_fallback[head.ctx];
    context_record.nsym         = ctx_state[head.ctx].hdr_ok ? ctx_state[head.ctx].nsym : '0;
    context_record.delivered    = delivered[head.ctx];
    context_record.cfo          = head.cfo;
    context_record.timing       = head.timing;
    context_record.gain         = head.gain;
    context_record.snr          = snr_mean;
    context_record.evm          = evm_mean;
  end

  always_ff @(posedge clk_packet or negedge rst_n) begin
    if (!rst_n) begin
      record_state <= RECORD_IDLE;
      record       <= '0;
    end else begin
      case (record_state)
        RECORD_IDLE: begin
          if (head_valid && head.immediate) begin
            record         <= '0;
            record.tag     <= head.tag;
            record.outcome <= head.outcome;
            record.cfo     <= head.cfo;
            record.timing  <= head.timing;
            record.gain    <= head.gain;
            record_state   <= RECORD_PUSH;
          end else if (mean_start) begin
            record_state <= RECORD_MEAN;
          end
        end
        RECORD_MEAN: begin
          if (mean_valid) begin
            record       <= context_record;
            record_state <= RECORD_PUSH;
          end
        end
        default: begin
          if (fifo_ready) record_state <= RECORD_IDLE;
        end
      endcase
    end
  end

  assign record_push = record_state == RECORD_PUSH && fifo_ready;

  always_comb begin
    release_ctx = '0;
    release_ctx[head.ctx] = record_push && !head.immediate;
  end

  ks_fifo #(
    .T    (status_t),
    .DEPTH(DEPTH)
  ) u_status_fifo (
    .clk      (clk_packet),
    .rst_n    (rst_n),
    .in_valid (record_state == RECORD_PUSH),
    .in_ready (fifo_ready),
    .in_data  (record),
    .out_valid(m_axis_status_tvalid),
    .out_ready(m_axis_status_tready),
    .out_data (m_axis_status_tdata),
    .count    (record_count)
  );

  // ---------------------------------------------------------------------------
  // Packet clock enable
  // ---------------------------------------------------------------------------
  assign packet_en = det_valid || hdr_valid || overflow_valid || quality_valid || sym_done_valid
                  || active != '0 || owner_valid || head_valid || record_state != RECORD_IDLE
                  || m_axis_status_tvalid;

  // ---------------------------------------------------------------------------
  // Events, lock and power
  // ---------------------------------------------------------------------------
  // The reset values are those of the idle state, because the register block
  // samples these outputs in the setup phase of a transfer that can open
  // before the first edge out of reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events      <= '0;
      locked      <= 1'b0;
      back_needed <= 1'b0;
      est_needed  <= 1'b0;
      rx_idle     <= 1'b1;
    end else begin
      events.record       <= record_push;
      events.header_error <= record_push && record.outcome == OUT_HEADER_ERROR;
      events.overflow     <= record_push && record.outcome == OUT_OVERFLOW;
      events.timeout      <= record_push && record.outcome == OUT_TIMEOUT;
      events.truncated    <= record_push && record.outcome == OUT_TRUNCATED;
      events.dropped      <= record_push && record.outcome == OUT_DROPPED;
      events.disabled     <= record_push && record.outcome == OUT_DISABLED;
      events.false_alarm  <= false_alarm || inside_extent;
      events.missed       <= missed;
      events.est_fallback <= record_push && record.est_fallback;
      events.est_failed   <= record_push && record.outcome == OUT_EST_FAILED;

      locked              <= owner_valid && !owner_stopped && header_pending[owner];
      back_needed         <= allocate_now || active != '0 || framing || units_busy;
      est_needed          <= allocate_now || chan_wait != '0 || est_busy;
      rx_idle             <= !allocate_now && active == '0 && !framing && !units_busy && !est_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_two_contexts : assert property (@(posedge clk) disable iff (!rst_n)
    CONTEXTS == 2 && CFG.contexts == CONTEXTS);

  a_entries_bound : assert property (@(posedge clk) disable iff (!rst_n)
    fill_t'(record_count) + fill_t'(token_count) <= fill_t'(DEPTH));

  a_reserved_entry_free : assert property (@(posedge clk) disable iff (!rst_n)
    record_state == RECORD_PUSH |-> fifo_ready);

  a_record_after_completion : assert property (@(posedge clk) disable iff (!rst_n)
    record_push && !head.immediate |-> complete[head.ctx]);

  a_token_context_active : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !head.immediate |-> active[head.ctx]);

  a_no_double_allocation : assert property (@(posedge clk) disable iff (!rst_n)
    allocate_now |-> !active[free_index]);

  a_one_replaced_packet : assert property (@(posedge clk) disable iff (!rst_n)
    allocate_now |-> !replaced_valid);

  a_start_stop_apart : assert property (@(posedge clk) disable iff (!rst_n)
    !(frame_start && frame_stop));

  a_owner_active : assert property (@(posedge clk) disable iff (!rst_n)
    owner_valid |-> active[owner]);

  a_replaced_active : assert property (@(posedge clk) disable iff (!rst_n)
    replaced_valid |-> active[replaced_ctx] && (!owner_valid || owner != replaced_ctx));

  a_mean_idle : assert property (@(posedge clk) disable iff (!rst_n)
    mean_start |-> !mean_busy);

  a_status_hold : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_status_tvalid && !m_axis_status_tready
      |=> m_axis_status_tvalid && $stable(m_axis_status_tdata));

  a_timer_range : assert property (@(posedge clk) disable iff (!rst_n)
    $stable(static_set.timeout) |-> timer <= static_set.timeout);

  a_alarm_or_detection : assert property (@(posedge clk) disable iff (!rst_n)
    !(det_valid && false_alarm));

  a_inside_not_confirmed : assert property (@(posedge clk) disable iff (!rst_n)
    inside_extent |-> !confirm && !missed);

  a_pulses : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({det_valid, frame_valid, hdr_valid, sym_done_valid, overflow_valid}));

  // The packet clock may stop only where no register of its domain would load.
  // Case equality keeps registers that were never written comparable.
  a_packet_stopped : assert property (@(posedge clk) disable iff (!rst_n)
    !packet_en |=> {back_hdr, back_hdr_ok, back_lost_ctx, back_quality_desc, back_quality,
                    back_done_desc, back_done_sent, next_tag, token_write, token_read, token_count,
                    record_state, record, start_ctx, start_det, start_two_fp, frame_nsym,
                    extent_symbols, extent_span, extent_end, u_status_fifo.write_ptr,
                    u_status_fifo.read_ptr, u_status_fifo.fill, u_status_fifo.ready_q}
               === $past({back_hdr, back_hdr_ok, back_lost_ctx, back_quality_desc, back_quality,
                          back_done_desc, back_done_sent, next_tag, token_write, token_read,
                          token_count, record_state, record, start_ctx, start_det, start_two_fp,
                          frame_nsym, extent_symbols, extent_span, extent_end,
                          u_status_fifo.write_ptr, u_status_fifo.read_ptr, u_status_fifo.fill,
                          u_status_fifo.ready_q}));

  a_contexts_in_packet : assert property (@(posedge clk) disable iff (!rst_n)
    allocate != '0 || active != '0 |-> packet_en);

  a_mean_in_packet : assert property (@(posedge clk) disable iff (!rst_n)
    mean_start || mean_busy |-> packet_en);
  // verilog_format: on

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Proof form of the stopped packet clock
  // ---------------------------------------------------------------------------
  // The proof exposes these flags, since it reads no concurrent assertion of
  // the unit. The token slots and the status FIFO are checked by the proof
  // harness itself.
  // verilog_format: off
  logic packet_hold_ok;
  logic packet_cover_ok;
  logic hold_history_q;
  logic packet_en_q;
  logic [$bits({back_hdr, back_hdr_ok, back_lost_ctx, back_quality_desc, back_quality,
                back_done_desc, back_done_sent, next_tag, token_write, token_read, token_count,
                record_state, record, start_ctx, start_det, start_two_fp, frame_nsym,
                extent_symbols, extent_span, extent_end})-1:0] packet_now, packet_q;

  assign packet_now = {back_hdr, back_hdr_ok, back_lost_ctx, back_quality_desc, back_quality,
                       back_done_desc, back_done_sent, next_tag, token_write, token_read,
                       token_count, record_state, record, start_ctx, start_det, start_two_fp,
                       frame_nsym, extent_symbols, extent_span, extent_end};
  // verilog_format: on

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_history_q <= 1'b0;
      packet_en_q    <= 1'b1;
    end else begin
      hold_history_q <= 1'b1;
      packet_en_q    <= packet_en;
    end
  end

  always_ff @(posedge clk) packet_q <= packet_now;

  assign packet_hold_ok = !hold_history_q || packet_en_q || packet_now == packet_q;
  assign packet_cover_ok = packet_en || (allocate == '0 && active == '0 && !mean_start && !mean_busy);
`endif

`ifndef SYNTHESIS
  // Each slot is compared with a copy taken at the edge before. Verilator
  // took $past of a signal in this loop from the loop's first slot, so the
  // copies are explicit.
  for (genvar i = 0; i < DEPTH; i++) begin : g_slot_stopped
    token_t  token_slot;
    status_t status_slot;
    token_t  token_before;
    status_t status_before;
    logic    stopped_before;

    assign token_slot  = tokens[i];
    assign status_slot = u_status_fifo.slots[i];

    always_ff @(posedge clk) begin
      token_before   <= token_slot;
      status_before  <= status_slot;
      stopped_before <= !packet_en;
    end

    // verilog_format: off
    a_token_stopped : assert property (@(posedge clk) disable iff (!rst_n)
      stopped_before && $past(rst_n) |-> token_slot === token_before);

    a_status_stopped : assert property (@(posedge clk) disable iff (!rst_n)
      stopped_before && $past(rst_n) |-> status_slot === status_before);
    // verilog_format: on
  end
`endif

`ifndef SYNTHESIS
  // Every confirmation is owed one record until its record is written
  int unsigned confirmations;
  int unsigned records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirmations <= 0;
      records       <= 0;
    end else begin
      confirmations <= confirmations + int'(confirm);
      records       <= records + int'(record_push);
    end
  end

  // verilog_format: off
  a_one_record_per_confirmation : assert property (@(posedge clk) disable iff (!rst_n)
    confirmations - records == int'(token_count));
  // verilog_format: on
`endif

endmodule
