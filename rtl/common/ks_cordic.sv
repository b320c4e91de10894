// =============================================================================
// ks_cordic.sv
// Pipelined CORDIC, rotation or vectoring
// =============================================================================
module ks_cordic #(
  parameter int XY_W      = 16,
  parameter int Z_W       = 16,
  parameter int STAGES    = 14,
  parameter bit VECTORING = 0
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   in_valid,
  input  logic signed [XY_W-1:0] in_x,
  input  logic signed [XY_W-1:0] in_y,
  input  logic        [ Z_W-1:0] in_z,
  output logic                   out_valid,
  output logic signed [XY_W-1:0] out_x,
  output logic signed [XY_W-1:0] out_y,
  output logic        [ Z_W-1:0] out_z
);

  // ---------------------------------------------------------------------------
  // Internal formats
  // ---------------------------------------------------------------------------
  // Coordinates carry two integer guard bits for the sqrt(2) growth of a
  // full-scale corner and fraction bits against the rounding of the shifts.
  localparam int FRAC_G = $clog2(STAGES) + 2;
  localparam int W = XY_W + 2 + FRAC_G;
  localparam int ZG = $clog2(STAGES) + 2;
  localparam int ZI_W = Z_W + ZG;
  localparam int K_FRAC = XY_W + FRAC_G;
  localparam int PROD_W = XY_W + K_FRAC + 2;

  typedef logic signed [W-1:0] coord_t;
  typedef logic [ZI_W-1:0] angle_t;
  typedef logic signed [PROD_W-1:0] product_t;

  localparam real PI = 3.14159265358979323846;
  localparam angle_t QUARTER = angle_t'(1) << (ZI_W - 2);

  // atan(2^-i) in units of 2^-ZI_W turns
  function automatic angle_t atan_step(int i);
    return angle_t'(longint'($atan(2.0 ** (-i)) / (2.0 * PI) * (2.0 ** ZI_W)));
  endfunction

  // Inverse of the CORDIC gain after STAGES steps, in units of 2^-K_FRAC
  function automatic product_t inverse_gain();
    real gain;
    gain = 1.0;
    for (int i = 0; i < STAGES; i++) gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
    return product_t'(longint'((2.0 ** K_FRAC) / gain));
  endfunction

  localparam product_t K_Q = inverse_gain();
  localparam product_t K_ROUND = product_t'(1) <<< (K_FRAC - FRAC_G - 1);

  function automatic coord_t scale(logic signed [XY_W-1:0] value);
    product_t product;
    product = PROD_W'(value) * K_Q + K_ROUND;
    return coord_t'(product >>> (K_FRAC - FRAC_G));
  endfunction

  localparam logic signed [XY_W:0] OUT_MAX = (XY_W + 1)'((1 <<< (XY_W - 1)) - 1);
  localparam logic signed [XY_W:0] OUT_MIN = -(XY_W + 1)'(1 <<< (XY_W - 1));

  function automatic logic signed [XY_W-1:0] round_saturate(coord_t value);
    logic signed [W-FRAC_G-1:0] rounded;
    rounded = (W - FRAC_G)'((value + (coord_t'(1) <<< (FRAC_G - 1))) >>> FRAC_G);
    if (rounded > (W - FRAC_G)'(OUT_MAX)) return OUT_MAX[XY_W-1:0];
    if (rounded < (W - FRAC_G)'(OUT_MIN)) return OUT_MIN[XY_W-1:0];
    return rounded[XY_W-1:0];
  endfunction

  function automatic logic [Z_W-1:0] round_angle(angle_t value);
    return Z_W'((value + (angle_t'(1) << (ZG - 1))) >> ZG);
  endfunction

  angle_t atan_table[STAGES];

  for (genvar i = 0; i < STAGES; i++) begin : g_atan
    assign atan_table[i] = atan_step(i);
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [STAGES+1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[STAGES:0], in_valid};
  end

  assign out_valid = valid_q[STAGES+1];

  // ---------------------------------------------------------------------------
  // Gain compensation
  // ---------------------------------------------------------------------------
  coord_t scaled_x_q;
  coord_t scaled_y_q;
  angle_t start_z_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      scaled_x_q <= scale(in_x);
      scaled_y_q <= scale(in_y);
      start_z_q  <= {in_z, ZG'(0)};
    end
  end

  // ---------------------------------------------------------------------------
  // Quarter-turn pre-rotation
  // ---------------------------------------------------------------------------
  coord_t pre_x;
  coord_t pre_y;
  angle_t pre_z;

  if (VECTORING) begin : g_fold_vector
    // Left half-plane vectors are turned by a quarter towards the positive x axis
    always_comb begin
      pre_x = scaled_x_q;
      pre_y = scaled_y_q;
      pre_z = start_z_q;
      if (scaled_x_q < 0) begin
        if (scaled_y_q >= 0) begin
          pre_x = scaled_y_q;
          pre_y = -scaled_x_q;
          pre_z = start_z_q + QUARTER;
        end else begin
          pre_x = -scaled_y_q;
          pre_y = scaled_x_q;
          pre_z = start_z_q - QUARTER;
        end
      end
    end
  end else begin : g_fold_rotate
    // Angles beyond a quarter turn are reduced by a quarter-turn rotation
    always_comb begin
      pre_x = scaled_x_q;
      pre_y = scaled_y_q;
      pre_z = start_z_q;
      case (start_z_q[ZI_W-1-:2])
        2'b01: begin
          pre_x = -scaled_y_q;
          pre_y = scaled_x_q;
          pre_z = start_z_q - QUARTER;
        end
        2'b10: begin
          pre_x = scaled_y_q;
          pre_y = -scaled_x_q;
          pre_z = start_z_q + QUARTER;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  coord_t x_q      [STAGES];
  coord_t y_q      [STAGES];
  angle_t z_q      [STAGES];
  coord_t x_next   [STAGES];
  coord_t y_next   [STAGES];
  angle_t z_next   [STAGES];
  logic   rotate_up[STAGES];

  always_comb begin
    for (int i = 0; i < STAGES; i++) begin
      rotate_up[i] = VECTORING ? y_q[i][W-1] : !z_q[i][ZI_W-1];
      if (rotate_up[i]) begin
        x_next[i] = x_q[i] - (y_q[i] >>> i);
        y_next[i] = y_q[i] + (x_q[i] >>> i);
        z_next[i] = z_q[i] - atan_table[i];
      end else begin
        x_next[i] = x_q[i] + (y_q[i] >>> i);
        y_next[i] = y_q[i] - (x_q[i] >>> i);
        z_next[i] = z_q[i] + atan_table[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      x_q[0] <= pre_x;
      y_q[0] <= pre_y;
      z_q[0] <= pre_z;
    end
    for (int i = 1; i < STAGES; i++) begin
      if (valid_q[i]) begin
        x_q[i] <= x_next[i-1];
        y_q[i] <= y_next[i-1];
        z_q[i] <= z_next[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------
  logic signed [XY_W-1:0] out_x_q;
  logic signed [XY_W-1:0] out_y_q;
  logic        [ Z_W-1:0] out_z_q;

  always_ff @(posedge clk) begin
    if (valid_q[STAGES]) begin
      out_x_q <= round_saturate(x_next[STAGES-1]);
      out_y_q <= round_saturate(y_next[STAGES-1]);
      out_z_q <= round_angle(z_next[STAGES-1]);
    end
  end

  assign out_x = out_x_q;
  assign out_y = out_y_q;
  assign out_z = out_z_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  if (STAGES < 2 || FRAC_G < 2) begin : g_parameter_check
    $error("ks_cordic: STAGES must be 2 or more");
  end

  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_latency : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ##(STAGES + 2) out_valid);

  a_output_known : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> !$isunknown({out_x, out_y, out_z}));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
