// =============================================================================
// ks_demapper_pack.sv
// LLR beat packing and the AXI4-Stream output
// =============================================================================
module ks_demapper_pack
  import ks_pkg::*;
  import ks_demapper_pkg::*;
(
  input logic clk,
  // The assertions disable on the reset, which Verilator takes for a second use
  // verilator lint_off SYNCASYNCNET
  input logic rst_n,
  // verilator lint_on SYNCASYNCNET

  // Chunks from the reader
  input  logic                       chunk_valid,
  input  token_t                     chunk_token,
  input  llr_t   [LLRS_PER_BEAT-1:0] chunk,
  input  logic   [      COUNT_W-1:0] chunk_count,
  output logic                       advance,

  // LLR stream
  output logic                  m_axis_tvalid,
  input  logic                  m_axis_tready,
  output logic [    DATA_W-1:0] m_axis_tdata,
  output logic                  m_axis_tlast,
  output logic [LLR_USER_W-1:0] m_axis_tuser,

  // Symbols whose last beat left
  output logic      done_valid,
  output sym_desc_t done_desc,
  output logic      busy
);

  localparam int unsigned WIDE = 2 * LLRS_PER_BEAT;

  typedef llr_t [LLRS_PER_BEAT-1:0] beat_llr_t;
  typedef llr_t [WIDE-1:0] wide_llr_t;
  typedef logic [FILL_W-1:0] fill_t;

  // ---------------------------------------------------------------------------
  // Packing
  // ---------------------------------------------------------------------------
  // A full beat is held back until more LLRs or a flush show whether it ends
  // the symbol, because the last steps of a read often hold no data.
  beat_llr_t                 partial_q;
  fill_t                     fill_q;
  beat_llr_t                 held_q;
  logic                      held_valid_q;
  logic                      first_pending_q;
  logic      [    CTX_W-1:0] ctx_q;
  logic      [   NSYM_W-1:0] index_q;
  logic      [BACKOFF_W-1:0] backoff_q;
  logic      [    TAG_W-1:0] tag_q;
  logic                      last_q;
  wide_llr_t                 placed;
  wide_llr_t                 combined;
  logic      [    COUNT_W:0] total;
  logic                      is_read;
  logic                      is_flush;
  logic                      is_abort;

  assign is_read  = chunk_valid && chunk_token.kind == TOKEN_READ;
  assign is_flush = chunk_valid && chunk_token.kind == TOKEN_FLUSH;
  assign is_abort = chunk_valid && chunk_token.kind == TOKEN_ABORT;

  // Shift the chunk up by the fill, one bit of the fill per level
  always_comb begin
    placed                    = '0;
    placed[LLRS_PER_BEAT-1:0] = chunk;
    for (int b = 0; b < FILL_W; b++) begin
      if (fill_q[b]) placed = placed << (LLR_W * (1 << b));
    end
    combined                    = placed;
    combined[LLRS_PER_BEAT-1:0] = placed[LLRS_PER_BEAT-1:0] | partial_q;
    total                       = (COUNT_W + 1)'(fill_q) + (COUNT_W + 1)'(chunk_count);
  end

  // ---------------------------------------------------------------------------
  // Beat to send
  // ---------------------------------------------------------------------------
  logic       emit;
  out_entry_t entry;

  always_comb begin
    emit                       = 1'b0;
    entry                      = '0;
    entry.user.first_of_symbol = first_pending_q;
    entry.user.symbol          = index_q;
    entry.user.tag             = tag_q;
    entry.ctx                  = ctx_q;
    entry.backoff              = backoff_q;
    if (is_read) begin
      if (held_valid_q && chunk_count != '0) begin
        emit             = 1'b1;
        entry.data       = held_q;
        entry.user.count = COUNT_W'(LLRS_PER_BEAT);
      end
    end else if (is_flush) begin
      if (held_valid_q) begin
        emit                      = 1'b1;
        entry.data                = held_q;
        entry.user.count          = COUNT_W'(LLRS_PER_BEAT);
        entry.user.last_of_symbol = fill_q == '0;
      end else if (fill_q != '0) begin
        emit                      = 1'b1;
        entry.data                = partial_q;
        entry.user.count          = COUNT_W'(fill_q);
        entry.user.last_of_symbol = 1'b1;
      end
    end else if (is_abort) begin
      emit                       = 1'b1;
      entry.user.first_of_symbol = 1'b0;
      entry.user.symbol          = '0;
      entry.user.tag             = chunk_token.info.tag;
      entry.user.aborted         = 1'b1;
      entry.ctx                  = chunk_token.info.ctx;
      entry.backoff              = '0;
    end
    entry.last = entry.user.aborted || (entry.user.last_of_symbol && last_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q       <= '0;
      fill_q          <= '0;
      held_q          <= '0;
      held_valid_q    <= 1'b0;
      first_pending_q <= 1'b0;
      ctx_q           <= '0;
      index_q         <= '0;
      backoff_q       <= '0;
      tag_q           <= '0;
      last_q          <= 1'b0;
    end else if (advance) begin
      if (is_read) begin
        if (chunk_token.first) begin
          ctx_q           <= chunk_token.info.ctx;
          index_q         <= chunk_token.info.index;
          backoff_q       <= chunk_token.info.backoff;
          tag_q           <= chunk_token.info.tag;
          last_q          <= chunk_token.info.last;
          first_pending_q <= 1'b1;
        end
        if (total >= (COUNT_W + 1)'(LLRS_PER_BEAT)) begin
          held_q       <= combined[LLRS_PER_BEAT-1:0];
          held_valid_q <= 1'b1;
          partial_q    <= combined[WIDE-1:LLRS_PER_BEAT];
          fill_q       <= fill_t'(total - (COUNT_W + 1)'(LLRS_PER_BEAT));
        end else begin
          partial_q <= combined[LLRS_PER_BEAT-1:0];
          fill_q    <= fill_t'(total);
          if (chunk_count != '0) held_valid_q <= 1'b0;
        end
      end else if (is_flush) begin
        if (held_valid_q) begin
          held_valid_q <= 1'b0;
        end else begin
          partial_q <= '0;
          fill_q    <= '0;
        end
      end
      if (emit && !entry.user.aborted) first_pending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // The queue's ready is a register, so m_axis_tready reaches no further than
  // the queue and the read pipeline stalls on its registered ready.
  logic             queue_valid;
  out_entry_t       queue_head;
  logic       [1:0] queue_count;

  ks_fifo #(
    .T    (out_entry_t),
    .DEPTH(2)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (chunk_valid && emit && advance),
    .in_ready (advance),
    .in_data  (entry),
    .out_valid(queue_valid),
    .out_ready(m_axis_tready),
    .out_data (queue_head),
    .count    (queue_count)
  );

  assign m_axis_tvalid     = queue_valid;
  assign m_axis_tdata      = queue_head.data;
  assign m_axis_tlast      = queue_head.last;
  assign m_axis_tuser      = queue_head.user;

  assign done_valid        = queue_valid && m_axis_tready && queue_head.user.last_of_symbol;
  assign done_desc.ctx     = queue_head.ctx;
  assign done_desc.kind    = SYM_DATA;
  assign done_desc.index   = queue_head.user.symbol;
  assign done_desc.backoff = queue_head.backoff;

  assign busy              = queue_count != '0 || held_valid_q || fill_q != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  logic in_symbol_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_symbol_q <= 1'b0;
    end else if (chunk_valid && emit && advance && !entry.user.aborted) begin
      in_symbol_q <= !entry.user.last_of_symbol;
    end
  end

  a_start_empty : assert property (@(posedge clk) disable iff (!rst_n)
    is_read && chunk_token.first |-> !held_valid_q && fill_q == '0 && !in_symbol_q);

  a_abort_between : assert property (@(posedge clk) disable iff (!rst_n)
    is_abort |-> !held_valid_q && fill_q == '0 && !in_symbol_q);

  a_chunk_size : assert property (@(posedge clk) disable iff (!rst_n)
    chunk_valid |-> chunk_count <= COUNT_W'(LLRS_PER_BEAT));

  a_count_range : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> (queue_head.user.count == '0) == queue_head.user.aborted
      && queue_head.user.count <= COUNT_W'(LLRS_PER_BEAT));

  a_axis_hold : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
      && $stable(m_axis_tuser) && $stable(m_axis_tlast));

  a_tlast_on_end : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tlast |-> queue_head.user.aborted || queue_head.user.last_of_symbol);
  // verilog_format: on

endmodule
