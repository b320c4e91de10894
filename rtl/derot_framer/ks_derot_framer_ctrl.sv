// =============================================================================
// ks_derot_framer_ctrl.sv
// Symbol windows, lane realignment, NCO and descriptors
// =============================================================================
module ks_derot_framer_ctrl
  import ks_pkg::*;
#(
  parameter int REPLAY_MAX = 192,
  parameter int REPLAY_W   = 8
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // The symbol size and back-off are the static fields read here, and the
  // detection metric is not used for framing.
  input  static_set_t                static_set,
  input  logic                       delayed_valid,
  input  sample_t     [   LANES-1:0] delayed_lanes,
  input  logic        [  TIME_W-1:0] delayed_stamp,
  input  logic                       start_request,
  input  logic        [   CTX_W-1:0] start_ctx,
  input  sync_det_t                  start_det,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                       start_two_fp,
  input  logic                       stop_request,
  input  logic                       nsym_request,
  input  logic        [  NSYM_W-1:0] nsym,
  input  logic                       rotate_busy,
  output logic                       framing,
  output logic        [REPLAY_W-1:0] replay,
  output logic                       emit_valid,
  output sample_t     [   LANES-1:0] emit_lanes,
  output logic        [ PHASE_W-1:0] emit_phase,
  output logic        [ PHASE_W-1:0] emit_step,
  output logic                       emit_sop,
  output logic                       emit_eop,
  output sym_desc_t                  emit_desc
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int BEAT_COUNT_W = LOG2_NMAX;
  localparam int OFFSET_W = $clog2(LANES);
  // A replay is never shorter than five beats. The stepped-back stream reaches
  // the aligned beats four cycles after the replay is taken, and the first
  // window needs the beat before its start from the second pass as well.
  localparam int REPLAY_LEAST = 5;

  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;
  typedef logic [TIME_W-1:0] stamp_t;
  typedef logic signed [TIME_W-1:0] elapsed_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [REPLAY_W-1:0] replay_t;

  typedef enum logic [1:0] {
    IDLE,
    WAIT,
    RUN
  } state_e;

  // Window and period of one symbol, in beats
  beat_count_t window_beats;
  beat_count_t period_beats;

  assign window_beats = beat_count_t'(1) << (static_set.log2n - 4'd2);
  assign period_beats = window_beats + (static_set.cp_quarter
                                        ? (beat_count_t'(1) << (static_set.log2n - 4'd4))
                                        : (beat_count_t'(1) << (static_set.log2n - 4'd5)));

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic start_taken_q;
  logic stop_taken_q;
  logic nsym_taken_q;
  logic start_pending;
  logic stop_pending;
  logic nsym_pending;

  assign start_pending = start_request != start_taken_q;
  assign stop_pending  = stop_request != stop_taken_q;
  assign nsym_pending  = nsym_request != nsym_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_taken_q <= 1'b0;
      stop_taken_q  <= 1'b0;
      nsym_taken_q  <= 1'b0;
    end else begin
      start_taken_q <= start_request;
      stop_taken_q  <= stop_request;
      nsym_taken_q  <= nsym_request;
    end
  end

  // ---------------------------------------------------------------------------
  // Aligned beats
  // ---------------------------------------------------------------------------
  // The aligned beat starting at sample (stamp - 4 + offset) takes the upper
  // lanes of the previous delayed beat and the lower lanes of the current one.
  sample_t [LANES-1:0] previous_q;
  sample_t [LANES-1:0] current_q;
  stamp_t              current_stamp_q;
  logic                aligned_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_q      <= '0;
      current_q       <= '0;
      current_stamp_q <= '0;
      aligned_valid_q <= 1'b0;
    end else begin
      aligned_valid_q <= delayed_valid;
      if (delayed_valid) begin
        previous_q      <= current_q;
        current_q       <= delayed_lanes;
        current_stamp_q <= delayed_stamp;
      end
    end
  end

  function automatic sample_t [LANES-1:0] align(sample_t [LANES-1:0] older,
                                                sample_t [LANES-1:0] newer, offset_t offset);
    sample_t [2*LANES-1:0] both;
    both = {newer, older};
    return both[offset+:LANES];
  endfunction

  // ---------------------------------------------------------------------------
  // Packet timeline
  // ---------------------------------------------------------------------------
  // A new start waits for its first window while the window of the previous
  // packet that has started is still sent. The NCO and the lane offset move to
  // the new packet at its first window start. When that start comes while a
  // window is still being sent, the delay line is lengthened by the rest of
  // that window and two beats, and the stream runs again from an earlier
  // beat, so the first window passes a second time once the emitter is free.
  // The longer delay is kept until framing is idle.
  state_e                   state_q;
  stamp_t                   first_q;
  offset_t                  next_offset_q;
  phase_t                   next_step_q;
  logic        [ CTX_W-1:0] next_ctx_q;
  logic                     next_two_fp_q;
  offset_t                  offset_q;
  phase_t                   step_q;
  phase_t                   phase_q;
  beat_count_t              position_q;
  sym_desc_t                next_desc_q;
  logic                     last_window_q;
  logic                     nsym_known_q;
  logic        [NSYM_W-1:0] nsym_last_q;
  logic                     late_q;
  logic                     replaying_q;
  replay_t                  replay_q;
  replay_t                  replay_rest;
  replay_t                  replay_more;
  logic                     replay_start;
  stamp_t                   next_aligned_start;
  logic                     first_window;
  logic                     window_start;
  logic                     beyond_count;
  logic                     end_timeline;

  // Emitter
  logic                     emitting_q;
  beat_count_t              beat_q;
  sym_desc_t                desc_q;

  // Rest of the window being sent, and whether the delay line holds it
  assign replay_rest = replay_t'(window_beats - beat_q) + replay_t'(2);
  assign replay_more = replay_rest < replay_t'(REPLAY_LEAST) ? replay_t'(REPLAY_LEAST) : replay_rest;
  assign replay_start = first_window && emitting_q
                      && int'(replay_q) + int'(replay_more) <= REPLAY_MAX;

  assign next_aligned_start = current_stamp_q - LANES + stamp_t'(next_offset_q);
  assign first_window = state_q == WAIT && aligned_valid_q && next_aligned_start == first_q;
  assign window_start = first_window || (state_q == RUN && aligned_valid_q && position_q == '0);

  // Past data symbol nsym, or past symbol 255, nothing more is opened
  assign beyond_count = next_desc_q.kind == SYM_DATA
                      && ((nsym_known_q && next_desc_q.index > nsym_last_q) || last_window_q);
  assign end_timeline = state_q == RUN && beyond_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= IDLE;
      first_q       <= '0;
      next_offset_q <= '0;
      next_step_q   <= '0;
      next_ctx_q    <= '0;
      next_two_fp_q <= 1'b0;
      offset_q      <= '0;
      step_q        <= '0;
      phase_q       <= '0;
      position_q    <= '0;
      next_desc_q   <= '0;
      last_window_q <= 1'b0;
      nsym_known_q  <= 1'b0;
      nsym_last_q   <= '0;
      late_q        <= 1'b0;
      replaying_q   <= 1'b0;
      replay_q      <= '0;
    end else begin
      late_q <= 1'b0;

      // NCO, advanced on every aligned beat, prefixes included
      if (aligned_valid_q) phase_q <= phase_q + (step_q << 2);

      if (nsym_pending) begin
        nsym_known_q <= 1'b1;
        nsym_last_q  <= nsym;
      end

      case (state_q)
        WAIT: begin
          if (replay_start) begin
            replaying_q <= 1'b1;
            replay_q    <= replay_q + replay_more;
          end else if (first_window) begin
            replaying_q <= 1'b0;
            state_q <= RUN;
            offset_q <= next_offset_q;
            step_q <= next_step_q;
            phase_q <= next_step_q << 2;
            position_q <= beat_count_t'(1);
            last_window_q <= 1'b0;
            next_desc_q <= '{
              ctx: next_ctx_q,
              kind: next_two_fp_q ? SYM_FULL_PILOT : SYM_HEADER,
              index: next_two_fp_q ? NSYM_W'(1) : '0,
              backoff: static_set.backoff
            };
          end else if (aligned_valid_q && !replaying_q
                       && elapsed_t'(next_aligned_start - first_q) > 0) begin
            // The first window has already passed the delay line
            state_q <= IDLE;
            late_q  <= 1'b1;
          end
        end

        RUN: begin
          if (end_timeline) begin
            state_q <= IDLE;
          end else if (aligned_valid_q) begin
            position_q <= position_q == period_beats - 1'b1 ? '0 : position_q + 1'b1;
            if (window_start) begin
              case (next_desc_q.kind)
                SYM_FULL_PILOT: begin
                  next_desc_q.kind  <= SYM_HEADER;
                  next_desc_q.index <= '0;
                end
                SYM_HEADER: begin
                  next_desc_q.kind  <= SYM_DATA;
                  next_desc_q.index <= NSYM_W'(1);
                end
                default: begin
                  if (&next_desc_q.index) last_window_q <= 1'b1;
                  else next_desc_q.index <= next_desc_q.index + 1'b1;
                end
              endcase
            end
          end
        end

        default: ;
      endcase

      // The delay line returns to its own length only while nothing is framed
      if (state_q == IDLE && !emitting_q && !start_pending) begin
        replay_q <= '0;
      end

      // A stop ends the timeline at once; a start replaces it
      if (stop_pending && !start_pending) begin
        state_q     <= IDLE;
        replaying_q <= 1'b0;
      end
      if (start_pending) begin
        state_q       <= WAIT;
        replaying_q   <= 1'b0;
        first_q       <= start_det.start - stamp_t'(static_set.backoff);
        next_offset_q <= offset_t'(start_det.start - stamp_t'(static_set.backoff));
        next_step_q   <= phase_t'(start_det.cfo);
        next_ctx_q    <= start_ctx;
        next_two_fp_q <= start_two_fp;
        nsym_known_q  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Emitter
  // ---------------------------------------------------------------------------
  // A window opens only when the previous one has been sent in full, so the
  // FFT always receives whole symbols.
  logic open_window;

  assign open_window = window_start && !end_timeline && !emitting_q && !(stop_pending || start_pending);

  logic                  emit_valid_q;
  sample_t   [LANES-1:0] emit_lanes_q;
  phase_t                emit_phase_q;
  phase_t                emit_step_q;
  logic                  emit_sop_q;
  logic                  emit_eop_q;
  sym_desc_t             emit_desc_q;
  sym_desc_t             open_desc;
  logic                  sending;
  logic                  last_beat;

  assign open_desc = first_window ?
    '{ctx: next_ctx_q, kind: SYM_FULL_PILOT, index: '0, backoff: static_set.backoff}
    : next_desc_q;
  assign sending = aligned_valid_q && (emitting_q || open_window);
  assign last_beat = (emitting_q ? beat_q : '0) == window_beats - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitting_q   <= 1'b0;
      beat_q       <= '0;
      desc_q       <= '0;
      emit_valid_q <= 1'b0;
      emit_lanes_q <= '0;
      emit_phase_q <= '0;
      emit_step_q  <= '0;
      emit_sop_q   <= 1'b0;
      emit_eop_q   <= 1'b0;
      emit_desc_q  <= '0;
    end else begin
      emit_valid_q <= sending;
      if (sending) begin
        emit_lanes_q <= align(previous_q, current_q, first_window ? next_offset_q : offset_q);
        emit_phase_q <= first_window ? '0 : phase_q;
        emit_step_q  <= first_window ? next_step_q : step_q;
        emit_sop_q   <= !emitting_q;
        emit_eop_q   <= last_beat;
        emit_desc_q  <= emitting_q ? desc_q : open_desc;
        if (!emitting_q) desc_q <= open_desc;
        emitting_q <= !last_beat;
        beat_q     <= last_beat ? '0 : (emitting_q ? beat_q : '0) + 1'b1;
      end
    end
  end

  assign emit_valid = emit_valid_q;
  assign emit_lanes = emit_lanes_q;
  assign emit_phase = emit_phase_q;
  assign emit_step  = emit_step_q;
  assign emit_sop   = emit_sop_q;
  assign emit_eop   = emit_eop_q;
  assign emit_desc  = emit_desc_q;

  // ---------------------------------------------------------------------------
  // Framing level
  // ---------------------------------------------------------------------------
  logic framing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) framing_q <= 1'b0;
    else framing_q <= state_q != IDLE || emitting_q || emit_valid_q || rotate_busy || start_pending;
  end

  assign framing = framing_q;
  assign replay  = replay_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_first_window_in_time : assert property (@(posedge clk) disable iff (!rst_n)
    !late_q);

  a_replay_range : assert property (@(posedge clk) disable iff (!rst_n)
    int'(replay_q) <= REPLAY_MAX);

  a_position_range : assert property (@(posedge clk) disable iff (!rst_n)
    state_q == RUN |-> position_q < period_beats);

  a_beat_range : assert property (@(posedge clk) disable iff (!rst_n)
    emitting_q |-> beat_q < window_beats);

  a_window_fits : assert property (@(posedge clk) disable iff (!rst_n)
    static_set.log2n >= 4'd6 && static_set.log2n <= 4'(LOG2_NMAX));

  a_whole_windows : assert property (@(posedge clk) disable iff (!rst_n)
    emit_valid && emit_sop |-> !$past(emitting_q) || $past(emit_eop));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
