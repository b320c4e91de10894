// =============================================================================
// ks_demapper_reader.sv
// Deinterleaver read sequence, rotation and compaction
// =============================================================================
module ks_demapper_reader
  import ks_pkg::*;
  import ks_demapper_pkg::*;
(
  input logic       clk,
  // The assertions disable on the reset, which Verilator takes for a second use
  // verilator lint_off SYNCASYNCNET
  input logic       rst_n,
  // verilator lint_on SYNCASYNCNET
  input logic [3:0] log2n,

  // Symbols in the buffer, oldest first
  input  logic                  symbol_valid,
  input  sym_info_t             symbol,
  output logic                  symbol_pop,
  input  logic      [PAGES-1:0] lower_done,
  input  logic      [PAGES-1:0] all_done,
  input  logic      [PAGES-1:0] any_written,
  input  beat_t     [PAGES-1:0] last_written,
  output logic                  free_valid,
  output logic                  free_page,

  // Read decision and aborts
  input  logic                                symbol_drop,
  input  logic                                symbol_hold,
  input  logic      [CONTEXTS-1:0]            abort_pending,
  input  logic      [CONTEXTS-1:0][TAG_W-1:0] abort_tag,
  output logic                                abort_taken,
  output logic      [   CTX_W-1:0]            abort_ctx,
  output logic                                last_started,
  output logic      [   CTX_W-1:0]            last_ctx,
  output logic                                drop_valid,
  output sym_desc_t                           drop_desc,
  input  logic                                drop_ready,

  // Buffer reads
  output logic               read_valid,
  output logic               read_page,
  output logic               read_upper,
  output logic  [STEP_W-1:0] read_step,
  input  word_t [ LANES-1:0] read_word,
  input  logic  [ LANES-1:0] read_present,

  // Chunks to the packer
  input  logic                       advance,
  output logic                       chunk_valid,
  output token_t                     chunk_token,
  output llr_t   [LLRS_PER_BEAT-1:0] chunk,
  output logic   [      COUNT_W-1:0] chunk_count,
  output logic                       busy
);

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_LOWER,
    READ_UPPER,
    READ_FLUSH,
    READ_FLUSH_LAST,
    READ_DROP
  } read_state_e;

  typedef logic [STEP_W-1:0] step_t;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // A symbol takes N/8 steps of the lower half, N/8 of the upper half and two
  // flush tokens. The lower half is read as soon as it is written and the
  // header is decoded, and the upper half once the whole symbol is written.
  read_state_e             state_q;
  read_state_e             state_next;
  step_t                   step_q;
  step_t                   step_next;
  step_t                   step_last;
  sym_info_t               current_q;
  logic                    abort_any;
  logic        [CTX_W-1:0] abort_pick;
  logic                    issue;
  token_t                  issue_token;

  assign step_last = step_t'((1 << (log2n - 4'd3)) - 1);
  assign abort_any = |abort_pending;

  // ---------------------------------------------------------------------------
  // Readiness of the next step
  // ---------------------------------------------------------------------------
  // A step may go as soon as the beats it reads are settled, so reading
  // overlaps the end of the writes. Position 3 of a step holds its highest
  // subcarrier, 3 N/8 + bitrev(step) of its half.
  logic  ready_upper;
  step_t ready_step;
  logic  ready_page;
  beat_t needed_beat;
  logic  step_ready;

  always_comb begin
    logic [SC_W-1:0] subcarrier;
    ready_upper = state_q == READ_UPPER;
    ready_step  = state_q == READ_IDLE ? '0 : step_q;
    ready_page  = state_q == READ_IDLE ? symbol.page : current_q.page;
    subcarrier  = bitrev(SC_W'({ready_step, 2'b11}), log2n - 4'd1);
    if (ready_upper) subcarrier = subcarrier | (SC_W'(1) << (log2n - 4'd1));
    needed_beat = beat_t'(subcarrier >> 2);
    step_ready  = (ready_upper ? all_done[ready_page] : lower_done[ready_page])
        || (any_written[ready_page] && needed_beat <= last_written[ready_page]);
  end

  always_comb begin
    abort_pick = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (abort_pending[c]) abort_pick = CTX_W'(c);
    end
  end

  always_comb begin
    state_next       = state_q;
    step_next        = step_q;
    issue            = 1'b0;
    issue_token      = '0;
    issue_token.kind = TOKEN_READ;
    issue_token.info = current_q;
    read_valid       = 1'b0;
    read_page        = current_q.page;
    read_upper       = 1'b0;
    read_step        = step_q;
    symbol_pop       = 1'b0;
    free_valid       = 1'b0;
    free_page        = current_q.page;
    abort_taken      = 1'b0;
    abort_ctx        = abort_pick;
    last_started     = 1'b0;
    last_ctx         = symbol.ctx;
    drop_valid       = 1'b0;

    case (state_q)
      READ_IDLE: begin
        // An abort beat goes first, so later symbols of its context are dropped
        if (abort_any) begin
          if (advance) begin
            issue                = 1'b1;
            issue_token.kind     = TOKEN_ABORT;
            issue_token.info     = '0;
            issue_token.info.ctx = abort_pick;
            issue_token.info.tag = abort_tag[abort_pick];
            abort_taken          = 1'b1;
          end
        end else if (symbol_valid) begin
          if (symbol_drop) begin
            state_next = READ_DROP;
          end else if (!symbol_hold && step_ready && advance) begin
            issue             = 1'b1;
            issue_token.first = 1'b1;
            issue_token.info  = symbol;
            read_valid        = 1'b1;
            read_page         = symbol.page;
            read_step         = '0;
            last_started      = symbol.last;
            step_next         = step_t'(1);
            state_next        = READ_LOWER;
          end
        end
      end

      READ_LOWER: begin
        if (step_ready && advance) begin
          issue      = 1'b1;
          read_valid = 1'b1;
          step_next  = step_q + 1'b1;
          if (step_q == step_last) begin
            step_next  = '0;
            state_next = READ_UPPER;
          end
        end
      end

      READ_UPPER: begin
        if (step_ready && advance) begin
          issue      = 1'b1;
          read_valid = 1'b1;
          read_upper = 1'b1;
          step_next  = step_q + 1'b1;
          if (step_q == step_last) begin
            step_next  = '0;
            symbol_pop = 1'b1;
            free_valid = 1'b1;
            state_next = READ_FLUSH;
          end
        end
      end

      READ_FLUSH, READ_FLUSH_LAST: begin
        if (advance) begin
          issue            = 1'b1;
          issue_token.kind = TOKEN_FLUSH;
          state_next       = state_q == READ_FLUSH ? READ_FLUSH_LAST : READ_IDLE;
        end
      end

      READ_DROP: begin
        if (all_done[current_q.page] && drop_ready) begin
          symbol_pop = 1'b1;
          free_valid = 1'b1;
          drop_valid = 1'b1;
          state_next = READ_IDLE;
        end
      end

      default: state_next = READ_IDLE;
    endcase
  end

  assign drop_desc.ctx     = current_q.ctx;
  assign drop_desc.kind    = SYM_DATA;
  assign drop_desc.index   = current_q.index;
  assign drop_desc.backoff = current_q.backoff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= READ_IDLE;
      step_q    <= '0;
      current_q <= '0;
    end else begin
      state_q <= state_next;
      step_q  <= step_next;
      if (state_q == READ_IDLE && symbol_valid && !abort_any) current_q <= symbol;
    end
  end

  // ---------------------------------------------------------------------------
  // Tokens alongside the two-cycle buffer read
  // ---------------------------------------------------------------------------
  logic   token_valid_a;
  logic   token_valid_b;
  token_t token_a;
  token_t token_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_a <= 1'b0;
      token_valid_b <= 1'b0;
    end else if (advance) begin
      token_valid_a <= issue;
      token_valid_b <= token_valid_a;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      token_a <= issue_token;
      token_b <= token_a;
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation and compaction
  // ---------------------------------------------------------------------------
  // Data subcarrier j in read order carries coded-bit group j rotated left by
  // j mod m, so its bit i is group bit (i + j) mod m. The groups present in a
  // step are rotated back and packed from LLR 0 in read order.
  logic [              3:0] width_q;
  logic [              3:0] width;
  logic [              3:0] phase_q;
  logic [              3:0] phase_base;
  logic [              3:0] phase_next;
  llr_t [LLRS_PER_BEAT-1:0] chunk_next;
  logic [      COUNT_W-1:0] count_next;
  logic                     read_token_b;

  assign read_token_b = token_valid_b && token_b.kind == TOKEN_READ;
  assign width        = token_b.first ? bits_per_subcarrier(token_b.info.modulation) : width_q;
  assign phase_base   = token_b.first ? '0 : phase_q;

  always_comb begin
    logic [3:0] phase;
    logic [4:0] offset;
    logic [2:0] source;
    chunk_next = '0;
    source     = '0;
    count_next = '0;
    phase      = phase_base;
    offset     = '0;
    for (int r = 0; r < LANES; r++) begin
      if (read_present[r]) begin
        for (int g = 0; g < BITS_MAX; g++) begin
          if (g < int'(width)) begin
            source = 3'(4'(g) >= phase ? 4'(g) - phase : 4'(g) + width - phase);
            chunk_next[offset+5'(g)] = read_word[r][source];
          end
        end
        offset     = offset + 5'(width);
        count_next = count_next + COUNT_W'(width);
        phase      = phase + 4'd1 == width ? '0 : phase + 4'd1;
      end
    end
    phase_next = phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
      width_q     <= 4'd1;
      phase_q     <= '0;
    end else if (advance) begin
      chunk_valid <= token_valid_b;
      if (read_token_b) begin
        width_q <= width;
        phase_q <= phase_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      chunk_token <= token_b;
      chunk       <= read_token_b ? chunk_next : '0;
      chunk_count <= read_token_b ? count_next : '0;
    end
  end

  assign busy = state_q != READ_IDLE || token_valid_a || token_valid_b || chunk_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_step_range : assert property (@(posedge clk) disable iff (!rst_n)
    step_q <= step_last);

  a_pop_valid : assert property (@(posedge clk) disable iff (!rst_n)
    symbol_pop |-> symbol_valid);

  a_page_order : assert property (@(posedge clk) disable iff (!rst_n)
    symbol_pop |-> symbol.page == current_q.page);

  a_width_known : assert property (@(posedge clk) disable iff (!rst_n)
    read_token_b |-> width == 4'd1 || width == 4'd2 || width == 4'd4 || width == 4'd6
      || width == 4'd8);

  a_phase_range : assert property (@(posedge clk) disable iff (!rst_n)
    phase_q < width_q);

  a_abort_alone : assert property (@(posedge clk) disable iff (!rst_n)
    abort_taken |-> state_q == READ_IDLE && issue);
  // verilog_format: on

endmodule
