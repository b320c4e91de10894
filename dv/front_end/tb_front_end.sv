// =============================================================================
// tb_front_end.sv
// Front-end testbench against an integer model
// =============================================================================
module tb_front_end;
  import ks_pkg::*;

  localparam int LATENCY = 5;
  localparam int ENERGY_LATENCY = 5;
  localparam int WINDOW_BEATS = 16;
  localparam int RANDOM_BEATS = 20000;

  logic                           clk;
  logic                           rst_n;
  logic                           in_valid;
  logic       [LANES*2*ADC_W-1:0] in_data;
  fe_set_t                        fe_set;
  sync_set_t                      sync_set;
  logic                           out_valid;
  fe_beat_t                       out_beat;
  logic                           locked;
  logic                           energy_wake;
  logic                           power_step;
  logic       [       GAIN_W-1:0] rf_gain;
  logic       [       TIME_W-1:0] settle_stamp;
  fe_status_t                     fe_status;
  longint                         compared_cycles;
  longint                         stopped_cycles;
  int                             gate_errors;
  longint                         history_power   [$];
  longint                         history_sum_i   [$];
  longint                         history_sum_q   [$];
  longint                         shift_window;
  longint                         shift_mean_i;
  longint                         shift_mean_q;
  longint                         history_cycles;
  longint                         gap_beats;
  int                             history_errors;
  logic                           beat_gap;

  ks_front_end #(
    .CFG(CFG_NOBUF)
  ) u_dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_mode   (1'b0),
    .in_valid    (in_valid),
    .in_data     (in_data),
    .fe_set      (fe_set),
    .sync_set    (sync_set),
    .static_set  ('0),
    .two_fp      (1'b0),
    .locked      (locked),
    .framing     (1'b0),
    .det_valid   (1'b0),
    .det_start   ('0),
    .searching   (1'b0),
    .false_alarm (1'b0),
    .det_dropped (1'b0),
    .out_valid   (out_valid),
    .out_beat    (out_beat),
    .energy_wake (energy_wake),
    .power_step  (power_step),
    .rf_gain     (rf_gain),
    .settle_stamp(settle_stamp),
    .fe_status   (fe_status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Correction model
  // ---------------------------------------------------------------------------
  // Q' = round((iq_gain * Q'' + iq_phase * I' / 2) / 2^14), half away from zero
  function automatic int corrected_q(int i_in, int q_in, int dc_i, int dc_q, int gain, int phase);
    longint numerator;
    longint magnitude;
    longint rounded;
    numerator = 2 * longint'(gain) * longint'(q_in - dc_q) + longint'(phase) * longint'(i_in - dc_i);
    magnitude = numerator < 0 ? -numerator : numerator;
    rounded = (magnitude + (longint'(1) << 14)) >> 15;
    if (numerator < 0) rounded = -rounded;
    if (rounded > 8191) rounded = 8191;
    if (rounded < -8192) rounded = -8192;
    return int'(rounded);
  endfunction

  typedef struct {
    int     i[LANES];
    int     q[LANES];
    longint stamp;
  } beat_t;

  beat_t  expected_beats  [$];
  longint accepted;
  int     errors;
  int     beats_checked;
  int     saturated;

  // ---------------------------------------------------------------------------
  // Energy model
  // ---------------------------------------------------------------------------
  longint beat_powers     [$];
  longint beat_sums_i     [$];
  longint beat_sums_q     [$];
  longint window_power;
  longint window_sum_i;
  longint window_sum_q;
  longint block_recent;
  longint reference;
  bit     lock_held;
  int     window_beats;
  bit     step_level;
  int     wake_count;
  int     mean_only_count;
  int     step_count;
  int     step_pulses;

  typedef struct {
    bit     wake;
    bit     step;
    longint cycle;
  } energy_t;

  energy_t expected_energy[$];
  beat_t   energy_beats   [$];
  longint  energy_due     [$];
  longint  cycle;

  // Evaluated in the cycle in which the design reads locked for the beat.
  // The reference is the complete block before the newest complete one, or,
  // from the beat after the first window seen with locked high until locked
  // falls, that window. It returns to the block rule at the next block end.
  function automatic void energy_model(beat_t b);
    longint  power;
    longint  sum_i;
    longint  sum_q;
    bit      wake;
    bit      level;
    bit      block_end;
    energy_t e;

    power = 0;
    sum_i = 0;
    sum_q = 0;
    for (int l = 0; l < LANES; l++) begin
      power += longint'(b.i[l]) * b.i[l] + longint'(b.q[l]) * b.q[l];
      sum_i += b.i[l];
      sum_q += b.q[l];
    end
    beat_powers.push_back(power);
    beat_sums_i.push_back(sum_i);
    beat_sums_q.push_back(sum_q);
    window_power += power;
    window_sum_i += sum_i;
    window_sum_q += sum_q;
    if (beat_powers.size() > WINDOW_BEATS) begin
      window_power -= beat_powers.pop_front();
      window_sum_i -= beat_sums_i.pop_front();
      window_sum_q -= beat_sums_q.pop_front();
    end

    // Power about the window mean
    wake    = window_power * 64 - window_sum_i * window_sum_i - window_sum_q * window_sum_q
            > longint'(sync_set.energy_thresh) * 4096;
    if (window_power > longint'(sync_set.energy_thresh) * 64 && !wake) mean_only_count++;
    level   = wake && window_power * 256 > longint'(sync_set.step_thresh) * reference;
    e.wake  = wake;
    e.step  = level && !step_level;
    e.cycle = cycle + 1;
    expected_energy.push_back(e);
    step_level = level;

    window_beats++;
    block_end = window_beats % WINDOW_BEATS == 0;
    if (locked && !lock_held) begin
      reference = window_power;
      lock_held = 1'b1;
    end else if (block_end && !lock_held) begin
      reference = block_recent;
    end
    if (block_end) block_recent = window_power;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    beat_t   want;
    energy_t e;

    if (rst_n && out_valid) begin
      if (expected_beats.size() == 0) begin
        $error("front end: beat with none expected");
        errors++;
      end else begin
        want = expected_beats.pop_front();
        for (int l = 0; l < LANES; l++) begin
          if (int'(out_beat.lane[l].i) != want.i[l] || int'(out_beat.lane[l].q) != want.q[l]) begin
            $error("front end: stamp %0d lane %0d gave (%0d, %0d), want (%0d, %0d)", want.stamp, l,
                   out_beat.lane[l].i, out_beat.lane[l].q, want.i[l], want.q[l]);
            errors++;
          end
          if (want.q[l] == 8191 || want.q[l] == -8192) saturated++;
        end
        if (out_beat.time_stamp != TIME_W'(want.stamp)) begin
          $error("front end: stamp %0d, want %0d", out_beat.time_stamp, want.stamp);
          errors++;
        end
        beats_checked++;
        energy_beats.push_back(want);
        energy_due.push_back(cycle + ENERGY_LATENCY - 1);
      end
    end

    if (rst_n && energy_due.size() != 0 && energy_due[0] == cycle) begin
      void'(energy_due.pop_front());
      energy_model(energy_beats.pop_front());
    end
    if (!locked) lock_held = 1'b0;
    if (rst_n && power_step) step_pulses++;

    if (rst_n && expected_energy.size() != 0 && expected_energy[0].cycle == cycle) begin
      e = expected_energy.pop_front();
      if (energy_wake !== e.wake || power_step !== e.step) begin
        $error("energy: beat %0d gave wake %b step %b, want %b %b", window_beats, energy_wake,
               power_step, e.wake, e.step);
        errors++;
      end
      if (e.wake) wake_count++;
      if (e.step) step_count++;
    end else if (rst_n && power_step) begin
      $error("energy: power step outside a checked beat");
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int dc_i;
  int dc_q;
  int iq_gain;
  int iq_phase;

  task automatic apply_settings(int new_dc_i, int new_dc_q, int new_gain, int new_phase);
    // Settings change only with the pipeline empty, so the model has one value per beat
    @(negedge clk);
    in_valid = 1'b0;
    repeat (LATENCY + 1) @(negedge clk);
    dc_i            = new_dc_i;
    dc_q            = new_dc_q;
    iq_gain         = new_gain;
    iq_phase        = new_phase;
    fe_set.dc_i     = ADC_W'(new_dc_i);
    fe_set.dc_q     = ADC_W'(new_dc_q);
    fe_set.iq_gain  = 16'(new_gain);
    fe_set.iq_phase = 16'(new_phase);
  endtask

  task automatic drive(int i_in[LANES], int q_in[LANES]);
    beat_t want;
    @(negedge clk);
    in_valid = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      in_data[l*2*ADC_W+:ADC_W] = ADC_W'(i_in[l]);
      in_data[l*2*ADC_W+ADC_W+:ADC_W] = ADC_W'(q_in[l]);
      want.i[l] = i_in[l] - dc_i;
      want.q[l] = corrected_q(i_in[l], q_in[l], dc_i, dc_q, iq_gain, iq_phase);
    end
    want.stamp = accepted;
    accepted += LANES;
    expected_beats.push_back(want);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_data  = 'x;
    end
  endtask

  function automatic int random_adc();
    return int'($urandom_range(4095)) - 2048;
  endfunction

  // Complex Gaussian-like sample of the given RMS per component, clipped to the ADC
  function automatic int noise(real rms);
    real sum;
    int  value;
    sum = 0.0;
    for (int k = 0; k < 12; k++) sum += real'($urandom_range(1000000)) / 1000000.0;
    value = int'((sum - 6.0) * rms);
    if (value > 2047) value = 2047;
    if (value < -2048) value = -2048;
    return value;
  endfunction

  task automatic drive_level(real rms, int beats);
    int i_in[LANES];
    int q_in[LANES];
    repeat (beats) begin
      for (int l = 0; l < LANES; l++) begin
        i_in[l] = noise(rms);
        q_in[l] = noise(rms);
      end
      drive(i_in, q_in);
    end
  endtask

  task automatic drive_offset(int offset_i, int offset_q, real rms, int beats);
    int i_in[LANES];
    int q_in[LANES];
    repeat (beats) begin
      for (int l = 0; l < LANES; l++) begin
        i_in[l] = offset_i + noise(rms);
        q_in[l] = offset_q + noise(rms);
      end
      drive(i_in, q_in);
    end
  endtask

  int corner[    6] = '{-2048, -2047, -1, 0, 1, 2047};
  int i_in  [LANES];
  int q_in  [LANES];

  initial begin
    errors                 = 0;
    compared_cycles        = 0;
    stopped_cycles         = 0;
    gate_errors            = 0;
    beats_checked          = 0;
    saturated              = 0;
    accepted               = 0;
    cycle                  = 0;
    window_power           = 0;
    window_sum_i           = 0;
    window_sum_q           = 0;
    mean_only_count        = 0;
    block_recent           = 0;
    reference              = 0;
    lock_held              = 1'b0;
    window_beats           = 0;
    step_level             = 1'b0;
    wake_count             = 0;
    step_count             = 0;
    step_pulses            = 0;
    locked                 = 1'b0;
    in_valid               = 1'b0;
    in_data                = '0;
    fe_set                 = '0;
    sync_set               = '0;
    fe_set.iq_gain         = 16'd16384;
    dc_i                   = 0;
    dc_q                   = 0;
    iq_gain                = 16384;
    iq_phase               = 0;
    sync_set.energy_thresh = 16'd400;
    sync_set.step_thresh   = 16'd1024;
    rst_n                  = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Identity settings pass the ADC values through
    for (int n = 0; n < 64; n++) begin
      for (int l = 0; l < LANES; l++) begin
        i_in[l] = random_adc();
        q_in[l] = random_adc();
      end
      drive(i_in, q_in);
    end

    // Corners of every setting, which reach both saturation limits
    foreach (corner[a]) begin
      apply_settings(corner[a], corner[5-a], (a % 2 == 0) ? -32768 : 32767,
                     (a < 3) ? 32767 : -32768);
      foreach (corner[b]) begin
        foreach (corner[c]) begin
          for (int l = 0; l < LANES; l++) begin
            i_in[l] = corner[b];
            q_in[l] = corner[(c+l)%6];
          end
          drive(i_in, q_in);
        end
      end
    end

    // Rounding ties: one half in units of 2^14 either side of zero
    apply_settings(0, 0, 8192, 0);
    for (int v = -8; v <= 8; v++) begin
      for (int l = 0; l < LANES; l++) begin
        i_in[l] = v;
        q_in[l] = v + l;
      end
      drive(i_in, q_in);
    end
    apply_settings(0, 0, 0, 16384);
    for (int v = -8; v <= 8; v++) begin
      for (int l = 0; l < LANES; l++) begin
        i_in[l] = v * 4 + l;
        q_in[l] = 0;
      end
      drive(i_in, q_in);
    end

    // Random samples and settings, with gaps in the input
    for (int segment = 0; segment < 20; segment++) begin
      apply_settings(int'($urandom_range(511)) - 256, int'($urandom_range(511)) - 256,
                     int'($urandom_range(65535)) - 32768, int'($urandom_range(65535)) - 32768);
      for (int n = 0; n < RANDOM_BEATS / 20; n++) begin
        for (int l = 0; l < LANES; l++) begin
          i_in[l] = random_adc();
          q_in[l] = random_adc();
        end
        drive(i_in, q_in);
        if ($urandom_range(7) == 0) idle($urandom_range(3, 1));
      end
    end

    // Energy: quiet noise, then bursts below, near and above the step ratio
    apply_settings(0, 0, 16384, 0);
    drive_level(4.0, 200);
    drive_level(40.0, 120);
    drive_level(4.0, 200);
    drive_level(9.0, 120);
    drive_level(30.0, 120);
    drive_level(90.0, 160);
    idle(3);
    drive_level(90.0, 100);
    drive_level(20.0, 150);
    for (int burst = 0; burst < 12; burst++) begin
      drive_level(real'($urandom_range(60, 2)), $urandom_range(120, 10));
      if ($urandom_range(3) == 0) idle($urandom_range(4, 1));
    end
    sync_set.step_thresh = 16'd300;
    idle(LATENCY + ENERGY_LATENCY);
    drive_level(10.0, 100);
    drive_level(14.0, 100);
    drive_level(10.0, 100);
    idle(LATENCY + ENERGY_LATENCY + 2);

    // A packet with a dip of 9 dB and its recovery, then a signal 8 dB
    // stronger. Unlocked, the recovery is a step. Locked, only the stronger
    // signal is, against the window taken at the lock.
    sync_set.step_thresh = 16'd1024;
    for (int pass = 0; pass < 2; pass++) begin
      int pulses_before;
      drive_level(4.0, 160);
      drive_level(40.0, 80);
      locked = pass == 1;
      pulses_before = step_pulses;
      drive_level(40.0, 40);
      drive_level(14.0, 40);
      drive_level(40.0, 60);
      drive_level(100.0, 40);
      idle(LATENCY + ENERGY_LATENCY + 2);
      locked = 1'b0;
      if (pass == 1 && step_pulses - pulses_before != 1) begin
        $error("energy: %0d steps while locked, want only the stronger signal",
               step_pulses - pulses_before);
        errors++;
      end
      if (pass == 0 && step_pulses - pulses_before < 2) begin
        $error("energy: %0d steps unlocked, the stimulus does not show the dip",
               step_pulses - pulses_before);
        errors++;
      end
      drive_level(4.0, 100);
    end
    idle(LATENCY + ENERGY_LATENCY + 2);

    // An offset of 8 times the wake level over weak noise wakes nothing once
    // it fills the window, and noise of the same power does
    begin
      int wakes_before;
      drive_offset(40, -40, 4.0, 20);
      idle(LATENCY + ENERGY_LATENCY + 2);
      wakes_before = wake_count;
      drive_offset(40, -40, 4.0, 200);
      idle(LATENCY + ENERGY_LATENCY + 2);
      if (wake_count != wakes_before || mean_only_count == 0) begin
        $error("energy: offset over the wake level gave %0d wake beats, %0d held off by the mean",
               wake_count - wakes_before, mean_only_count);
        errors++;
      end
      drive_offset(40, -40, 40.0, 100);
      idle(LATENCY + ENERGY_LATENCY + 2);
      if (wake_count == wakes_before) begin
        $error("energy: noise over the wake level beside the offset gave no wake");
        errors++;
      end
      drive_level(4.0, 100);
      idle(LATENCY + ENERGY_LATENCY + 2);
    end

    // Reset in mid-traffic, then a beat in the first cycle after it
    drive_level(50.0, 40);
    @(negedge clk);
    rst_n    = 1'b0;
    in_valid = 1'b0;
    expected_beats.delete();
    expected_energy.delete();
    energy_beats.delete();
    energy_due.delete();
    beat_powers.delete();
    beat_sums_i.delete();
    beat_sums_q.delete();
    accepted     = 0;
    window_power = 0;
    window_sum_i = 0;
    window_sum_q = 0;
    block_recent = 0;
    reference    = 0;
    lock_held    = 1'b0;
    window_beats = 0;
    step_level   = 1'b0;
    repeat (2) @(posedge clk);
    if (out_valid || energy_wake || power_step) begin
      $error("front end: outputs active in reset");
      errors++;
    end
    @(negedge clk) rst_n = 1'b1;
    drive_level(50.0, 60);
    idle(LATENCY + ENERGY_LATENCY + 2);

    if (expected_beats.size() != 0 || expected_energy.size() != 0) begin
      $error("front end: %0d beats and %0d energy checks left", expected_beats.size(),
             expected_energy.size());
      errors++;
    end
    if (saturated == 0 || wake_count == 0 || step_count < 4) begin
      $error("front end: saturation %0d, wake %0d, steps %0d too few to cover the rules",
             saturated, wake_count, step_count);
      errors++;
    end
    $display("front end: %0d beats, %0d saturated lanes, %0d wake beats, %0d steps", beats_checked,
             saturated, wake_count, step_count);
    if (stopped_cycles == 0) begin
      $error("front end: the loop clock never stopped in %0d cycles", compared_cycles);
      errors++;
    end
    $display(
      "front end: loop clock stopped in %0d of %0d cycles, %0d differences from the open gate",
      stopped_cycles, compared_cycles, gate_errors);
    errors += gate_errors;
    if (gap_beats == 0) begin
      $error("front end: no window beat followed a gap in the input");
      errors++;
    end
    $display("front end: window sums checked in %0d cycles, %0d beats after a gap, %0d differences",
             history_cycles, gap_beats, history_errors);
    errors += history_errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Same unit with its clock gate held open
  // ---------------------------------------------------------------------------
  logic                    open_out_valid;
  fe_beat_t                open_out_beat;
  logic                    open_energy_wake;
  logic                    open_power_step;
  logic       [GAIN_W-1:0] open_rf_gain;
  logic       [TIME_W-1:0] open_settle_stamp;
  fe_status_t              open_fe_status;

  ks_front_end #(
    .CFG(CFG_NOBUF)
  ) u_open (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_mode   (1'b1),
    .in_valid    (in_valid),
    .in_data     (in_data),
    .fe_set      (fe_set),
    .sync_set    (sync_set),
    .static_set  ('0),
    .two_fp      (1'b0),
    .locked      (locked),
    .framing     (1'b0),
    .det_valid   (1'b0),
    .det_start   ('0),
    .searching   (1'b0),
    .false_alarm (1'b0),
    .det_dropped (1'b0),
    .out_valid   (open_out_valid),
    .out_beat    (open_out_beat),
    .energy_wake (open_energy_wake),
    .power_step  (open_power_step),
    .rf_gain     (open_rf_gain),
    .settle_stamp(open_settle_stamp),
    .fe_status   (open_fe_status)
  );

  // Every output must equal that of the unit whose gate is held open. The
  // beat is compared while valid only, since the pipeline is not reset.
  always @(negedge clk) begin
    compared_cycles <= compared_cycles + 1;
    if (!u_dut.loop_en) stopped_cycles <= stopped_cycles + 1;
    if ({out_valid, energy_wake, power_step, rf_gain, settle_stamp, fe_status}
        !== {open_out_valid, open_energy_wake, open_power_step, open_rf_gain, open_settle_stamp,
             open_fe_status} || (out_valid && out_beat !== open_out_beat)) begin
      $error("front end: outputs differ from the unit with its clock gate open");
      gate_errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums against shift registers
  // ---------------------------------------------------------------------------
  // The energy detector keeps its windows in row files. Shift registers
  // loaded from the same stages must give the same sums in every cycle.
  initial begin
    history_cycles = 0;
    gap_beats      = 0;
    history_errors = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_power.delete();
      history_sum_i.delete();
      history_sum_q.delete();
      shift_window = 0;
      shift_mean_i = 0;
      shift_mean_q = 0;
      beat_gap     = 1'b0;
    end else begin
      if (u_dut.u_energy.valid_beat_q) begin
        if (beat_gap && history_power.size() == WINDOW_BEATS) gap_beats++;
        beat_gap = 1'b0;
        history_power.push_back(longint'(u_dut.u_energy.beat_power_q));
        shift_window += longint'(u_dut.u_energy.beat_power_q);
        if (history_power.size() > WINDOW_BEATS) shift_window -= history_power.pop_front();
      end else if (history_power.size() != 0) begin
        beat_gap = 1'b1;
      end

      if (u_dut.u_energy.valid_square_q) begin
        history_sum_i.push_back(longint'(u_dut.u_energy.beat_sum_i_q));
        history_sum_q.push_back(longint'(u_dut.u_energy.beat_sum_q_q));
        shift_mean_i += longint'(u_dut.u_energy.beat_sum_i_q);
        shift_mean_q += longint'(u_dut.u_energy.beat_sum_q_q);
        if (history_sum_i.size() > WINDOW_BEATS) begin
          shift_mean_i -= history_sum_i.pop_front();
          shift_mean_q -= history_sum_q.pop_front();
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      history_cycles <= history_cycles + 1;
      if (longint'(u_dut.u_energy.window_q) != shift_window
          || longint'(u_dut.u_energy.mean_i_q) != shift_mean_i
          || longint'(u_dut.u_energy.mean_q_q) != shift_mean_q) begin
        $error("energy: window %0d mean %0d %0d, want %0d %0d %0d", u_dut.u_energy.window_q,
               u_dut.u_energy.mean_i_q, u_dut.u_energy.mean_q_q, shift_window, shift_mean_i,
               shift_mean_q);
        history_errors++;
      end
    end
  end

endmodule
