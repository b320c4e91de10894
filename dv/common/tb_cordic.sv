// =============================================================================
// tb_cordic.sv
// CORDIC testbench against real-valued math
// =============================================================================
module tb_cordic #(
  parameter int XY_W   = 16,
  parameter int Z_W    = 16,
  parameter int STAGES = 14
);

  localparam int LATENCY = STAGES + 2;
  localparam int SAMPLES = 20000;
  localparam real PI = 3.14159265358979323846;
  localparam real FULL = 2.0 ** (XY_W - 1);
  localparam real TURN = 2.0 ** Z_W;

  // Error bounds, in output LSBs. The residual angle after the last stage is
  // at most atan(2^-(STAGES-1)), which is what the magnitude term covers.
  localparam real RESIDUAL = 2.0 ** (-(STAGES - 1));
  localparam real XY_BOUND = 1.5;
  localparam real ANGLE_BOUND = 1.5;

  logic                   clk;
  logic                   rst_n;
  logic                   in_valid;
  logic signed [XY_W-1:0] in_x;
  logic signed [XY_W-1:0] in_y;
  logic        [ Z_W-1:0] in_z;

  logic                   rot_valid;
  logic signed [XY_W-1:0] rot_x;
  logic signed [XY_W-1:0] rot_y;
  logic        [ Z_W-1:0] rot_z;

  logic                   vec_valid;
  logic signed [XY_W-1:0] vec_x;
  logic signed [XY_W-1:0] vec_y;
  logic        [ Z_W-1:0] vec_z;

  ks_cordic #(
    .XY_W     (XY_W),
    .Z_W      (Z_W),
    .STAGES   (STAGES),
    .VECTORING(1'b0)
  ) u_rotate (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_x     (in_x),
    .in_y     (in_y),
    .in_z     (in_z),
    .out_valid(rot_valid),
    .out_x    (rot_x),
    .out_y    (rot_y),
    .out_z    (rot_z)
  );

  ks_cordic #(
    .XY_W     (XY_W),
    .Z_W      (Z_W),
    .STAGES   (STAGES),
    .VECTORING(1'b1)
  ) u_vector (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_x     (in_x),
    .in_y     (in_y),
    .in_z     (in_z),
    .out_valid(vec_valid),
    .out_x    (vec_x),
    .out_y    (vec_y),
    .out_z    (vec_z)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  typedef struct {
    real    x;
    real    y;
    real    z;
    longint cycle;
  } sample_t;

  sample_t sent      [$];
  sample_t vec_sent  [$];
  longint  cycle;
  int      errors;
  int      checked;
  real     worst_xy;
  real     worst_abs;
  real     worst_mag;
  real     worst_vz;

  function automatic real saturate(real value);
    if (value > FULL - 1.0) return FULL - 1.0;
    if (value < -FULL) return -FULL;
    return value;
  endfunction

  // Angle difference in LSBs, folded into half a turn
  function automatic real angle_error(real got, real want);
    real diff;
    diff = got - want;
    while (diff > TURN / 2.0) diff = diff - TURN;
    while (diff < -TURN / 2.0) diff = diff + TURN;
    return diff < 0.0 ? -diff : diff;
  endfunction

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    sample_t s;
    real     theta;
    real     magnitude;
    real     want_x;
    real     want_y;
    real     want_z;
    real     error_x;
    real     error_y;
    real     error_z;
    real     bound;

    if (rst_n && in_valid) begin
      s.x     = real'(in_x);
      s.y     = real'(in_y);
      s.z     = real'(in_z);
      s.cycle = cycle;
      sent.push_back(s);
      vec_sent.push_back(s);
    end

    if (rst_n && rot_valid) begin
      s = sent.pop_front();
      if (cycle - s.cycle != LATENCY) begin
        $error("rotate: latency %0d", cycle - s.cycle);
        errors++;
      end
      theta     = 2.0 * PI * s.z / TURN;
      magnitude = $sqrt(s.x * s.x + s.y * s.y);
      want_x    = saturate(s.x * $cos(theta) - s.y * $sin(theta));
      want_y    = saturate(s.x * $sin(theta) + s.y * $cos(theta));
      error_x   = absolute(real'(rot_x) - want_x);
      error_y   = absolute(real'(rot_y) - want_y);
      bound     = XY_BOUND + magnitude * RESIDUAL;
      if (error_x > bound || error_y > bound) begin
        $error("rotate: (%0d, %0d) by %0d gave (%0d, %0d), want (%.1f, %.1f)", int'(s.x),
               int'(s.y), int'(s.z), rot_x, rot_y, want_x, want_y);
        errors++;
      end
      if (error_x > worst_abs) worst_abs = error_x;
      if (error_y > worst_abs) worst_abs = error_y;
      if (error_x - magnitude * RESIDUAL > worst_xy) worst_xy = error_x - magnitude * RESIDUAL;
      if (error_y - magnitude * RESIDUAL > worst_xy) worst_xy = error_y - magnitude * RESIDUAL;
      error_z = angle_error(real'(rot_z), 0.0);
      if (error_z > TURN * RESIDUAL / (2.0 * PI) + ANGLE_BOUND) begin
        $error("rotate: residual angle %0d", rot_z);
        errors++;
      end
      checked++;
    end

    if (rst_n && vec_valid) begin
      s = vec_sent.pop_front();
      if (cycle - s.cycle != LATENCY) begin
        $error("vector: latency %0d", cycle - s.cycle);
        errors++;
      end
      magnitude = $sqrt(s.x * s.x + s.y * s.y);
      want_x    = saturate(magnitude);
      want_z    = s.z + TURN * $atan2(s.y, s.x) / (2.0 * PI);
      error_x   = absolute(real'(vec_x) - want_x);
      error_y   = absolute(real'(vec_y));
      if (error_x > XY_BOUND + 1.0 || error_y > XY_BOUND + magnitude * RESIDUAL) begin
        $error("vector: (%0d, %0d) gave magnitude %0d and y %0d, want %.1f", int'(s.x), int'(s.y),
               vec_x, vec_y, want_x);
        errors++;
      end
      if (error_x > worst_mag) worst_mag = error_x;
      // Angles of tiny vectors are not defined to the output precision
      if (magnitude >= 64.0) begin
        error_z = angle_error(real'(vec_z), want_z);
        bound   = ANGLE_BOUND + TURN * (RESIDUAL + 2.0 / magnitude) / (2.0 * PI);
        if (error_z > bound) begin
          $error("vector: (%0d, %0d) from %0d gave angle %0d, want %.1f", int'(s.x), int'(s.y),
                 int'(s.z), vec_z, want_z);
          errors++;
        end
        if (magnitude > FULL / 4.0 && error_z > worst_vz) worst_vz = error_z;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive(int x, int y, int z);
    @(negedge clk);
    in_valid = 1'b1;
    in_x     = XY_W'(x);
    in_y     = XY_W'(y);
    in_z     = Z_W'(z);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_x     = 'x;
      in_y     = 'x;
      in_z     = 'x;
    end
  endtask

  int scale_bits;

  initial begin
    errors    = 0;
    checked   = 0;
    cycle     = 0;
    worst_xy  = 0.0;
    worst_abs = 0.0;
    worst_mag = 0.0;
    worst_vz  = 0.0;
    in_valid  = 1'b0;
    rst_n     = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Corners and axes at every octant
    for (int k = 0; k < 16; k++) begin
      drive(-(1 << (XY_W - 1)), -(1 << (XY_W - 1)), k << (Z_W - 4));
      drive((1 << (XY_W - 1)) - 1, (1 << (XY_W - 1)) - 1, k << (Z_W - 4));
      drive((1 << (XY_W - 1)) - 1, -(1 << (XY_W - 1)), (k << (Z_W - 4)) + 1);
      drive(-(1 << (XY_W - 1)), 0, k << (Z_W - 4));
      drive(0, -(1 << (XY_W - 1)), (k << (Z_W - 4)) - 1);
      drive(12345, 0, k << (Z_W - 3));
      drive(0, 0, k);
    end
    idle(5);

    // Random values at random scales, back to back and with gaps
    for (int n = 0; n < SAMPLES; n++) begin
      scale_bits = $urandom_range(XY_W, 4);
      drive(int'($urandom_range((1 << scale_bits) - 1)) - (1 << (scale_bits - 1)),
            int'($urandom_range((1 << scale_bits) - 1)) - (1 << (scale_bits - 1)),
            int'($urandom_range((1 << Z_W) - 1)));
      if ($urandom_range(9) == 0) idle($urandom_range(3, 1));
    end
    idle(LATENCY + 2);

    if (sent.size() != 0 || vec_sent.size() != 0) begin
      $error("cordic: %0d results missing", sent.size() + vec_sent.size());
      errors++;
    end
    $display("cordic: %0d results; worst error x/y %.2f (%.2f over the residual term)", checked,
             worst_abs, worst_xy);
    $display("cordic: worst magnitude error %.2f, angle error %.2f above a quarter scale (LSB)",
             worst_mag, worst_vz);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
