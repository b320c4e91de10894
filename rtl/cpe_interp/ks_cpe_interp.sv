// =============================================================================
// ks_cpe_interp.sv
// CPE and trajectory interpolator
// =============================================================================
module ks_cpe_interp
  import ks_pkg::*;
#(
  parameter cfg_t CFG         = CFG_NOBUF,
  parameter type  PILOT_REQ_T = pilot_req_t,
  parameter type  PILOT_RSP_T = pilot_rsp_t
) (
  input  logic                      clk,
  input  logic                      rst_n,
  // Only the symbol size, prefix and pilot count are read here
  // verilator lint_off UNUSEDSIGNAL
  input  static_set_t               static_set,
  // verilator lint_on UNUSEDSIGNAL
  input  ctx_array_t                ctx_state,
  input  logic                      avail_valid,
  output logic                      avail_ready,
  input  sym_avail_t                avail,
  output logic                      pilot_req_valid,
  output PILOT_REQ_T                pilot_req,
  input  logic                      pilot_rsp_valid,
  input  PILOT_RSP_T                pilot_rsp,
  output logic                      release_valid,
  output logic        [ENTRY_W-1:0] release_entry,
  output logic                      traj_valid,
  input  logic                      traj_ready,
  output traj_t                     traj,
  output logic                      busy
);

  localparam int DEPTH = 4;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic                      cpe_valid;
  sym_desc_t                 cpe_desc;
  logic        [ANGLE_W-1:0] cpe_angle;
  logic        [COUNT_W-1:0] queued;
  logic                      job_valid;
  logic                      job_ready;
  sym_desc_t                 job_desc;
  logic        [ANGLE_W-1:0] job_phase;
  logic signed [ANGLE_W-1:0] job_step_prev;
  logic signed [ANGLE_W-1:0] job_step_next;
  logic        [        1:0] job_q_half;
  logic                      front_busy;
  logic                      track_busy;
  logic                      comp_busy;

  // ---------------------------------------------------------------------------
  // Pilot correlation and angle
  // ---------------------------------------------------------------------------
  ks_cpe_interp_front #(
    .DEPTH      (DEPTH),
    .COUNT_W    (COUNT_W),
    .PILOT_REQ_T(PILOT_REQ_T),
    .PILOT_RSP_T(PILOT_RSP_T)
  ) u_front (
    .clk            (clk),
    .rst_n          (rst_n),
    .pilot_count    (static_set.pilot_count),
    .ctx_state      (ctx_state),
    .avail_valid    (avail_valid),
    .avail_ready    (avail_ready),
    .avail          (avail),
    .pilot_req_valid(pilot_req_valid),
    .pilot_req      (pilot_req),
    .pilot_rsp_valid(pilot_rsp_valid),
    .pilot_rsp      (pilot_rsp),
    .release_valid  (release_valid),
    .release_entry  (release_entry),
    .queued         (queued),
    .cpe_valid      (cpe_valid),
    .cpe_desc       (cpe_desc),
    .cpe_angle      (cpe_angle),
    .busy           (front_busy)
  );

  // ---------------------------------------------------------------------------
  // Steps and build rule
  // ---------------------------------------------------------------------------
  ks_cpe_interp_track #(
    .CFG    (CFG),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
  ) u_track (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctx_state    (ctx_state),
    .cpe_valid    (cpe_valid),
    .cpe_desc     (cpe_desc),
    .cpe_angle    (cpe_angle),
    .queued       (queued),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job_desc     (job_desc),
    .job_phase    (job_phase),
    .job_step_prev(job_step_prev),
    .job_step_next(job_step_next),
    .job_q_half   (job_q_half),
    .busy         (track_busy)
  );

  // ---------------------------------------------------------------------------
  // Components
  // ---------------------------------------------------------------------------
  ks_cpe_interp_comp u_comp (
    .clk          (clk),
    .rst_n        (rst_n),
    .log2n        (static_set.log2n),
    .cp_quarter   (static_set.cp_quarter),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job_desc     (job_desc),
    .job_phase    (job_phase),
    .job_step_prev(job_step_prev),
    .job_step_next(job_step_next),
    .job_q_half   (job_q_half),
    .traj_valid   (traj_valid),
    .traj_ready   (traj_ready),
    .traj         (traj),
    .busy         (comp_busy)
  );

  assign busy = front_busy || track_busy || comp_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_traj_stable : assert property (@(posedge clk) disable iff (!rst_n)
    traj_valid && !traj_ready |=> traj_valid && $stable(traj));

  a_controls_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({pilot_req_valid, release_valid, traj_valid, busy}));

  a_ready_known : assert property (@(posedge clk) disable iff (!rst_n)
    avail_valid |-> !$isunknown(avail_ready));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
