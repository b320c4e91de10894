// =============================================================================
// ks_derot_framer.sv
// Delay line, start capture, derotation and framing
// =============================================================================
module ks_derot_framer
  import ks_pkg::*;
#(
  parameter cfg_t CFG = CFG_NOBUF
) (
  input  logic                     clk,
  input  logic                     clk_core,
  input  logic                     rst_n,
  input  logic                     test_mode,
  input  logic                     corr_active,
  input  static_set_t              static_set,
  input  logic                     in_valid,
  input  fe_beat_t                 in_beat,
  input  logic                     start,
  input  logic        [ CTX_W-1:0] start_ctx,
  input  sync_det_t                start_det,
  input  logic                     start_two_fp,
  input  logic                     stop,
  input  logic                     nsym_valid,
  input  logic        [NSYM_W-1:0] nsym,
  output logic                     framing,
  output logic                     out_valid,
  output frame_beat_t              out_beat
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int BASE_DEPTH = CFG.delay_line / LANES;
  localparam int DEPTH = 1 << $clog2(BASE_DEPTH + CFG.nmax / LANES);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int REPLAY_MAX = DEPTH - BASE_DEPTH;
  localparam int WORD_W = LANES * $bits(sample_t);

  // The detection comes by the beat that passes det.start + 320 and the
  // start two cycles later. The first window start W0 = det.start - b must
  // then still be in the line, which takes 82 + ceil(b / 4) beats at the
  // worst lane alignment. One more beat is kept in hand up to a back-off
  // of 48, beyond which the synchronizer keeps the start near its peak.
  localparam int SYNC_DEADLINE = 320;
  localparam int START_CYCLES = 2;
  localparam int LEAD_BEATS = (SYNC_DEADLINE + LANES * START_CYCLES) / LANES + 1;
  localparam int HELD_BACKOFF = 48;

  typedef logic [ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // Requests from the sequencer, captured on clk
  // ---------------------------------------------------------------------------
  // Each pulse flips a request bit and the core flips its own copy when it
  // takes the request, so a pulse is held while clk_core is gated.
  logic                   start_request_q;
  logic                   stop_request_q;
  logic                   nsym_request_q;
  logic      [ CTX_W-1:0] start_ctx_q;
  sync_det_t              start_det_q;
  logic                   start_two_fp_q;
  logic      [NSYM_W-1:0] nsym_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_request_q <= 1'b0;
      stop_request_q  <= 1'b0;
      nsym_request_q  <= 1'b0;
      start_ctx_q     <= '0;
      start_det_q     <= '0;
      start_two_fp_q  <= 1'b0;
      nsym_q          <= '0;
    end else begin
      if (start) begin
        start_request_q <= !start_request_q;
        start_ctx_q     <= start_ctx;
        start_det_q     <= start_det;
        start_two_fp_q  <= start_two_fp;
      end
      if (stop) stop_request_q <= !stop_request_q;
      if (nsym_valid) begin
        nsym_request_q <= !nsym_request_q;
        nsym_q         <= nsym;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay-line clock
  // ---------------------------------------------------------------------------
  // The macros are clocked while the synchronizer's correlators run, from a
  // start until framing rises, and while framing. Every beat from the first
  // window start of a packet on is written while the correlators search for
  // it, so a window never reads a slot that was skipped while the clock was
  // stopped. The clock also runs until the write address has wrapped once
  // after reset, so that every slot holds a known word.
  logic line_enable;
  logic start_wait_q;
  logic wrapped_q;
  logic clk_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_wait_q <= 1'b0;
    else start_wait_q <= start || (start_wait_q && !framing);
  end

  assign line_enable = corr_active || framing || start || start_wait_q || !wrapped_q;

  ks_clock_gate u_gate_line (
    .clk_i (clk),
    .en_i  (line_enable),
    .test_i(test_mode),
    .clk_o (clk_line)
  );

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  // Each beat is read back LEAD_BEATS + ceil(b / 4) beats after it was
  // written, at most BASE_DEPTH - 1, plus the replay of the framer. The
  // back-off changes only while idle, so the delay is registered. A read
  // never meets the write of its cycle, because the delay is at least one
  // beat. The line is a whole window longer than the delay, so that a start
  // during a window of the previous packet can run its first window again.
  addr_t              write_addr_q;
  addr_t              delay_q;
  addr_t              total_q;
  addr_t              replay;
  logic               filled_q;
  logic  [WORD_W-1:0] read_word;
  logic               delayed_valid_q;
  logic  [TIME_W-1:0] delayed_stamp_q;
  logic  [  ADDR_W:0] delay_needed;

  assign delay_needed = (ADDR_W + 1)'(LEAD_BEATS)
      + (ADDR_W + 1)'((8'(static_set.backoff) + 8'd3) >> 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q    <= '0;
      delay_q         <= addr_t'(BASE_DEPTH - 1);
      total_q         <= addr_t'(BASE_DEPTH - 1);
      filled_q        <= 1'b0;
      wrapped_q       <= 1'b0;
      delayed_valid_q <= 1'b0;
      delayed_stamp_q <= '0;
    end else begin
      delay_q         <= delay_needed >= (ADDR_W + 1)'(BASE_DEPTH - 1) ? addr_t'(BASE_DEPTH - 1)
                                                                       : addr_t'(delay_needed);
      total_q <= delay_q + replay;
      delayed_valid_q <= in_valid && filled_q;
      if (in_valid) begin
        write_addr_q    <= write_addr_q + 1'b1;
        delayed_stamp_q <= in_beat.time_stamp - TIME_W'({total_q, 2'b00});
        if (write_addr_q == addr_t'(BASE_DEPTH - 1)) filled_q <= 1'b1;
        if (write_addr_q == addr_t'(DEPTH - 1)) wrapped_q <= 1'b1;
      end
    end
  end

  ks_ram_2p #(
    .WIDTH(WORD_W),
    .DEPTH(DEPTH)
  ) u_delay_line (
    .clk  (clk_line),
    .we   (in_valid),
    .waddr(write_addr_q),
    .wdata(in_beat.lane),
    .re   (in_valid),
    .raddr(write_addr_q - total_q),
    .rdata(read_word)
  );

  // ---------------------------------------------------------------------------
  // Framing control and derotation
  // ---------------------------------------------------------------------------
  logic                    emit_valid;
  sample_t   [  LANES-1:0] emit_lanes;
  logic      [PHASE_W-1:0] emit_phase;
  logic      [PHASE_W-1:0] emit_step;
  logic                    emit_sop;
  logic                    emit_eop;
  sym_desc_t               emit_desc;
  logic                    rotate_busy;

  ks_derot_framer_ctrl #(
    .REPLAY_MAX(REPLAY_MAX),
    .REPLAY_W  (ADDR_W)
  ) u_ctrl (
    .clk          (clk_core),
    .rst_n        (rst_n),
    .static_set   (static_set),
    .delayed_valid(delayed_valid_q),
    .delayed_lanes(read_word),
    .delayed_stamp(delayed_stamp_q),
    .start_request(start_request_q),
    .start_ctx    (start_ctx_q),
    .start_det    (start_det_q),
    .start_two_fp (start_two_fp_q),
    .stop_request (stop_request_q),
    .nsym_request (nsym_request_q),
    .nsym         (nsym_q),
    .rotate_busy  (rotate_busy),
    .framing      (framing),
    .replay       (replay),
    .emit_valid   (emit_valid),
    .emit_lanes   (emit_lanes),
    .emit_phase   (emit_phase),
    .emit_step    (emit_step),
    .emit_sop     (emit_sop),
    .emit_eop     (emit_eop),
    .emit_desc    (emit_desc)
  );

  ks_derot_framer_rotate u_rotate (
    .clk      (clk_core),
    .rst_n    (rst_n),
    .in_valid (emit_valid),
    .in_lanes (emit_lanes),
    .in_phase (emit_phase),
    .in_step  (emit_step),
    .in_sop   (emit_sop),
    .in_eop   (emit_eop),
    .in_desc  (emit_desc),
    .busy     (rotate_busy),
    .out_valid(out_valid),
    .out_beat (out_beat)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  if (LEAD_BEATS + (HELD_BACKOFF + LANES - 1) / LANES >= BASE_DEPTH) begin : g_lead_check
    $error("ks_derot_framer: the start delay at the largest held back-off does not fit the line");
  end

  if (BASE_DEPTH + CFG.nmax / LANES + 2 > DEPTH) begin : g_replay_check
    $error("ks_derot_framer: the delay line has no room to replay a longest window");
  end

  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_delayed_known : assert property (@(posedge clk) disable iff (!rst_n)
    delayed_valid_q |-> !$isunknown(read_word));

  a_delay_range : assert property (@(posedge clk) disable iff (!rst_n)
    delay_q >= addr_t'(LEAD_BEATS) && delay_q < addr_t'(BASE_DEPTH));

  a_total_range : assert property (@(posedge clk) disable iff (!rst_n)
    total_q >= addr_t'(LEAD_BEATS));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
