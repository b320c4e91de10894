// =============================================================================
// ks_cpe_interp_front.sv
// Pilot correlation and CPE angle per symbol
// =============================================================================
module ks_cpe_interp_front
  import ks_pkg::*;
#(
  parameter int  DEPTH       = 4,
  parameter int  COUNT_W     = $clog2(DEPTH + 1),
  parameter type PILOT_REQ_T = pilot_req_t,
  parameter type PILOT_RSP_T = pilot_rsp_t
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic       [        5:0] pilot_count,
  input  ctx_array_t               ctx_state,
  input  logic                     avail_valid,
  output logic                     avail_ready,
  input  sym_avail_t               avail,
  output logic                     pilot_req_valid,
  output PILOT_REQ_T               pilot_req,
  input  logic                     pilot_rsp_valid,
  input  PILOT_RSP_T               pilot_rsp,
  output logic                     release_valid,
  output logic       [ENTRY_W-1:0] release_entry,
  input  logic       [COUNT_W-1:0] queued,
  output logic                     cpe_valid,
  output sym_desc_t                cpe_desc,
  output logic       [ANGLE_W-1:0] cpe_angle,
  output logic                     busy
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int GROUP_W = $clog2(PILOT_GROUPS);
  localparam int PROD_W = 2 * BIN_W + 1;
  localparam int PAIR_W = PROD_W + 1;
  localparam int GROUP_SUM_W = PROD_W + 2;
  localparam int ACC_W = GROUP_SUM_W + GROUP_W;
  localparam int POS_W = $clog2(ACC_W);
  localparam int VEC_W = 18;
  localparam int VEC_STAGES = 16;
  localparam int VEC_TOP = VEC_W - 3;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [GROUP_SUM_W-1:0] group_sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic [LANES-1:0]   lanes;
    logic [ENTRY_W-1:0] entry;
  } request_t;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  // A symbol is taken only when its angle is sure of a place downstream,
  // because the vectoring pipeline cannot stall. Symbols of an aborted
  // context go ahead without coefficients so that they drain, and their
  // pilots then count as zero because the coefficients may never have been
  // written.
  logic               active;
  logic               accept;
  logic               pending_ready;
  logic               pending_valid;
  logic [COUNT_W-1:0] in_flight;
  logic [  COUNT_W:0] held;
  logic               coef_ok;
  logic [GROUP_W-1:0] group;
  logic [GROUP_W-1:0] last_group;
  logic [GROUP_W-1:0] groups_needed;
  logic [  CTX_W-1:0] req_ctx;
  logic [ENTRY_W-1:0] req_entry;
  logic               req_coefs;

  assign held        = {1'b0, in_flight} + {1'b0, queued};
  assign coef_ok     = ctx_state[avail.desc.ctx].coef_ready || ctx_state[avail.desc.ctx].aborted;
  assign avail_ready = !active && pending_ready && coef_ok && held < (COUNT_W + 1)'(DEPTH);
  assign accept      = avail_valid && avail_ready;

  // Groups of four, at least one and at most eight
  always_comb begin
    if (pilot_count > 6'd32) groups_needed = GROUP_W'(PILOT_GROUPS - 1);
    else if (pilot_count == 6'd0) groups_needed = '0;
    else groups_needed = GROUP_W'((pilot_count - 6'd1) >> 2);
  end

  ks_fifo #(
    .T    (sym_desc_t),
    .DEPTH(DEPTH)
  ) u_pending (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (accept),
    .in_ready (pending_ready),
    .in_data  (avail.desc),
    .out_valid(pending_valid),
    .out_ready(cpe_valid),
    .out_data (cpe_desc),
    .count    (in_flight)
  );

  // ---------------------------------------------------------------------------
  // Pilot requests
  // ---------------------------------------------------------------------------
  request_t request;
  request_t request_d1;
  request_t request_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      group      <= '0;
      last_group <= '0;
      req_ctx    <= '0;
      req_entry  <= '0;
      req_coefs  <= 1'b0;
    end else if (accept) begin
      active     <= groups_needed != '0;
      group      <= GROUP_W'(1);
      last_group <= groups_needed;
      req_ctx    <= avail.desc.ctx;
      req_entry  <= avail.entry;
      req_coefs  <= ctx_state[avail.desc.ctx].coef_ready;
    end else if (active) begin
      group <= group + 1'b1;
      if (group == last_group) active <= 1'b0;
    end
  end

  // The first group is requested in the cycle that takes the symbol, and the
  // others follow from the registers
  logic [GROUP_W-1:0] now_group;
  logic [GROUP_W-1:0] now_last;
  logic [  CTX_W-1:0] now_ctx;
  logic [ENTRY_W-1:0] now_entry;
  logic               now_coefs;

  always_comb begin
    if (accept) begin
      now_group = '0;
      now_last  = groups_needed;
      now_ctx   = avail.desc.ctx;
      now_entry = avail.entry;
      now_coefs = ctx_state[avail.desc.ctx].coef_ready;
    end else begin
      now_group = group;
      now_last  = last_group;
      now_ctx   = req_ctx;
      now_entry = req_entry;
      now_coefs = req_coefs;
    end
  end

  assign pilot_req_valid = active || accept;
  assign pilot_req       = '{ctx: now_ctx, entry: now_entry, group: 3'(now_group)};

  always_comb begin
    request.valid = active || accept;
    request.first = now_group == '0;
    request.last  = now_group == now_last;
    request.entry = now_entry;
    for (int l = 0; l < LANES; l++) begin
      request.lanes[l] = now_coefs && 6'({now_group, 2'(l)}) < pilot_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_d1 <= '0;
      request_d2 <= '0;
    end else begin
      request_d1 <= request;
      request_d2 <= request_d1;
    end
  end

  // ---------------------------------------------------------------------------
  // Products r_k c_k
  // ---------------------------------------------------------------------------
  prod_t            prod_i_q    [  LANES];
  prod_t            prod_q_q    [  LANES];
  pair_t            pair_i_q    [LANES/2];
  pair_t            pair_q_q    [LANES/2];
  group_sum_t       group_i_q;
  group_sum_t       group_q_q;
  acc_t             acc_i_q;
  acc_t             acc_q_q;
  logic       [2:0] stage_valid;
  logic       [2:0] stage_first;
  logic       [2:0] stage_last;
  logic             acc_done_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (request_d2.lanes[l]) begin
        prod_i_q[l] <= pilot_rsp.pilot[l].i * pilot_rsp.coef[l].i -
          pilot_rsp.pilot[l].q * pilot_rsp.coef[l].q;
        prod_q_q[l] <= pilot_rsp.pilot[l].i * pilot_rsp.coef[l].q +
          pilot_rsp.pilot[l].q * pilot_rsp.coef[l].i;
      end else begin
        prod_i_q[l] <= '0;
        prod_q_q[l] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < LANES / 2; p++) begin
      pair_i_q[p] <= PAIR_W'(prod_i_q[2*p]) + PAIR_W'(prod_i_q[2*p+1]);
      pair_q_q[p] <= PAIR_W'(prod_q_q[2*p]) + PAIR_W'(prod_q_q[2*p+1]);
    end
    group_i_q <= GROUP_SUM_W'(pair_i_q[0]) + GROUP_SUM_W'(pair_i_q[1]);
    group_q_q <= GROUP_SUM_W'(pair_q_q[0]) + GROUP_SUM_W'(pair_q_q[1]);
    if (stage_valid[2]) begin
      acc_i_q <= stage_first[2] ? ACC_W'(group_i_q) : acc_i_q + ACC_W'(group_i_q);
      acc_q_q <= stage_first[2] ? ACC_W'(group_q_q) : acc_q_q + ACC_W'(group_q_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid   <= '0;
      stage_first   <= '0;
      stage_last    <= '0;
      acc_done_q    <= 1'b0;
      release_valid <= 1'b0;
      release_entry <= '0;
    end else begin
      stage_valid   <= {stage_valid[1:0], request_d2.valid};
      stage_first   <= {stage_first[1:0], request_d2.first};
      stage_last    <= {stage_last[1:0], request_d2.last};
      acc_done_q    <= stage_valid[2] && stage_last[2];
      release_valid <= request_d2.valid && request_d2.last;
      release_entry <= request_d2.entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  // The sum is shifted down until its larger part fits below bit VEC_TOP,
  // which keeps the angle resolution of the vectoring stages.
  acc_t                    magnitude_i;
  acc_t                    magnitude_q;
  acc_t                    ones;
  logic        [POS_W-1:0] leading;
  logic        [POS_W-1:0] shift_q;
  acc_t                    norm_i_q;
  acc_t                    norm_q_q;
  logic                    norm_valid_q;
  logic                    vec_valid_q;
  logic signed [VEC_W-1:0] vec_x_q;
  logic signed [VEC_W-1:0] vec_y_q;

  assign magnitude_i = acc_i_q < 0 ? -acc_i_q : acc_i_q;
  assign magnitude_q = acc_q_q < 0 ? -acc_q_q : acc_q_q;
  assign ones        = magnitude_i | magnitude_q;

  always_comb begin
    leading = '0;
    for (int b = 0; b < ACC_W; b++) begin
      if (ones[b]) leading = POS_W'(b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
      vec_valid_q  <= 1'b0;
    end else begin
      norm_valid_q <= acc_done_q;
      vec_valid_q  <= norm_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_done_q) begin
      norm_i_q <= acc_i_q;
      norm_q_q <= acc_q_q;
      shift_q  <= leading > POS_W'(VEC_TOP) ? leading - POS_W'(VEC_TOP) : '0;
    end
    if (norm_valid_q) begin
      vec_x_q <= VEC_W'(norm_i_q >>> shift_q);
      vec_y_q <= VEC_W'(norm_q_q >>> shift_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Angle
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Only the angle of the vectoring result is used
  logic signed [VEC_W-1:0] vec_magnitude;
  logic signed [VEC_W-1:0] vec_residual;
  // verilator lint_on UNUSEDSIGNAL

  ks_cordic #(
    .XY_W     (VEC_W),
    .Z_W      (ANGLE_W),
    .STAGES   (VEC_STAGES),
    .VECTORING(1'b1)
  ) u_vector (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (vec_valid_q),
    .in_x     (vec_x_q),
    .in_y     (vec_y_q),
    .in_z     ('0),
    .out_valid(cpe_valid),
    .out_x    (vec_magnitude),
    .out_y    (vec_residual),
    .out_z    (cpe_angle)
  );

  assign busy = active || in_flight != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_avail_stable : assert property (@(posedge clk) disable iff (!rst_n)
    avail_valid && !avail_ready |=> avail_valid && $stable(avail));

  a_response_timing : assert property (@(posedge clk) disable iff (!rst_n)
    pilot_req_valid |-> ##2 pilot_rsp_valid);

  a_response_expected : assert property (@(posedge clk) disable iff (!rst_n)
    pilot_rsp_valid |-> request_d2.valid);

  a_credit : assert property (@(posedge clk) disable iff (!rst_n)
    held <= (COUNT_W + 1)'(DEPTH));

  a_angle_expected : assert property (@(posedge clk) disable iff (!rst_n)
    cpe_valid |-> pending_valid);

  a_group_range : assert property (@(posedge clk) disable iff (!rst_n)
    active |-> group <= last_group && group != '0);

  a_one_symbol : assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> !active);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
