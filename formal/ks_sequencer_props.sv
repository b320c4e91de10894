// =============================================================================
// ks_sequencer_props.sv
// Status records and context ownership in the sequencer
// =============================================================================
// Each property is written twice. The proofs read the FORMAL form, a clocked
// assertion of one expression over the checker's own history registers. The
// simulator reads the concurrent form.
module ks_sequencer_props
  import ks_pkg::*;
#(
  parameter int unsigned DEPTH         = 4,
  parameter int unsigned RECORD_PROMPT = 20,
  parameter int unsigned PACKET_BOUND  = 64,
  parameter int unsigned RECORD_SPAN   = 2000
) (
  input logic                      clk,
  input logic                      rst_n,
  input ctx_array_t                ctx_state,
  input logic                      m_axis_status_tvalid,
  input logic                      m_axis_status_tready,
  input status_t                   m_axis_status_tdata,
  input logic                      confirm,
  input logic       [CONTEXTS-1:0] allocate,
  input logic       [CONTEXTS-1:0] release_ctx,
  input logic       [CONTEXTS-1:0] free_ctx,
  input logic       [CONTEXTS-1:0] complete,
  input logic                      head_ready,
  input logic                      record_valid,
  input logic                      record_ready
);

  localparam int unsigned OWED_W = $clog2(DEPTH + 2);
  localparam int unsigned AGE_W = $clog2(PACKET_BOUND + 2);
  localparam int unsigned PROMPT_W = $clog2(RECORD_PROMPT + 2);
  localparam int unsigned SPAN_W = $clog2(RECORD_SPAN + 2);

  logic status_take;

  assign status_take = m_axis_status_tvalid && m_axis_status_tready;

  // ---------------------------------------------------------------------------
  // Records owed
  // ---------------------------------------------------------------------------
  // Every confirmation is owed one record. Records leave in confirmation
  // order, so the tag of the next one is known.
  logic [OWED_W-1:0] owed;
  logic [ TAG_W-1:0] next_tag;
  logic              record_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed     <= '0;
      next_tag <= '0;
    end else begin
      owed <= owed + OWED_W'(confirm) - OWED_W'(status_take);
      if (status_take) next_tag <= next_tag + 1'b1;
    end
  end

  assign record_expected = owed != '0 && m_axis_status_tdata.tag == next_tag;

  // ---------------------------------------------------------------------------
  // Context ownership
  // ---------------------------------------------------------------------------
  // A context is owned from its allocation until it is freed, which is when
  // its record is written or, for a packet whose symbols past nsym are still
  // draining, later. Release names the context of a written record.
  logic [CONTEXTS-1:0] owned;
  logic [CONTEXTS-1:0] recorded;
  logic                allocate_free;
  logic                allocate_one;
  logic                owners_match;
  logic                free_after_record;

  assign allocate_one = (allocate & (allocate - 1'b1)) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned    <= '0;
      recorded <= '0;
    end else begin
      owned    <= (owned | allocate) & ~free_ctx;
      recorded <= (recorded | release_ctx) & ~free_ctx;
    end
  end

  always_comb begin
    allocate_free     = 1'b1;
    owners_match      = 1'b1;
    free_after_record = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (allocate[c] && owned[c]) allocate_free = 1'b0;
      if (ctx_state[c].active != owned[c]) owners_match = 1'b0;
      if (free_ctx[c] && !recorded[c] && !release_ctx[c]) free_after_record = 1'b0;
      if (release_ctx[c] && recorded[c]) free_after_record = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Status hold
  // ---------------------------------------------------------------------------
  logic    status_stalled;
  status_t status_last;
  logic    status_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_stalled <= 1'b0;
    else status_stalled <= m_axis_status_tvalid && !m_axis_status_tready;
  end

  always_ff @(posedge clk) status_last <= m_axis_status_tdata;

  assign status_held = m_axis_status_tvalid && m_axis_status_tdata == status_last;

  // ---------------------------------------------------------------------------
  // Record latency
  // ---------------------------------------------------------------------------
  // The oldest token is ready when it is immediate or its packet is complete.
  // Its record must then enter the status FIFO within RECORD_PROMPT cycles.
  logic [PROMPT_W-1:0] prompt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prompt <= '0;
    else if (!head_ready || (record_valid && record_ready)) prompt <= '0;
    else prompt <= prompt + 1'b1;
  end

  // A packet counts its cycles from allocation until it is complete
  logic [CONTEXTS-1:0][AGE_W-1:0] packet_age;
  logic                           packets_prompt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_age <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!ctx_state[c].active || complete[c]) packet_age[c] <= '0;
        else packet_age[c] <= packet_age[c] + 1'b1;
      end
    end
  end

  always_comb begin
    packets_prompt = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (packet_age[c] >= AGE_W'(PACKET_BOUND)) packets_prompt = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Record span
  // ---------------------------------------------------------------------------
  // Records enter the FIFO in confirmation order, so the oldest confirmation
  // still without a record is the one to time. The ages saturate.
  logic                         record_push;
  logic [           OWED_W-1:0] pending;
  logic [DEPTH-1:0][SPAN_W-1:0] wait_age;
  logic                         span_ok;

  assign record_push = record_valid && record_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending  <= '0;
      wait_age <= '0;
    end else begin
      pending <= pending + OWED_W'(confirm) - OWED_W'(record_push);
      for (int i = 0; i < DEPTH; i++) begin
        logic [SPAN_W-1:0] age;
        age = record_push ? (i + 1 < DEPTH ? wait_age[i+1] : '0) : wait_age[i];
        if (age != '1) age = age + 1'b1;
        if (confirm && OWED_W'(i) == pending - OWED_W'(record_push)) age = '0;
        wait_age[i] <= age;
      end
    end
  end

  assign span_ok = pending == '0 || wait_age[0] < SPAN_W'(RECORD_SPAN);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifdef FORMAL
  p_record_order : assert property (@(posedge clk)
    !(rst_n && m_axis_status_tvalid && !record_expected));
  p_owed_bound : assert property (@(posedge clk) !rst_n || owed <= OWED_W'(DEPTH));
  p_fifo_room : assert property (@(posedge clk) !(rst_n && record_valid && !record_ready));
  p_status_hold : assert property (@(posedge clk) !(rst_n && status_stalled && !status_held));
  p_allocate_free : assert property (@(posedge clk) !rst_n || allocate_free);
  p_allocate_one : assert property (@(posedge clk) !rst_n || allocate_one);
  p_allocate_confirmed : assert property (@(posedge clk) !(rst_n && allocate != '0 && !confirm));
  p_release_recorded : assert property (@(posedge clk)
    !(rst_n && release_ctx != '0 && !(record_valid && record_ready)));
  p_context_owner : assert property (@(posedge clk) !rst_n || owners_match);
  p_free_recorded : assert property (@(posedge clk) !rst_n || free_after_record);
  p_record_prompt : assert property (@(posedge clk) !rst_n || prompt < PROMPT_W'(RECORD_PROMPT));
  p_packet_bound : assert property (@(posedge clk) !rst_n || packets_prompt);
  p_record_span : assert property (@(posedge clk) !rst_n || span_ok);
`else
  p_record_order : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_status_tvalid |-> record_expected);
  p_owed_bound : assert property (@(posedge clk) disable iff (!rst_n)
    owed <= OWED_W'(DEPTH));
  p_fifo_room : assert property (@(posedge clk) disable iff (!rst_n)
    record_valid |-> record_ready);
  p_status_hold : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_status_tvalid && !m_axis_status_tready |=> m_axis_status_tvalid &&
      $stable(m_axis_status_tdata));
  p_allocate_free : assert property (@(posedge clk) disable iff (!rst_n)
    allocate_free);
  p_allocate_one : assert property (@(posedge clk) disable iff (!rst_n)
    allocate_one);
  p_allocate_confirmed : assert property (@(posedge clk) disable iff (!rst_n)
    allocate != '0 |-> confirm);
  p_release_recorded : assert property (@(posedge clk) disable iff (!rst_n)
    release_ctx != '0 |-> record_valid && record_ready);
  p_context_owner : assert property (@(posedge clk) disable iff (!rst_n)
    owners_match);
  p_free_recorded : assert property (@(posedge clk) disable iff (!rst_n)
    free_after_record);
  p_record_prompt : assert property (@(posedge clk) disable iff (!rst_n)
    prompt < PROMPT_W'(RECORD_PROMPT));
  p_packet_bound : assert property (@(posedge clk) disable iff (!rst_n)
    packets_prompt);
  p_record_span : assert property (@(posedge clk) disable iff (!rst_n)
    span_ok);
`endif
  // verilog_format: on

endmodule
