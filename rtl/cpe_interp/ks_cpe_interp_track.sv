// =============================================================================
// ks_cpe_interp_track.sv
// CPE steps and the trajectory rule per symbol
// =============================================================================
module ks_cpe_interp_track
  import ks_pkg::*;
#(
  parameter cfg_t CFG     = CFG_NOBUF,
  parameter int   DEPTH   = 4,
  parameter int   COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  ctx_array_t                ctx_state,
  input  logic                      cpe_valid,
  input  sym_desc_t                 cpe_desc,
  input  logic        [ANGLE_W-1:0] cpe_angle,
  output logic        [COUNT_W-1:0] queued,
  output logic                      job_valid,
  input  logic                      job_ready,
  output sym_desc_t                 job_desc,
  output logic        [ANGLE_W-1:0] job_phase,
  output logic signed [ANGLE_W-1:0] job_step_prev,
  output logic signed [ANGLE_W-1:0] job_step_next,
  output logic        [        1:0] job_q_half,
  output logic                      busy
);

  typedef struct packed {
    sym_desc_t          desc;
    logic [ANGLE_W-1:0] angle;
  } cpe_t;

  // ---------------------------------------------------------------------------
  // Angle queue
  // ---------------------------------------------------------------------------
  // The two oldest angles sit in registers so that a symbol can see the CPE
  // of its successor in the buffered build. An angle goes straight to them
  // when the FIFO is empty.
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_push;
  logic fifo_pop;
  cpe_t fifo_head;
  cpe_t arriving;
  cpe_t incoming;
  logic bypass;
  logic move_up;
  cpe_t head;
  cpe_t next;
  logic head_valid;
  logic next_valid;
  logic issue;

  assign arriving = '{desc: cpe_desc, angle: cpe_angle};

  ks_fifo #(
    .T    (cpe_t),
    .DEPTH(DEPTH)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fifo_push),
    .in_ready (fifo_ready),
    .in_data  (arriving),
    .out_valid(fifo_valid),
    .out_ready(fifo_pop),
    .out_data (fifo_head),
    .count    (queued)
  );

  // Slots left after this cycle's issue decide whether the oldest waiting
  // angle moves up
  logic [1:0] held;
  logic [1:0] held_after;

  assign held       = 2'(head_valid) + 2'(next_valid);
  assign held_after = held - 2'(issue);
  assign fifo_pop   = fifo_valid && held_after < 2'd2;
  assign bypass     = cpe_valid && !fifo_valid && held_after < 2'd2;
  assign fifo_push  = cpe_valid && !bypass;
  assign move_up    = fifo_pop || bypass;
  assign incoming   = fifo_valid ? fifo_head : arriving;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      next_valid <= 1'b0;
    end else begin
      head_valid <= held_after != 2'd0 || move_up;
      next_valid <= held_after == 2'd2 || (held_after == 2'd1 && move_up);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      head <= next_valid ? next : incoming;
      if (next_valid && move_up) next <= incoming;
    end else begin
      if (!head_valid && move_up) head <= incoming;
      else if (head_valid && !next_valid && move_up) next <= incoming;
    end
  end

  // ---------------------------------------------------------------------------
  // Rule of the head symbol
  // ---------------------------------------------------------------------------
  // The context also carries settings of other units
  // verilator lint_off UNUSEDSIGNAL
  ctx_state_t               state;
  // verilator lint_on UNUSEDSIGNAL
  logic                     is_header;
  logic                     framed_last;
  logic                     count_known;
  logic                     known_last;
  logic                     successor;
  logic                     use_next;
  logic                     decided;
  logic       [ANGLE_W-1:0] previous    [CONTEXTS];
  logic       [ NSYM_W-1:0] next_index;

  assign state = ctx_state[head.desc.ctx];
  assign is_header = head.desc.kind == SYM_HEADER;
  assign framed_last = state.framing_done && head.desc.index >= state.last_framed;
  assign next_index = head.desc.index + 1'b1;
  assign successor   = next_valid && next.desc.ctx == head.desc.ctx &&
    next.desc.kind == SYM_DATA && next.desc.index == next_index;

  // The header always has a successor unless framing stopped behind it. A
  // data symbol waits for the decoded count, which marks the packet's last.
  assign count_known = is_header || state.hdr_done;
  assign known_last  = state.aborted || framed_last ||
    (!is_header && (!state.hdr_ok || head.desc.index >= state.nsym));

  always_comb begin
    use_next = 1'b0;
    decided  = 1'b1;
    if (CFG.buffered && !state.aborted) begin
      if (!count_known) begin
        decided = 1'b0;
      end else if (!known_last) begin
        // A later symbol that is not the successor means this one ended the
        // stored part of the packet, so it takes the no-buffer rule.
        decided  = next_valid;
        use_next = successor;
      end
    end
  end

  assign job_valid     = head_valid && decided;
  assign issue         = job_valid && job_ready;
  assign job_desc      = head.desc;
  assign job_phase     = head.angle;
  assign job_step_prev = is_header ? head.angle : head.angle - previous[head.desc.ctx];
  assign job_step_next = use_next ? next.angle - head.angle : '0;
  assign job_q_half    = state.set.q_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) previous[c] <= '0;
    end else if (issue) begin
      previous[head.desc.ctx] <= head.angle;
    end
  end

  assign busy = head_valid || queued != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_queue_room : assert property (@(posedge clk) disable iff (!rst_n)
    cpe_valid |-> fifo_ready);

  a_queue_behind_head : assert property (@(posedge clk) disable iff (!rst_n)
    fifo_valid |-> head_valid);

  a_next_behind_head : assert property (@(posedge clk) disable iff (!rst_n)
    next_valid |-> head_valid);

  a_job_stable : assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(job_desc) && $stable(job_phase));

  a_no_full_pilot : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> head.desc.kind != SYM_FULL_PILOT);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
