// =============================================================================
// ks_front_end.sv
// Correction, front-end loops and energy detector
// =============================================================================
module ks_front_end
  import ks_pkg::*;
#(
  // verilator lint_off UNUSEDPARAM
  // Both builds share one front end.
  parameter cfg_t CFG = CFG_NOBUF
  // verilator lint_on UNUSEDPARAM
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            test_mode,
  input  logic                            in_valid,
  input  logic        [LANES*2*ADC_W-1:0] in_data,
  input  fe_set_t                         fe_set,
  // verilator lint_off UNUSEDSIGNAL
  // The synchronizer reads the other sync settings.
  input  sync_set_t                       sync_set,
  // verilator lint_on UNUSEDSIGNAL
  input  static_set_t                     static_set,
  input  logic                            two_fp,
  input  logic                            locked,
  input  logic                            framing,
  input  logic                            det_valid,
  input  logic        [       TIME_W-1:0] det_start,
  input  logic                            searching,
  input  logic                            false_alarm,
  input  logic                            det_dropped,
  output logic                            out_valid,
  output fe_beat_t                        out_beat,
  output logic                            energy_wake,
  output logic                            power_step,
  output logic        [       GAIN_W-1:0] rf_gain,
  output logic        [       TIME_W-1:0] settle_stamp,
  output fe_status_t                      fe_status
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int DC_W = ADC_W + 1;
  localparam int COEF_W = 16;
  localparam int PRODUCT_W = COEF_W + DC_W;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int FRAC_W = 15;
  localparam int ROUNDED_W = SUM_W - FRAC_W;
  localparam int RESIDUAL_W = DC_W + 2;
  localparam int WINDOW_W = 34;
  localparam int SPLIT_W = 29;
  localparam int AGC_LATENCY = 9;
  localparam int MASK_SAMPLES = 60;

  typedef logic signed [DC_W-1:0] dc_value_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef logic signed [SAMPLE_W-1:0] out_value_t;
  typedef logic signed [RESIDUAL_W-1:0] residual_t;
  typedef logic signed [TIME_W-1:0] elapsed_t;

  localparam sum_t HALF = sum_t'(1) <<< (FRAC_W - 1);
  localparam rounded_t OUT_MAX = rounded_t'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam rounded_t OUT_MIN = -rounded_t'(1 <<< (SAMPLE_W - 1));

  // Half away from zero: negative sums lose one before the truncating shift
  function automatic out_value_t round_saturate(sum_t value);
    rounded_t rounded;
    rounded = rounded_t'((value + HALF - sum_t'(value[SUM_W-1])) >>> FRAC_W);
    if (rounded > OUT_MAX) return out_value_t'(OUT_MAX);
    if (rounded < OUT_MIN) return out_value_t'(OUT_MIN);
    return out_value_t'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Loop clock
  // ---------------------------------------------------------------------------
  // The held block sums and update state of the DC and IQ loops and the AGC's
  // level pipeline and hold level run on clk_loop. Their enables cover every
  // load, and idle listening opens the gate for a few cycles per block.
  logic dc_update_en;
  logic iq_update_en;
  logic agc_measure_en;
  logic loop_en;
  logic clk_loop;

  assign loop_en = dc_update_en || iq_update_en || agc_measure_en;

  ks_clock_gate u_gate_loop (
    .clk_i (clk),
    .en_i  (loop_en),
    .test_i(test_mode),
    .clk_o (clk_loop)
  );

  // ---------------------------------------------------------------------------
  // Input register and sample count
  // ---------------------------------------------------------------------------
  adc_sample_t [ LANES-1:0] adc_q;
  logic        [TIME_W-1:0] count_q;
  logic        [TIME_W-1:0] stamp_in_q;
  logic                     valid_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      valid_in_q <= 1'b0;
    end else begin
      valid_in_q <= in_valid;
      if (in_valid) count_q <= count_q + LANES;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      adc_q      <= in_data;
      stamp_in_q <= count_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Clip flag
  // ---------------------------------------------------------------------------
  localparam logic signed [ADC_W-1:0] ADC_TOP = (1 <<< (ADC_W - 1)) - 1;
  localparam logic signed [ADC_W-1:0] ADC_BOTTOM = -(1 <<< (ADC_W - 1));

  logic clip;

  always_comb begin
    clip = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (adc_q[l].i == ADC_TOP || adc_q[l].i == ADC_BOTTOM) clip = 1'b1;
      if (adc_q[l].q == ADC_TOP || adc_q[l].q == ADC_BOTTOM) clip = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DC removal
  // ---------------------------------------------------------------------------
  logic signed [ ADC_W-1:0] dc_i;
  logic signed [ ADC_W-1:0] dc_q;
  logic signed [      15:0] iq_gain;
  logic signed [      15:0] iq_phase;

  dc_value_t   [ LANES-1:0] i_dc_q;
  dc_value_t   [ LANES-1:0] q_dc_q;
  logic        [TIME_W-1:0] stamp_dc_q;
  logic                     valid_dc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_dc_q <= 1'b0;
    else valid_dc_q <= valid_in_q;
  end

  always_ff @(posedge clk) begin
    if (valid_in_q) begin
      for (int l = 0; l < LANES; l++) begin
        i_dc_q[l] <= dc_value_t'(adc_q[l].i) - dc_value_t'(dc_i);
        q_dc_q[l] <= dc_value_t'(adc_q[l].q) - dc_value_t'(dc_q);
      end
      stamp_dc_q <= stamp_in_q;
    end
  end

  // ---------------------------------------------------------------------------
  // IQ correction products
  // ---------------------------------------------------------------------------
  product_t  [ LANES-1:0] gain_product_q;
  product_t  [ LANES-1:0] phase_product_q;
  dc_value_t [ LANES-1:0] i_product_q;
  logic      [TIME_W-1:0] stamp_product_q;
  logic                   valid_product_q;
  residual_t              residual_i_product_q;
  residual_t              residual_q_product_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_product_q <= 1'b0;
    else valid_product_q <= valid_dc_q;
  end

  always_ff @(posedge clk) begin
    if (valid_dc_q) begin
      for (int l = 0; l < LANES; l++) begin
        gain_product_q[l]  <= iq_gain * q_dc_q[l];
        phase_product_q[l] <= iq_phase * i_dc_q[l];
      end
      i_product_q <= i_dc_q;
      stamp_product_q <= stamp_dc_q;
      residual_i_product_q <= residual_t'(i_dc_q[0]) + residual_t'(i_dc_q[1])
                            + residual_t'(i_dc_q[2]) + residual_t'(i_dc_q[3]);
      residual_q_product_q <= residual_t'(q_dc_q[0]) + residual_t'(q_dc_q[1])
                            + residual_t'(q_dc_q[2]) + residual_t'(q_dc_q[3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sum in units of 2^-15
  // ---------------------------------------------------------------------------
  sum_t      [ LANES-1:0] sum_q;
  dc_value_t [ LANES-1:0] i_sum_q;
  logic      [TIME_W-1:0] stamp_sum_q;
  logic                   valid_sum_q;
  residual_t              residual_i_sum_q;
  residual_t              residual_q_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_sum_q <= 1'b0;
    else valid_sum_q <= valid_product_q;
  end

  always_ff @(posedge clk) begin
    if (valid_product_q) begin
      for (int l = 0; l < LANES; l++) begin
        sum_q[l] <= (sum_t'(gain_product_q[l]) <<< 1) + sum_t'(phase_product_q[l]);
      end
      i_sum_q          <= i_product_q;
      stamp_sum_q      <= stamp_product_q;
      residual_i_sum_q <= residual_i_product_q;
      residual_q_sum_q <= residual_q_product_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and output
  // ---------------------------------------------------------------------------
  fe_beat_t  out_beat_q;
  logic      out_valid_q;
  logic      out_mask_q;
  residual_t residual_i_out_q;
  residual_t residual_q_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else out_valid_q <= valid_sum_q;
  end

  always_ff @(posedge clk) begin
    if (valid_sum_q) begin
      for (int l = 0; l < LANES; l++) begin
        out_beat_q.lane[l].i <= out_value_t'(i_sum_q[l]);
        out_beat_q.lane[l].q <= round_saturate(sum_q[l]);
      end
      out_beat_q.time_stamp <= stamp_sum_q;
      out_mask_q            <= elapsed_t'(stamp_sum_q - settle_stamp) < elapsed_t'(MASK_SAMPLES);
      residual_i_out_q      <= residual_i_sum_q;
      residual_q_out_q      <= residual_q_sum_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_beat  = out_beat_q;

  // ---------------------------------------------------------------------------
  // Energy detector
  // ---------------------------------------------------------------------------
  logic                window_valid;
  logic [WINDOW_W-1:0] window_power;
  logic                window_wake;
  logic                power_wake;
  logic                offset_wake;
  logic                split_valid;
  logic [ SPLIT_W-1:0] split_i;
  logic [ SPLIT_W-1:0] split_q;

  ks_front_end_energy #(
    .WINDOW_W(WINDOW_W),
    .SPLIT_W (SPLIT_W)
  ) u_energy (
    .clk          (clk),
    .rst_n        (rst_n),
    .test_mode    (test_mode),
    .in_valid     (out_valid_q),
    .in_lanes     (out_beat_q.lane),
    .in_mask      (out_mask_q),
    .energy_thresh(sync_set.energy_thresh),
    .step_thresh  (sync_set.step_thresh),
    .locked       (locked),
    .energy_wake  (energy_wake),
    .power_wake   (power_wake),
    .offset_wake  (offset_wake),
    .window_wake  (window_wake),
    .power_step   (power_step),
    .split_valid  (split_valid),
    .split_i      (split_i),
    .split_q      (split_q),
    .window_valid (window_valid),
    .window_power (window_power)
  );

  // ---------------------------------------------------------------------------
  // Loop control
  // ---------------------------------------------------------------------------
  agc_state_e agc_state;
  logic       idle;
  logic       block_end;
  logic       dc_commit;
  logic       dc_load;
  logic       iq_commit;
  logic       iq_load;
  logic       iq_apply;
  // verilator lint_off UNUSEDSIGNAL
  // The freeze is already part of the DC loop's commits.
  logic       packet_frozen;
  // verilator lint_on UNUSEDSIGNAL

  ks_front_end_control u_control (
    .clk          (clk),
    .rst_n        (rst_n),
    .dc_train     (fe_set.dc_train),
    .agc_held     (fe_set.agc_en && fe_set.agc_freeze),
    .static_set   (static_set),
    .two_fp       (two_fp),
    .det_valid    (det_valid),
    .det_start    (det_start),
    .locked       (locked),
    .framing      (framing),
    .searching    (searching),
    .false_alarm  (false_alarm),
    .det_dropped  (det_dropped),
    .power_step   (power_step),
    .power_wake   (power_wake),
    .offset_wake  (offset_wake),
    .agc_state    (agc_state),
    .settle_stamp (settle_stamp),
    .out_valid    (out_valid_q),
    .out_stamp    (out_beat_q.time_stamp),
    .iq_apply     (iq_apply),
    .idle         (idle),
    .block_end    (block_end),
    .dc_commit    (dc_commit),
    .dc_load      (dc_load),
    .iq_commit    (iq_commit),
    .iq_load      (iq_load),
    .packet_frozen(packet_frozen)
  );

  // ---------------------------------------------------------------------------
  // DC-offset loop
  // ---------------------------------------------------------------------------
  ks_front_end_dc #(
    .RESIDUAL_W(RESIDUAL_W)
  ) u_dc (
    .clk       (clk),
    .clk_update(clk_loop),
    .rst_n     (rst_n),
    .enable    (fe_set.dc_en),
    .freeze    (fe_set.dc_freeze),
    .shift     (fe_set.dc_shift),
    .start_i   (fe_set.dc_i),
    .start_q   (fe_set.dc_q),
    .in_valid  (out_valid_q),
    .residual_i(residual_i_out_q),
    .residual_q(residual_q_out_q),
    .block_end (block_end),
    .commit    (dc_commit),
    .load      (dc_load),
    .dc_i      (dc_i),
    .dc_q      (dc_q),
    .update_en (dc_update_en)
  );

  // ---------------------------------------------------------------------------
  // Blind IQ estimate
  // ---------------------------------------------------------------------------
  ks_front_end_iq #(
    .SPLIT_W(SPLIT_W)
  ) u_iq (
    .clk        (clk),
    .clk_update (clk_loop),
    .rst_n      (rst_n),
    .enable     (fe_set.iq_en),
    .freeze     (fe_set.iq_freeze),
    .window     (fe_set.iq_window),
    .shift      (fe_set.iq_shift),
    .start_gain (fe_set.iq_gain),
    .start_phase(fe_set.iq_phase),
    .in_valid   (out_valid_q),
    .in_lanes   (out_beat_q.lane),
    .split_valid(split_valid),
    .split_i    (split_i),
    .split_q    (split_q),
    .block_end  (block_end),
    .commit     (iq_commit),
    .load       (iq_load),
    .idle       (idle),
    .iq_gain    (iq_gain),
    .iq_phase   (iq_phase),
    .apply      (iq_apply),
    .update_en  (iq_update_en)
  );

  // ---------------------------------------------------------------------------
  // AGC
  // ---------------------------------------------------------------------------
  logic [8:0] agc_level;

  ks_front_end_agc #(
    .WINDOW_W(WINDOW_W),
    .LATENCY (AGC_LATENCY)
  ) u_agc (
    .clk         (clk),
    .clk_measure (clk_loop),
    .rst_n       (rst_n),
    .fe_set      (fe_set),
    .in_valid    (in_valid),
    .in_stamp    (count_q),
    .clip_valid  (valid_in_q),
    .clip        (clip),
    .window_valid(window_valid),
    .window_power(window_power),
    .window_wake (window_wake),
    .power_step  (power_step),
    .false_alarm (false_alarm),
    .framing     (framing),
    .locked      (locked),
    .searching   (searching),
    .det_valid   (det_valid),
    .gain        (rf_gain),
    .settle_stamp(settle_stamp),
    .state       (agc_state),
    .level       (agc_level),
    .measure_en  (agc_measure_en)
  );

  // ---------------------------------------------------------------------------
  // Readback
  // ---------------------------------------------------------------------------
  assign fe_status.dc_i      = dc_i;
  assign fe_status.dc_q      = dc_q;
  assign fe_status.iq_gain   = iq_gain;
  assign fe_status.iq_phase  = iq_phase;
  assign fe_status.gain      = rf_gain;
  assign fe_status.agc_state = agc_state;
  assign fe_status.agc_level = agc_level;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_latency : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ##5 out_valid);

  a_no_extra_beat : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> $past(in_valid, 5));

  a_stamp_step : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |=> count_q == $past(count_q) + LANES);

  a_output_known : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> !$isunknown(out_beat));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
