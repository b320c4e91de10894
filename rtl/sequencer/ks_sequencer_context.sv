// =============================================================================
// ks_sequencer_context.sv
// One packet context: progress, aborts and completion
// =============================================================================
module ks_sequencer_context
  import ks_pkg::*;
#(
  parameter  logic        [CTX_W-1:0] INDEX     = '0,
  parameter  int unsigned             TENTATIVE = 4,
  localparam int unsigned             COUNT_W   = NSYM_W + 1,
  localparam int unsigned             SUM_W     = 16 + NSYM_W
) (
  input logic clk,
  // The assertions disable on the reset, which Verilator takes for a second use
  // verilator lint_off SYNCASYNCNET
  input logic rst_n,
  // verilator lint_on SYNCASYNCNET

  // Allocation and release
  input logic                 allocate,
  input logic     [TAG_W-1:0] allocate_tag,
  input pkt_set_t             allocate_set,
  input logic                 release_ctx,

  // Framer
  input logic        frame_valid,
  // Only the descriptor and the end mark of a beat are used
  // verilator lint_off UNUSEDSIGNAL
  input frame_beat_t frame_beat,
  // verilator lint_on UNUSEDSIGNAL
  input logic        framing_end,

  // Estimator
  input logic     est_busy,
  input logic     coef_valid,
  // Only the context and the last flag of a write are used
  // verilator lint_off UNUSEDSIGNAL
  input coef_wr_t coef_wr,
  input logic     inv_valid,
  input inv_wr_t  inv_wr,
  // verilator lint_on UNUSEDSIGNAL

  // Back end
  input logic                    hdr_valid,
  // The check of the result arrives as hdr_ok
  // verilator lint_off UNUSEDSIGNAL
  input hdr_result_t             hdr_result,
  // verilator lint_on UNUSEDSIGNAL
  input logic                    hdr_ok,
  input logic                    overflow_valid,
  input logic        [CTX_W-1:0] overflow_ctx,
  input logic                    quality_valid,
  // The backoff of a descriptor, the index of a consumed symbol and the
  // symbol SNR are not used. The record's SNR follows from its EVM.
  // verilator lint_off UNUSEDSIGNAL
  input sym_desc_t               quality_desc,
  input quality_t                quality,
  input logic                    sym_done_valid,
  input sym_desc_t               sym_done_desc,
  // verilator lint_on UNUSEDSIGNAL
  input logic                    sym_done_sent,

  // Aborts decided by the sequencer
  input logic abort_timeout,
  input logic abort_disabled,

  output ctx_state_t               state,
  output ctx_state_t               view,
  output logic                     header_pending,
  output logic                     header_passed,
  output logic                     abort_now,
  output logic                     chan_wait,
  output logic                     ended,
  output logic                     complete,
  output logic                     free,
  output outcome_e                 outcome,
  output logic       [        1:0] flags,
  output logic                     est_fallback,
  output logic       [ NSYM_W-1:0] delivered,
  output logic       [  SUM_W-1:0] evm_sum,
  output logic       [COUNT_W-1:0] quality_count
);

  localparam int unsigned OUTSTANDING_W = NSYM_W + 1;

  typedef logic [OUTSTANDING_W-1:0] outstanding_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;

  localparam count_t COUNT_MAX = count_t'(1 << NSYM_W);
  localparam logic [NSYM_W-1:0] NSYM_MAX = '1;

  typedef struct packed {
    sum_t   evm;
    count_t count;
  } tally_t;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  ctx_state_t                   ctx;
  outcome_e                     outcome_q;
  logic         [          1:0] flags_q;
  logic                         fallback_q;
  logic                         hdr_framed;
  logic                         hdr_sent;
  logic                         capture_framed;
  outstanding_t                 outstanding;
  logic         [   NSYM_W-1:0] delivered_q;
  logic                         ended_q;
  logic                         complete_q;
  logic                         recorded_q;
  tally_t                       tally;
  tally_t       [TENTATIVE-1:0] snapshot;
  logic         [TENTATIVE-1:0] snapshot_valid;
  logic         [   NSYM_W-1:0] tentative_last;

  // ---------------------------------------------------------------------------
  // Events of this context
  // ---------------------------------------------------------------------------
  logic                         live;
  logic                         beat_end;
  logic                         beat_header;
  logic                         beat_data;
  logic                         beat_capture;
  logic                         done_hit;
  logic                         lost_hit;
  logic                         header_hit;
  logic                         header_ok;
  logic                         quality_hit;
  logic                         coef_last;
  logic                         inv_last;
  logic                         est_failed;
  logic                         last_sent;

  assign live = ctx.active && !complete_q;

  assign beat_end = frame_valid && frame_beat.eop && frame_beat.desc.ctx == INDEX && live;
  assign beat_header = beat_end && frame_beat.desc.kind == SYM_HEADER;
  assign beat_data = beat_end && frame_beat.desc.kind == SYM_DATA;
  assign beat_capture = beat_end && frame_beat.desc.kind == SYM_FULL_PILOT
                     && frame_beat.desc.index == NSYM_W'(ctx.set.two_fp);

  // Symbols framed past nsym still drain after the record is written
  assign done_hit = sym_done_valid && sym_done_desc.ctx == INDEX && ctx.active
                 && sym_done_desc.kind != SYM_FULL_PILOT;
  assign lost_hit = overflow_valid && overflow_ctx == INDEX && ctx.active;

  // A late result of a freed context can only meet a new packet before its
  // header is framed, so results are taken only once the header is framed.
  assign header_hit = hdr_valid && hdr_result.ctx == INDEX && live && hdr_framed && !ctx.hdr_done;
  assign header_ok = hdr_ok;

  assign quality_hit = quality_valid && quality_desc.ctx == INDEX && live && hdr_framed
                    && quality_desc.kind != SYM_FULL_PILOT;

  assign coef_last = coef_valid && coef_wr.last && coef_wr.ctx == INDEX && ctx.active;
  assign inv_last = inv_valid && inv_wr.last && inv_wr.ctx == INDEX && ctx.active;
  assign est_failed = inv_last && inv_wr.est.failed;

  // The demapper commits to a packet's last data symbol when it starts to read
  // it, so a symbol sent in full means the stream ended with tlast
  assign last_sent = done_hit && live && sym_done_sent && sym_done_desc.kind == SYM_DATA
                  && ctx.hdr_done && ctx.hdr_ok && sym_done_desc.index == ctx.nsym;

  // ---------------------------------------------------------------------------
  // Aborts
  // ---------------------------------------------------------------------------
  logic     can_abort;
  logic     truncated;
  logic     capture_lost;
  outcome_e abort_outcome;

  assign can_abort = live && !ctx.aborted && !ended_q;

  // The framer drops the first window of a start that it cannot replay, so a
  // packet with one full-pilot symbol then frames its header without a
  // capture and can never be estimated.
  assign capture_lost = beat_header && !capture_framed;

  // Framing that ends before the header, or short of the header's count. A
  // result that shows it aborts as it is taken, so that no unit sees the
  // header pass.
  assign truncated = ctx.framing_done
                  && (!hdr_framed || (ctx.hdr_done && ctx.hdr_ok && ctx.nsym > ctx.last_framed)
                      || (header_hit && header_ok && hdr_result.nsym > ctx.last_framed));

  always_comb begin
    abort_now     = 1'b0;
    abort_outcome = OUT_OK;
    if (can_abort) begin
      abort_now = 1'b1;
      if (lost_hit) abort_outcome = OUT_OVERFLOW;
      else if (est_failed) abort_outcome = OUT_EST_FAILED;
      else if (header_hit && !header_ok) abort_outcome = OUT_HEADER_ERROR;
      else if (capture_lost) abort_outcome = OUT_DROPPED;
      else if (truncated) abort_outcome = OUT_TRUNCATED;
      else if (abort_timeout) abort_outcome = OUT_TIMEOUT;
      else if (abort_disabled) abort_outcome = OUT_DISABLED;
      else abort_now = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  // An estimate runs to its last write once its full-pilot symbol is framed,
  // even for an aborted packet. A header result is owed once the header's
  // LLRs have gone to the decoder.
  logic channel_done;
  logic header_settled;
  logic finished;
  logic drained;

  assign channel_done = ctx.chan_ready || (ctx.framing_done && !capture_framed && !est_busy);
  assign header_settled = ctx.hdr_done || (ctx.aborted && !hdr_sent);
  assign finished       = live && ctx.framing_done && (outstanding == '0 || ended_q)
                       && channel_done && header_settled && !abort_now;

  // The context stays allocated after its record until the symbols framed
  // past nsym have drained, because the units still read its state for them
  assign drained = outstanding == '0;
  assign free    = (release_ctx || recorded_q) && drained;

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx            <= '0;
      outcome_q      <= OUT_OK;
      flags_q        <= '0;
      fallback_q     <= 1'b0;
      hdr_framed     <= 1'b0;
      hdr_sent       <= 1'b0;
      capture_framed <= 1'b0;
      outstanding    <= '0;
      delivered_q    <= '0;
      ended_q        <= 1'b0;
      complete_q     <= 1'b0;
      recorded_q     <= 1'b0;
    end else if (allocate) begin
      ctx            <= '0;
      ctx.active     <= 1'b1;
      ctx.tag        <= allocate_tag;
      ctx.set        <= allocate_set;
      outcome_q      <= OUT_OK;
      flags_q        <= '0;
      fallback_q     <= 1'b0;
      hdr_framed     <= 1'b0;
      hdr_sent       <= 1'b0;
      capture_framed <= 1'b0;
      outstanding    <= '0;
      delivered_q    <= '0;
      ended_q        <= 1'b0;
      complete_q     <= 1'b0;
      recorded_q     <= 1'b0;
    end else if (free) begin
      ctx        <= '0;
      ended_q    <= 1'b0;
      complete_q <= 1'b0;
      recorded_q <= 1'b0;
    end else if (ctx.active) begin
      // Framing
      if (framing_end) ctx.framing_done <= 1'b1;
      if (beat_header) hdr_framed <= 1'b1;
      if (beat_capture) capture_framed <= 1'b1;
      if (beat_data) ctx.last_framed <= frame_beat.desc.index;

      // Symbols in flight
      outstanding <= outstanding + outstanding_t'(beat_header || beat_data)
                   - outstanding_t'(done_hit) - outstanding_t'(lost_hit);

      if (done_hit && sym_done_desc.kind == SYM_HEADER && sym_done_sent) hdr_sent <= 1'b1;
      if (done_hit && live && sym_done_desc.kind == SYM_DATA && sym_done_sent
          && delivered_q != NSYM_MAX) begin
        delivered_q <= delivered_q + 1'b1;
      end

      // Channel
      if (coef_last) ctx.coef_ready <= 1'b1;
      if (inv_last) begin
        ctx.chan_ready <= 1'b1;
        fallback_q     <= inv_wr.est.fallback;
      end

      // Header; an aborted packet keeps the fields for its record only
      if (header_hit) begin
        ctx.hdr_done <= 1'b1;
        if (header_ok) begin
          ctx.hdr_ok <= 1'b1;
          ctx.nsym   <= hdr_result.nsym;
          flags_q    <= hdr_result.flags;
        end
      end

      if (abort_now) begin
        ctx.aborted <= 1'b1;
        outcome_q   <= abort_outcome;
      end

      if (last_sent) ended_q <= 1'b1;
      if (finished) complete_q <= 1'b1;
      if (release_ctx) recorded_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Quality tally
  // ---------------------------------------------------------------------------
  // Data symbols measured before the header result are counted at once, and a
  // snapshot before each of the first TENTATIVE of them allows those past the
  // packet's end to be taken back when the count arrives. The cycle of the
  // result only restores a snapshot, and a report in that cycle is held for
  // the next, so that the adder always starts from the tally register.
  logic                   held_valid;
  sym_kind_e              held_kind;
  logic      [NSYM_W-1:0] held_index;
  logic      [      15:0] held_evm;
  logic                   take_valid;
  sym_kind_e              take_kind;
  logic      [NSYM_W-1:0] take_index;
  logic      [      15:0] take_evm;
  logic      [NSYM_W-1:0] keep_limit;
  logic                   restore;
  tally_t                 restore_value;
  logic                   counted;
  logic                   tentative;
  tally_t                 tally_sum;
  tally_t                 header_tally;
  logic                   unresolved_end;

  assign take_valid = (held_valid || quality_hit) && !header_hit;
  assign take_kind  = held_valid ? held_kind : quality_desc.kind;
  assign take_index = held_valid ? held_index : quality_desc.index;
  assign take_evm   = held_valid ? held_evm : quality.evm;
  assign keep_limit = header_ok ? hdr_result.nsym : '0;

  always_comb begin
    restore       = 1'b0;
    restore_value = tally;
    if (header_hit && tentative_last > keep_limit) begin
      for (int k = 0; k < TENTATIVE; k++) begin
        if (NSYM_W'(k) == keep_limit && snapshot_valid[k]) begin
          restore       = 1'b1;
          restore_value = snapshot[k];
        end
      end
    end
  end

  always_comb begin
    counted   = 1'b0;
    tentative = 1'b0;
    if (take_valid) begin
      if (take_kind == SYM_HEADER) begin
        counted = 1'b1;
      end else if (!ctx.hdr_done) begin
        counted   = 1'b1;
        tentative = 1'b1;
      end else begin
        counted = ctx.hdr_ok && take_index != '0 && take_index <= ctx.nsym;
      end
    end
    if (tally.count == COUNT_MAX) counted = 1'b0;
  end

  assign tally_sum.evm   = tally.evm + sum_t'(take_evm);
  assign tally_sum.count = tally.count + 1'b1;

  // A packet that ends without a header result keeps only its header symbol,
  // because its count of data symbols is not known
  assign unresolved_end  = finished && !ctx.hdr_done && !header_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tally          <= '0;
      header_tally   <= '0;
      snapshot_valid <= '0;
      tentative_last <= '0;
      held_valid     <= 1'b0;
    end else if (allocate) begin
      tally          <= '0;
      header_tally   <= '0;
      snapshot_valid <= '0;
      tentative_last <= '0;
      held_valid     <= 1'b0;
    end else begin
      held_valid <= quality_hit && header_hit;
      if (unresolved_end) tally <= header_tally;
      else if (restore) tally <= restore_value;
      else if (counted) tally <= tally_sum;
      if (counted && take_kind == SYM_HEADER) begin
        header_tally.evm   <= sum_t'(take_evm);
        header_tally.count <= count_t'(1);
      end
      if (counted && tentative) begin
        tentative_last <= take_index;
        for (int k = 0; k < TENTATIVE; k++) begin
          if (take_index == NSYM_W'(k + 1)) snapshot_valid[k] <= 1'b1;
        end
      end
    end
  end

  // Snapshot k holds the tally before data symbol k + 1
  always_ff @(posedge clk) begin
    if (quality_hit && header_hit) begin
      held_kind  <= quality_desc.kind;
      held_index <= quality_desc.index;
      held_evm   <= quality.evm;
    end
    for (int k = 0; k < TENTATIVE; k++) begin
      if (counted && tentative && take_index == NSYM_W'(k + 1)) snapshot[k] <= tally;
    end
  end

  // ---------------------------------------------------------------------------
  // View of the units
  // ---------------------------------------------------------------------------
  // The units see the header result only once the estimate result is in, so
  // that no LLR of a packet whose estimate fails can leave. A packet aborted
  // for its estimate never shows a passed header, so it gets no abort beat.
  logic view_result;
  logic failed_abort;

  assign view_result  = ctx.hdr_done && (ctx.chan_ready || !capture_framed);
  assign failed_abort = ctx.aborted && outcome_q == OUT_EST_FAILED;

  always_comb begin
    view          = ctx;
    view.hdr_done = view_result;
    view.hdr_ok   = view_result && ctx.hdr_ok && !failed_abort;
    view.nsym     = view.hdr_ok ? ctx.nsym : '0;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign state          = ctx;
  assign est_fallback   = fallback_q;
  assign header_pending = ctx.active && !ctx.hdr_done && !ctx.aborted;
  assign header_passed  = header_hit && header_ok && !ctx.aborted && !abort_now;
  assign chan_wait      = ctx.active && !ctx.chan_ready && !(ctx.framing_done && !capture_framed);
  assign ended          = ended_q;
  assign complete       = complete_q;
  assign outcome        = ctx.aborted && !ended_q ? outcome_q : OUT_OK;
  assign flags          = view.hdr_ok ? flags_q : '0;
  assign delivered      = delivered_q;
  assign evm_sum        = tally.evm;
  assign quality_count  = tally.count;

  // ---------------------------------------------------------------------------
  // Registers of the packet clock
  // ---------------------------------------------------------------------------
  // verilog_format: off
  logic [$bits({ctx, outcome_q, flags_q, fallback_q, hdr_framed, hdr_sent, capture_framed,
                outstanding, delivered_q, ended_q, complete_q, recorded_q, tally, header_tally,
                snapshot, snapshot_valid, tentative_last, held_valid, held_kind, held_index,
                held_evm})-1:0] state_now;

  assign state_now = {ctx, outcome_q, flags_q, fallback_q, hdr_framed, hdr_sent, capture_framed,
                      outstanding, delivered_q, ended_q, complete_q, recorded_q, tally,
                      header_tally, snapshot, snapshot_valid, tentative_last, held_valid,
                      held_kind, held_index, held_evm};
  // verilog_format: on

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Proof form of the stopped packet clock
  // ---------------------------------------------------------------------------
  logic                        hold_ok;
  logic                        hold_history_q;
  logic                        free_q;
  logic [$bits(state_now)-1:0] state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_history_q <= 1'b0;
      free_q         <= 1'b0;
    end else begin
      hold_history_q <= 1'b1;
      free_q         <= !allocate && !ctx.active;
    end
  end

  always_ff @(posedge clk) state_q <= state_now;

  assign hold_ok = !hold_history_q || !free_q || state_now == state_q;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_no_double_allocation : assert property (@(posedge clk) disable iff (!rst_n)
    allocate |-> !ctx.active);

  a_release_when_complete : assert property (@(posedge clk) disable iff (!rst_n)
    release_ctx |-> complete_q && !recorded_q);

  a_free_after_record : assert property (@(posedge clk) disable iff (!rst_n)
    recorded_q |-> ctx.active && complete_q && ended_q);

  a_ended_passed : assert property (@(posedge clk) disable iff (!rst_n)
    ended_q |-> ctx.active && ctx.hdr_done && ctx.hdr_ok);

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
    (done_hit || lost_hit) |-> outstanding != '0 || beat_header || beat_data);

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
    outstanding != '1);

  a_complete_is_final : assert property (@(posedge clk) disable iff (!rst_n)
    complete_q && !free |=> complete_q && $stable(outcome) && $stable(delivered));

  a_complete_when_settled : assert property (@(posedge clk) disable iff (!rst_n)
    complete_q |-> ctx.active && ctx.framing_done && (outstanding == '0 || ended_q));

  a_held_alone : assert property (@(posedge clk) disable iff (!rst_n)
    held_valid |-> !quality_hit);

  a_tally_bound : assert property (@(posedge clk) disable iff (!rst_n)
    tally.count <= COUNT_MAX);

  a_no_frames_after_end : assert property (@(posedge clk) disable iff (!rst_n)
    ctx.framing_done |-> !beat_end);

  // The sequencer stops this clock only while the context is free and not
  // being allocated, so nothing may load then
  a_free_holds : assert property (@(posedge clk) disable iff (!rst_n)
    !allocate && !ctx.active |=> state_now === $past(state_now));
  // verilog_format: on

endmodule
