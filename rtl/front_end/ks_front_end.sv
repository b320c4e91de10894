// =============================================================================
// ks_front_end.sv
// DC and IQ correction, time stamps, energy detector
// =============================================================================
module ks_front_end
  import ks_pkg::*;
#(
  // verilator lint_off UNUSEDPARAM
  // Both builds share one front end.
  parameter cfg_t CFG = CFG_NOBUF
  // verilator lint_on UNUSEDPARAM
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          in_valid,
  input  logic      [LANES*2*ADC_W-1:0] in_data,
  // verilator lint_off UNUSEDSIGNAL
  // Only part of each settings word is read here: the gain word goes to the RF
  // port at the top and the synchronizer reads the other sync settings.
  input  fe_set_t                       fe_set,
  input  sync_set_t                     sync_set,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                          locked,
  output logic                          out_valid,
  output fe_beat_t                      out_beat,
  output logic                          energy_wake,
  output logic                          power_step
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

  typedef logic signed [DC_W-1:0] dc_value_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef logic signed [SAMPLE_W-1:0] out_value_t;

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
  // DC removal
  // ---------------------------------------------------------------------------
  dc_value_t [ LANES-1:0] i_dc_q;
  dc_value_t [ LANES-1:0] q_dc_q;
  logic      [TIME_W-1:0] stamp_dc_q;
  logic                   valid_dc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_dc_q <= 1'b0;
    else valid_dc_q <= valid_in_q;
  end

  always_ff @(posedge clk) begin
    if (valid_in_q) begin
      for (int l = 0; l < LANES; l++) begin
        i_dc_q[l] <= dc_value_t'(adc_q[l].i) - dc_value_t'(fe_set.dc_i);
        q_dc_q[l] <= dc_value_t'(adc_q[l].q) - dc_value_t'(fe_set.dc_q);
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_product_q <= 1'b0;
    else valid_product_q <= valid_dc_q;
  end

  always_ff @(posedge clk) begin
    if (valid_dc_q) begin
      for (int l = 0; l < LANES; l++) begin
        gain_product_q[l]  <= product_t'(fe_set.iq_gain) * product_t'(q_dc_q[l]);
        phase_product_q[l] <= product_t'(fe_set.iq_phase) * product_t'(i_dc_q[l]);
      end
      i_product_q     <= i_dc_q;
      stamp_product_q <= stamp_dc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Sum in units of 2^-15
  // ---------------------------------------------------------------------------
  sum_t      [ LANES-1:0] sum_q;
  dc_value_t [ LANES-1:0] i_sum_q;
  logic      [TIME_W-1:0] stamp_sum_q;
  logic                   valid_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_sum_q <= 1'b0;
    else valid_sum_q <= valid_product_q;
  end

  always_ff @(posedge clk) begin
    if (valid_product_q) begin
      for (int l = 0; l < LANES; l++) begin
        sum_q[l] <= (sum_t'(gain_product_q[l]) <<< 1) + sum_t'(phase_product_q[l]);
      end
      i_sum_q     <= i_product_q;
      stamp_sum_q <= stamp_product_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and output
  // ---------------------------------------------------------------------------
  fe_beat_t out_beat_q;
  logic     out_valid_q;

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
    end
  end

  assign out_valid = out_valid_q;
  assign out_beat  = out_beat_q;

  // ---------------------------------------------------------------------------
  // Energy detector
  // ---------------------------------------------------------------------------
  ks_front_end_energy u_energy (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (out_valid_q),
    .in_lanes     (out_beat_q.lane),
    .energy_thresh(sync_set.energy_thresh),
    .step_thresh  (sync_set.step_thresh),
    .locked       (locked),
    .energy_wake  (energy_wake),
    .power_step   (power_step)
  );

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
