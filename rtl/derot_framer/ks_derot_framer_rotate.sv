// =============================================================================
// ks_derot_framer_rotate.sv
// Four CORDIC derotators and the frame output
// =============================================================================
module ks_derot_framer_rotate
  import ks_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      in_valid,
  input  sample_t     [  LANES-1:0] in_lanes,
  input  logic        [PHASE_W-1:0] in_phase,
  input  logic        [PHASE_W-1:0] in_step,
  input  logic                      in_sop,
  input  logic                      in_eop,
  input  sym_desc_t                 in_desc,
  output logic                      busy,
  output logic                      out_valid,
  output frame_beat_t               out_beat
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // The CORDIC works on two more fraction bits than the samples carry
  localparam int GUARD = 2;
  localparam int XY_W = SAMPLE_W + GUARD;
  localparam int Z_W = ANGLE_W;
  localparam int STAGES = 14;
  localparam int LATENCY = STAGES + 2;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [XY_W-1:0] coord_t;
  typedef logic signed [XY_W:0] rounded_t;
  typedef logic signed [SAMPLE_W-1:0] value_t;

  typedef struct packed {
    logic      sop;
    logic      eop;
    sym_desc_t desc;
  } meta_t;

  // ---------------------------------------------------------------------------
  // Lane angles
  // ---------------------------------------------------------------------------
  // Lane l is derotated by the NCO phase plus l steps, rounded to 16 bits
  function automatic logic [Z_W-1:0] derotation(phase_t phase);
    logic [Z_W-1:0] rounded;
    rounded = phase[PHASE_W-1-:Z_W] + Z_W'(phase[PHASE_W-Z_W-1]);
    return -rounded;
  endfunction

  phase_t [LANES-1:0]          lane_phase;
  logic   [LANES-1:0][Z_W-1:0] angle_q;
  coord_t [LANES-1:0]          x_q;
  coord_t [LANES-1:0]          y_q;
  meta_t                       meta_in_q;
  logic                        valid_in_q;

  always_comb begin
    lane_phase[0] = in_phase;
    lane_phase[1] = in_phase + in_step;
    lane_phase[2] = in_phase + (in_step << 1);
    lane_phase[3] = in_phase + (in_step << 1) + in_step;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_q    <= '0;
      x_q        <= '0;
      y_q        <= '0;
      meta_in_q  <= '0;
      valid_in_q <= 1'b0;
    end else begin
      valid_in_q <= in_valid;
      if (in_valid) begin
        for (int l = 0; l < LANES; l++) begin
          angle_q[l] <= derotation(lane_phase[l]);
          x_q[l]     <= coord_t'(in_lanes[l].i) <<< GUARD;
          y_q[l]     <= coord_t'(in_lanes[l].q) <<< GUARD;
        end
        meta_in_q <= '{sop: in_sop, eop: in_eop, desc: in_desc};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotators
  // ---------------------------------------------------------------------------
  logic   [LANES-1:0]          rotated_valid;
  coord_t [LANES-1:0]          rotated_x;
  coord_t [LANES-1:0]          rotated_y;

  // verilator lint_off UNUSEDSIGNAL
  // The residual angle of a rotation is not needed
  logic   [LANES-1:0][Z_W-1:0] residual;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ks_cordic #(
      .XY_W     (XY_W),
      .Z_W      (Z_W),
      .STAGES   (STAGES),
      .VECTORING(1'b0)
    ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_in_q),
      .in_x     (x_q[l]),
      .in_y     (y_q[l]),
      .in_z     (angle_q[l]),
      .out_valid(rotated_valid[l]),
      .out_x    (rotated_x[l]),
      .out_y    (rotated_y[l]),
      .out_z    (residual[l])
    );
  end

  // Beat flags and descriptor follow the rotators at their fixed latency
  meta_t [LATENCY-1:0] meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) meta_q <= '0;
    else meta_q <= {meta_q[LATENCY-2:0], meta_in_q};
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  function automatic value_t round_saturate(coord_t value);
    rounded_t rounded;
    rounded = (rounded_t'(value) + rounded_t'(1 << (GUARD - 1))) >>> GUARD;
    if (rounded > rounded_t'((1 << (SAMPLE_W - 1)) - 1)) return value_t'((1 << (SAMPLE_W - 1)) - 1);
    if (rounded < -rounded_t'(1 << (SAMPLE_W - 1))) return value_t'(-(1 << (SAMPLE_W - 1)));
    return value_t'(rounded);
  endfunction

  logic        out_valid_q;
  frame_beat_t out_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_beat_q  <= '0;
    end else begin
      out_valid_q <= rotated_valid[0];
      if (rotated_valid[0]) begin
        for (int l = 0; l < LANES; l++) begin
          out_beat_q.lane[l].i <= round_saturate(rotated_x[l]);
          out_beat_q.lane[l].q <= round_saturate(rotated_y[l]);
        end
        out_beat_q.sop  <= meta_q[LATENCY-1].sop;
        out_beat_q.eop  <= meta_q[LATENCY-1].eop;
        out_beat_q.desc <= meta_q[LATENCY-1].desc;
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_beat  = out_beat_q;

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------
  logic [LATENCY:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight_q <= '0;
    else in_flight_q <= {in_flight_q[LATENCY-1:0], in_valid};
  end

  assign busy = |in_flight_q || out_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_lanes_together : assert property (@(posedge clk) disable iff (!rst_n)
    &rotated_valid || !(|rotated_valid));

  a_latency : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ##(LATENCY + 2) out_valid);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
