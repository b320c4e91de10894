// =============================================================================
// tb_front_end_agc.sv
// AGC level and step against the integer model
// =============================================================================
module tb_front_end_agc;
  import ks_pkg::*;

  localparam int WINDOW_W = 34;
  localparam int LATENCY = 9;
  localparam int CASES = 1500;

  logic                      clk;
  logic                      rst_n;
  fe_set_t                   fe_set;
  logic                      in_valid;
  logic       [  TIME_W-1:0] in_stamp;
  logic                      clip_valid;
  logic       [        15:0] energy_thresh;
  logic                      clip;
  logic                      window_valid;
  logic       [WINDOW_W-1:0] window_power;
  logic                      window_wake;
  logic       [  GAIN_W-1:0] gain;
  logic       [  TIME_W-1:0] settle_stamp;
  agc_state_e                state;
  logic       [         8:0] level;
  logic                      clk_measure;
  logic                      measure_en;

  // Windows without a mean, so the wake is the power rule
  assign window_wake = window_power > (WINDOW_W'(energy_thresh) << 6);

  ks_front_end_agc #(
    .WINDOW_W(WINDOW_W),
    .LATENCY (LATENCY)
  ) u_dut (
    .clk         (clk),
    .clk_measure (clk_measure),
    .rst_n       (rst_n),
    .fe_set      (fe_set),
    .in_valid    (in_valid),
    .in_stamp    (in_stamp),
    .clip_valid  (clip_valid),
    .clip        (clip),
    .window_valid(window_valid),
    .window_power(window_power),
    .window_wake (window_wake),
    .power_step  (1'b0),
    .false_alarm (1'b0),
    .framing     (1'b0),
    .locked      (1'b0),
    .searching   (1'b1),
    .det_valid   (1'b0),
    .gain        (gain),
    .settle_stamp(settle_stamp),
    .state       (state),
    .level       (level),
    .measure_en  (measure_en)
  );

  // The measurement registers run behind a clock gate as in the front end
  ks_clock_gate u_gate (
    .clk_i (clk),
    .en_i  (measure_en),
    .test_i(1'b0),
    .clk_o (clk_measure)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The stream runs in every cycle, so the window of a cycle is that of the
  // beats accepted LATENCY cycles before
  always @(posedge clk) begin
    if (in_valid) in_stamp <= in_stamp + TIME_W'(LANES);
  end

  int errors;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("agc: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  function automatic int table_db(int f);
    return int'($floor(160.0 * $log10(1.0 + (real'(f) + 0.5) / 32.0) + 0.5));
  endfunction

  function automatic int level_model(longint power);
    int e;
    int f;
    e = 0;
    for (int b = 1; b < WINDOW_W; b++) if (power[b]) e = b;
    f = int'(((power << 5) >> e) & 31);
    return ((e * 1541) >>> 5) + table_db(f) - 289;
  endfunction

  function automatic int step_model(int target, int level_value, int most);
    int step;
    step = (4 * target - level_value + 8) >>> 4;
    if (step > most) step = most;
    if (step < -most) step = -most;
    return step;
  endfunction

  function automatic int gain_model(int start, int step);
    int value;
    value = start + step;
    if (value < 0) return 0;
    if (value > 63) return 63;
    return value;
  endfunction

  function automatic int level_readback(int level_value);
    if (level_value < 0) return 0;
    if ((level_value >>> 2) > 511) return 511;
    return level_value >>> 2;
  endfunction

  // ---------------------------------------------------------------------------
  // One coarse measurement of a constant window power
  // ---------------------------------------------------------------------------
  task automatic measure(longint power, int target, int start, int most, bit kill_it);
    int level_value;
    int expected;
    int old_level;
    int waited;

    @(negedge clk);
    fe_set.agc_en         = 1'b0;
    fe_set.gain           = 6'(start);
    fe_set.agc_target     = 9'(target);
    fe_set.agc_coarse_max = 6'(most);
    window_power          = WINDOW_W'(power);
    @(negedge clk);
    fe_set.agc_en = 1'b1;
    old_level     = int'(level);

    // Wake window, then the measured window
    waited        = 0;
    while (state != AGC_COARSE && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(state == AGC_COARSE, "no wake");
    waited = 0;
    while (!u_dut.measure && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(waited >= 15 && waited <= 17, $sformatf("measured %0d cycles after the wake", waited));

    level_value = level_model(power);
    expected    = gain_model(start, step_model(target, level_value, most));
    if (kill_it) begin
      @(negedge clk);
      clip = 1'b1;
      repeat (2) @(negedge clk);
      clip = 1'b0;
      repeat (4) @(negedge clk);
      check(int'(level) == old_level, "the level of a killed measurement was kept");
      check(int'(gain) == gain_model(start, -12), "clip step");
    end else begin
      repeat (4) @(negedge clk);
      check(int'(gain) == expected, $sformatf(
            "power %0d target %0d start %0d: gain %0d, model %0d (level %0d)",
            power,
            target,
            start,
            gain,
            expected,
            level_value
            ));
      check(int'(level) == level_readback(level_value), $sformatf(
            "power %0d: level %0d, model %0d", power, level, level_readback(level_value)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clip rules
  // ---------------------------------------------------------------------------
  task automatic clip_beats(int beats);
    for (int n = 0; n < beats; n++) begin
      clip = 1'b1;
      @(negedge clk);
    end
    clip = 1'b0;
  endtask

  task automatic restart(int start);
    @(negedge clk);
    fe_set.agc_en = 1'b0;
    fe_set.gain   = 6'(start);
    @(negedge clk);
    fe_set.agc_en = 1'b1;
    repeat (20) @(negedge clk);
  endtask

  task automatic test_clip_rules();
    int steps[$];
    int previous;

    // Listening on a window under the wake level, so only clipping acts
    energy_thresh         = 16'd1000;
    window_power          = WINDOW_W'(100);
    fe_set.agc_settle     = 8'd3;
    fe_set.agc_clip_step  = 6'd12;
    fe_set.agc_coarse_max = 6'd0;
    restart(63);
    check(state == AGC_LISTEN, "not listening");

    // One clipped beat is an impulse and does nothing
    clip_beats(1);
    repeat (10) @(negedge clk);
    check(gain == 6'd63 && state == AGC_LISTEN, "a single clipped beat acted");

    // Lasting clipping steps by 12, 24 and then the rest of the range
    previous = 63;
    clip     = 1'b1;
    for (int n = 0; n < 60 && steps.size() < 3; n++) begin
      @(negedge clk);
      if (int'(gain) != previous) begin
        steps.push_back(previous - int'(gain));
        previous = int'(gain);
      end
    end
    clip = 1'b0;
    check(steps.size() == 3 && steps[0] == 12 && steps[1] == 24 && steps[2] == 27, $sformatf(
          "clip steps %p, want 12, 24 and 27 down to 0", steps));

    // The settle of a clip step holds clipping off, so the steps are a settle
    // apart: two clipped beats, then three settle beats and two more
    restart(63);
    clip = 1'b1;
    repeat (3) @(negedge clk);
    check(gain == 6'd51, $sformatf("first clip step gave %0d", gain));
    repeat (3) @(negedge clk);
    check(gain == 6'd51, "clipped during the settle of a clip step");
    repeat (3) @(negedge clk);
    check(gain == 6'd27, $sformatf("second clip step gave %0d", gain));
    clip = 1'b0;

    // A coarse step of zero on a window over the wake level freezes the word.
    // Then four clipped beats in eight release it with one clip step, and
    // three do not.
    window_power = WINDOW_W'(100000);
    repeat (60) @(negedge clk);
    check(state == AGC_FROZEN, $sformatf("state %s, want frozen", state.name()));
    previous = int'(gain);
    for (int n = 0; n < 8; n++) begin
      clip = n % 3 == 0;
      @(negedge clk);
    end
    clip = 1'b0;
    repeat (4) @(negedge clk);
    check(state == AGC_FROZEN && int'(gain) == previous, "three clipped beats in eight released");
    for (int n = 0; n < 8; n++) begin
      clip = n % 2 == 0;
      @(negedge clk);
    end
    clip = 1'b0;
    repeat (4) @(negedge clk);
    check(int'(gain) == (previous >= 12 ? previous - 12 : 0) && state != AGC_FROZEN,
          "four clipped beats in eight did not release with one clip step");
    fe_set.agc_coarse_max = 6'd63;
    fe_set.agc_settle     = 8'd0;
    energy_thresh         = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    longint power;
    int     level_value;
    int     target;

    errors               = 0;
    rst_n                = 1'b0;
    fe_set               = '0;
    fe_set.agc_fine_max  = 6'd4;
    fe_set.agc_clip_step = 6'd12;
    fe_set.agc_settle    = 8'd0;
    in_valid             = 1'b0;
    in_stamp             = '0;
    clip                 = 1'b0;
    window_valid         = 1'b0;
    window_power         = '0;
    repeat (3) @(negedge clk);
    rst_n         = 1'b1;
    in_valid      = 1'b1;
    clip_valid    = 1'b1;
    energy_thresh = '0;
    window_valid  = 1'b1;

    // Every power with fewer than six bits, where the mantissa is filled
    for (int w = 1; w < 64; w++) begin
      for (int t = 0; t < 4; t++) measure(longint'(w), t, 32, 63, 1'b0);
    end

    // Random powers over the whole range, targets within 30 dB of the level
    for (int n = 0; n < CASES; n++) begin
      power = longint'({$urandom, $urandom}) >> ($urandom_range(0, 63 - 1) % 30 + 30);
      if (power == 0) power = 1;
      level_value = level_model(power);
      target = (level_value + 16 * $urandom_range(0, 60) - 16 * 30) / 4;
      if (target < 0) target = 0;
      if (target > 511) target = 511;
      measure(power, target, $urandom_range(0, 63), $urandom_range(0, 63), 1'b0);
    end

    // A measurement killed in flight leaves the readback alone
    measure(longint'(1) << 20, 200, 40, 63, 1'b0);
    for (int n = 0; n < 8; n++) measure(longint'(1) << (10 + 2 * n), 228, 40, 63, 1'b1);

    test_clip_rules();

    $display("agc: %0d measurements", 4 * 63 + CASES + 9);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
