// =============================================================================
// tb_recip.sv
// Reciprocal testbench against exact math
// =============================================================================
module tb_recip #(
  parameter int IN_W  = 32,
  parameter int OUT_W = 16
);

  localparam int LATENCY = 6;
  localparam int SAMPLES = 30000;

  // Relative error limit and mantissa range of the result
  localparam real LIMIT = 2.0 ** (-(OUT_W - 2));
  localparam int MANT_LOW = 1 << (OUT_W - 2);
  localparam int MANT_HIGH = 1 << (OUT_W - 1);

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic [ IN_W-1:0] in_value;
  logic             out_valid;
  logic [OUT_W-1:0] out_mant;
  logic [      5:0] out_exp;

  ks_recip #(
    .IN_W (IN_W),
    .OUT_W(OUT_W)
  ) u_recip (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_value (in_value),
    .out_valid(out_valid),
    .out_mant (out_mant),
    .out_exp  (out_exp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  typedef struct {
    longint value;
    longint cycle;
  } sample_t;

  sample_t sent    [$];
  longint  cycle;
  int      errors;
  int      checked;
  real     worst;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    sample_t s;
    real     exact;
    real     result;
    real     relative;

    if (rst_n && in_valid) begin
      s.value = longint'(in_value);
      s.cycle = cycle;
      sent.push_back(s);
    end

    if (rst_n && out_valid) begin
      s = sent.pop_front();
      if (cycle - s.cycle != LATENCY) begin
        $error("recip: latency %0d", cycle - s.cycle);
        errors++;
      end
      if (s.value == 0) begin
        if (out_mant !== '1 || out_exp !== '0) begin
          $error("recip: zero gave %h, %0d", out_mant, out_exp);
          errors++;
        end
      end else begin
        exact    = 1.0 / real'(s.value);
        result   = real'(out_mant) * 2.0 ** (-(OUT_W - 1)) * 2.0 ** (-real'(out_exp));
        relative = (result - exact) / exact;
        if (relative < 0.0) relative = -relative;
        if (relative > worst) worst = relative;
        if (relative >= LIMIT || out_mant <= MANT_LOW || out_mant > MANT_HIGH) begin
          $error("recip: 1/%0d gave %0d * 2^-%0d, relative error %g", s.value, out_mant,
                 out_exp + OUT_W - 1, relative);
          errors++;
        end
      end
      checked++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive(longint value);
    @(negedge clk);
    in_valid = 1'b1;
    in_value = IN_W'(value);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_value = 'x;
    end
  endtask

  int bits;

  initial begin
    errors   = 0;
    checked  = 0;
    cycle    = 0;
    worst    = 0.0;
    in_valid = 1'b0;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Zero, powers of two and their neighbours, full scale
    drive(0);
    for (int b = 0; b < IN_W; b++) begin
      drive(longint'(1) << b);
      drive((longint'(1) << b) - 1);
      drive((longint'(1) << b) + 1);
    end
    drive((longint'(1) << IN_W) - 1);
    drive(0);
    idle(3);

    // Every value up to 2^17, which covers every seed interval many times
    for (int value = 1; value < (1 << 17); value++) drive(value);

    // Random values of random length with gaps
    for (int n = 0; n < SAMPLES; n++) begin
      bits = $urandom_range(IN_W, 1);
      drive(longint'({$urandom(), $urandom()}) & ((longint'(1) << bits) - 1));
      if ($urandom_range(7) == 0) idle($urandom_range(4, 1));
    end
    idle(LATENCY + 2);

    if (sent.size() != 0) begin
      $error("recip: %0d results missing", sent.size());
      errors++;
    end
    $display("recip: %0d results, worst relative error %g (limit %g)", checked, worst, LIMIT);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
