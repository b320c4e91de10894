// =============================================================================
// ks_sequencer_formal.sv
// Sequencer proof harness
// =============================================================================
// The free inputs are ports of this module. The unit's internal nets that the
// checker and the invariants read are made ports of ks_sequencer by the proof
// script.
module ks_sequencer_formal
  import ks_pkg::*;
#(
  parameter int unsigned RECORD_PROMPT = 20,
  parameter int unsigned PACKET_BOUND  = 64,
  parameter int unsigned RECORD_SPAN   = 2000
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     rx_enable,
  input static_set_t              static_set,
  input pkt_set_t                 pkt_set,
  input logic        [GAIN_W-1:0] gain,
  input logic                     det_valid,
  input sync_det_t                det,
  input logic                     false_alarm,
  input logic                     power_step,
  input logic                     framing,
  input logic                     frame_valid,
  input frame_beat_t              frame_beat,
  input logic                     est_busy,
  input logic                     coef_valid,
  input coef_wr_t                 coef_wr,
  input logic                     inv_valid,
  input inv_wr_t                  inv_wr,
  input logic                     hdr_valid,
  input hdr_result_t              hdr_result,
  input logic                     overflow_valid,
  input logic        [ CTX_W-1:0] overflow_ctx,
  input logic                     quality_valid,
  input sym_desc_t                quality_desc,
  input quality_t                 quality,
  input logic                     sym_done_valid,
  input sym_desc_t                sym_done_desc,
  input logic                     sym_done_sent,
  input logic                     out_stalled,
  input logic                     units_busy,
  input logic                     m_axis_status_tready
);

  localparam cfg_t CFG = CFG_NOBUF;
  localparam int unsigned DEPTH = CFG.status_depth;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned DEPTH_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic                      immediate;
    outcome_e                  outcome;
    logic [CTX_W-1:0]          ctx;
    logic [TAG_W-1:0]          tag;
    logic signed [PHASE_W-1:0] cfo;
    logic [TIME_W-1:0]         timing;
    logic [GAIN_W-1:0]         gain;
  } token_t;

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
  ctx_array_t                 ctx_state;
  logic                       back_needed;
  logic                       est_needed;
  seq_events_t                events;
  logic                       m_axis_status_tvalid;
  status_t                    m_axis_status_tdata;

  // Nets of the unit that the checker and the invariants read
  logic                       confirm;
  logic        [CONTEXTS-1:0] allocate;
  logic        [CONTEXTS-1:0] release_ctx;
  logic        [CONTEXTS-1:0] free_ctx;
  logic                       record_valid;
  logic                       record_ready;
  logic        [ DEPTH_W-1:0] token_count;
  logic        [ DEPTH_W-1:0] record_count;
  logic        [   PTR_W-1:0] token_read;
  logic        [   PTR_W-1:0] token_write;
  token_t      [   0:DEPTH-1] tokens;
  token_t                     head;
  logic        [   TAG_W-1:0] next_tag;
  logic        [         1:0] record_state;
  logic                       mean_busy;
  logic        [CONTEXTS-1:0] complete;
  status_t                    record;
  logic        [   PTR_W-1:0] fifo_read;
  logic        [   PTR_W-1:0] fifo_write;
  status_t     [   0:DEPTH-1] fifo_slots;
  logic                       packet_en;
  logic                       packet_hold_ok;
  logic                       packet_cover_ok;
  logic                       context_0_hold_ok;
  logic                       context_1_hold_ok;
  logic        [CONTEXTS-1:0] context_recorded;
  logic                       mean_hold_ok;
  logic        [ DEPTH_W-1:0] fifo_fill;
  logic                       fifo_ready_q;

  // The unit is elaborated with its default configuration before this module
  ks_sequencer u_sequencer (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .test_mode                (1'b1),
    .rx_enable                (rx_enable),
    .rx_idle                  (rx_idle),
    .static_set               (static_set),
    .pkt_set                  (pkt_set),
    .gain                     (gain),
    .det_valid                (det_valid),
    .det                      (det),
    .false_alarm              (false_alarm),
    .power_step               (power_step),
    .locked                   (locked),
    .frame_start              (frame_start),
    .frame_ctx                (frame_ctx),
    .frame_det                (frame_det),
    .frame_two_fp             (frame_two_fp),
    .frame_stop               (frame_stop),
    .frame_nsym_valid         (frame_nsym_valid),
    .frame_nsym               (frame_nsym),
    .framing                  (framing),
    .frame_valid              (frame_valid),
    .frame_beat               (frame_beat),
    .est_busy                 (est_busy),
    .coef_valid               (coef_valid),
    .coef_wr                  (coef_wr),
    .inv_valid                (inv_valid),
    .inv_wr                   (inv_wr),
    .hdr_valid                (hdr_valid),
    .hdr_result               (hdr_result),
    .overflow_valid           (overflow_valid),
    .overflow_ctx             (overflow_ctx),
    .quality_valid            (quality_valid),
    .quality_desc             (quality_desc),
    .quality                  (quality),
    .sym_done_valid           (sym_done_valid),
    .sym_done_desc            (sym_done_desc),
    .sym_done_sent            (sym_done_sent),
    .out_stalled              (out_stalled),
    .units_busy               (units_busy),
    .ctx_state                (ctx_state),
    .back_needed              (back_needed),
    .est_needed               (est_needed),
    .events                   (events),
    .m_axis_status_tvalid     (m_axis_status_tvalid),
    .m_axis_status_tready     (m_axis_status_tready),
    .m_axis_status_tdata      (m_axis_status_tdata),
    .confirm                  (confirm),
    .allocate                 (allocate),
    .release_ctx              (release_ctx),
    .free_ctx                 (free_ctx),
    .\u_status_fifo.in_valid  (record_valid),
    .fifo_ready               (record_ready),
    .token_count              (token_count),
    .record_count             (record_count),
    .token_read               (token_read),
    .token_write              (token_write),
    .tokens                   (tokens),
    .head                     (head),
    .next_tag                 (next_tag),
    .record_state             (record_state),
    .mean_busy                (mean_busy),
    .complete                 (complete),
    .record                   (record),
    .\u_status_fifo.read_ptr  (fifo_read),
    .\u_status_fifo.write_ptr (fifo_write),
    .\u_status_fifo.slots     (fifo_slots),
    .packet_en                (packet_en),
    .packet_hold_ok           (packet_hold_ok),
    .packet_cover_ok          (packet_cover_ok),
    .\g_ctx[0].u_context.hold_ok (context_0_hold_ok),
    .\g_ctx[1].u_context.hold_ok (context_1_hold_ok),
    .\g_ctx[0].u_context.recorded_q (context_recorded[0]),
    .\g_ctx[1].u_context.recorded_q (context_recorded[1]),
    .\u_mean.hold_ok          (mean_hold_ok),
    .\u_status_fifo.fill      (fifo_fill),
    .\u_status_fifo.ready_q   (fifo_ready_q)
  );

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  logic head_ready;

  assign head_ready = token_count != '0 && (head.immediate || complete[head.ctx]);

  ks_sequencer_props #(
    .DEPTH        (DEPTH),
    .RECORD_PROMPT(RECORD_PROMPT),
    .PACKET_BOUND (PACKET_BOUND),
    .RECORD_SPAN  (RECORD_SPAN)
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
    .head_ready          (head_ready),
    .record_valid        (record_valid),
    .record_ready        (record_ready)
  );

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  e_reset_first : assume property (@(posedge clk) started || !rst_n);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // Records owed sit as tokens or in the status FIFO, with consecutive tags
  // from the checker's next one.
  localparam logic [1:0] RECORD_IDLE = 2'd0;
  localparam logic [1:0] RECORD_MEAN = 2'd1;
  localparam logic [1:0] RECORD_PUSH = 2'd2;

  logic [TAG_W-1:0] out_tag;
  int               owed;
  int               fill;
  int               tokens_held;
  logic             queue_state;
  logic             tag_state;

  assign out_tag = u_props.next_tag;
  assign owed = int'(u_props.owed);
  assign fill = int'(record_count);
  assign tokens_held = int'(token_count);

  assign queue_state = owed == fill + tokens_held && fill + tokens_held <= DEPTH &&
    fifo_write == PTR_W'(int'(fifo_read) + fill) &&
    token_write == PTR_W'(int'(token_read) + tokens_held) &&
    record_ready == (fill != DEPTH) && head == tokens[token_read] &&
    record_state <= RECORD_PUSH && (record_state == RECORD_IDLE || tokens_held != 0) &&
    (record_state == RECORD_MEAN) == mean_busy &&
    (record_state != RECORD_PUSH || record.tag == head.tag) &&
    (record_state == RECORD_IDLE || head.immediate || complete[head.ctx]) &&
    next_tag == TAG_W'(int'(out_tag) + owed);

  always_comb begin
    tag_state = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < fill && fifo_slots[fifo_read+PTR_W'(i)].tag != out_tag + TAG_W'(i)) begin
        tag_state = 1'b0;
      end
      if (i < tokens_held && tokens[token_read+PTR_W'(i)].tag != out_tag + TAG_W'(fill + i)) begin
        tag_state = 1'b0;
      end
    end
  end

  // Each active context whose record is not yet written has exactly one token
  // waiting for it, and every other token is immediate
  logic context_state;

  always_comb begin
    int waiting[CONTEXTS];
    for (int c = 0; c < CONTEXTS; c++) waiting[c] = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < tokens_held && !tokens[token_read+PTR_W'(i)].immediate) begin
        waiting[tokens[token_read+PTR_W'(i)].ctx] += 1;
      end
    end
    context_state = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (waiting[c] != int'(ctx_state[c].active && !u_props.recorded[c])) context_state = 1'b0;
      if (complete[c] && !ctx_state[c].active) context_state = 1'b0;
      if (context_recorded[c] != u_props.recorded[c]) context_state = 1'b0;
      if (context_recorded[c] && !(ctx_state[c].active && complete[c])) context_state = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stopped packet clock
  // ---------------------------------------------------------------------------
  // The proof runs the unit with its gate open, so every register loads on
  // every clock. No register of the packet domain may change in a cycle after
  // packet_en was low, which makes the gated unit equal to this one. The
  // unit's own flags cover its other registers.
  logic   history_q;
  logic   packet_en_q;
  token_t [0:DEPTH-1] tokens_q;
  status_t [0:DEPTH-1] fifo_slots_q;
  logic [PTR_W-1:0] fifo_read_q;
  logic [PTR_W-1:0] fifo_write_q;
  logic [DEPTH_W-1:0] fifo_fill_q;
  logic fifo_ready_q_q;
  logic stopped_ok;

  always_ff @(posedge clk) begin
    history_q      <= rst_n;
    packet_en_q    <= packet_en;
    tokens_q       <= tokens;
    fifo_slots_q   <= fifo_slots;
    fifo_read_q    <= fifo_read;
    fifo_write_q   <= fifo_write;
    fifo_fill_q    <= fifo_fill;
    fifo_ready_q_q <= fifo_ready_q;
  end

  assign stopped_ok = packet_hold_ok && packet_cover_ok && context_0_hold_ok && context_1_hold_ok
    && mean_hold_ok && (!history_q || packet_en_q
                        || (tokens == tokens_q && fifo_slots == fifo_slots_q
                            && fifo_read == fifo_read_q && fifo_write == fifo_write_q
                            && fifo_fill == fifo_fill_q && fifo_ready_q == fifo_ready_q_q));

  // ---------------------------------------------------------------------------
  // Record span
  // ---------------------------------------------------------------------------
  // The checker's waiting ages follow the token queue, oldest first. A token
  // whose packet is still running is as old as its packet, so once a token is
  // PACKET_BOUND cycles old every token ahead of it is ready. From then on its
  // age, plus one prompt bound for every token ahead and one for itself, less
  // the head's prompt count, stays within RECORD_SPAN.
  logic span_state;

  always_comb begin
    span_state = int'(u_props.pending) == tokens_held;
    for (int i = 0; i < DEPTH; i++) begin
      token_t token;
      int     age;
      token = tokens[token_read+PTR_W'(i)];
      age   = int'(u_props.wait_age[i]);
      if (i < tokens_held) begin
        if (!token.immediate && !complete[token.ctx]
            && age != int'(u_props.packet_age[token.ctx])) begin
          span_state = 1'b0;
        end
        if (i + 1 < tokens_held && age < int'(u_props.wait_age[i+1])) span_state = 1'b0;
        if (age >= PACKET_BOUND && !(head_ready && age + RECORD_PROMPT * (i + 1)
                                     - int'(u_props.prompt) <= RECORD_SPAN)) begin
          span_state = 1'b0;
        end
      end
    end
  end

  // verilog_format: off
  i_packet_stopped : assert property (@(posedge clk) !rst_n || stopped_ok);
  i_contexts : assert property (@(posedge clk) !rst_n || context_state);
  i_queue : assert property (@(posedge clk) !rst_n || queue_state);
  i_tags : assert property (@(posedge clk) !rst_n || tag_state);
  i_span : assert property (@(posedge clk) !rst_n || span_state);
  // verilog_format: on

endmodule
