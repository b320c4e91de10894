// =============================================================================
// ks_front_end_dc.sv
// First-order DC-offset loop per rail
// =============================================================================
module ks_front_end_dc
  import ks_pkg::*;
#(
  parameter int RESIDUAL_W = ADC_W + 3
) (
  input  logic                         clk,
  input  logic                         clk_update,
  input  logic                         rst_n,
  input  logic                         enable,
  input  logic                         freeze,
  input  logic        [           2:0] shift,
  input  logic signed [     ADC_W-1:0] start_i,
  input  logic signed [     ADC_W-1:0] start_q,
  input  logic                         in_valid,
  input  logic signed [RESIDUAL_W-1:0] residual_i,
  input  logic signed [RESIDUAL_W-1:0] residual_q,
  input  logic                         block_end,
  input  logic                         commit,
  input  logic                         load,
  output logic signed [     ADC_W-1:0] dc_i,
  output logic signed [     ADC_W-1:0] dc_q,
  output logic                         update_en
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int FRAC_W = 16;
  localparam int BLOCK_BEATS = 64;
  localparam int BLOCK_W = RESIDUAL_W + $clog2(BLOCK_BEATS);
  localparam int ESTIMATE_W = ADC_W + FRAC_W + 1;
  localparam int MAX_SHIFT = 7;

  typedef logic signed [BLOCK_W-1:0] block_t;
  typedef logic signed [ESTIMATE_W-1:0] estimate_t;

  localparam estimate_t ESTIMATE_MAX = estimate_t'(((1 <<< (ADC_W - 1)) - 1) <<< FRAC_W);
  localparam estimate_t ESTIMATE_MIN = -estimate_t'((1 <<< (ADC_W - 1)) <<< FRAC_W);
  localparam estimate_t HALF = estimate_t'(1) <<< (FRAC_W - 1);

  function automatic estimate_t update(estimate_t estimate, block_t sum, logic [2:0] amount);
    estimate_t next;
    next = estimate + (estimate_t'(sum) <<< (MAX_SHIFT - int'(amount)));
    if (next > ESTIMATE_MAX) return ESTIMATE_MAX;
    if (next < ESTIMATE_MIN) return ESTIMATE_MIN;
    return next;
  endfunction

  // Nearest integer, halves up, inside the 12-bit range by the clamp above
  function automatic logic signed [ADC_W-1:0] applied(estimate_t estimate);
    estimate_t rounded;
    rounded = (estimate + HALF) >>> FRAC_W;
    if (rounded > estimate_t'((1 <<< (ADC_W - 1)) - 1)) return ADC_W'((1 <<< (ADC_W - 1)) - 1);
    return ADC_W'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  block_t current_i_q;
  block_t current_q_q;
  block_t held_i_q;
  block_t held_q_q;
  block_t sum_i;
  block_t sum_q;

  assign sum_i = current_i_q + (in_valid ? block_t'(residual_i) : '0);
  assign sum_q = current_q_q + (in_valid ? block_t'(residual_q) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_i_q <= '0;
      current_q_q <= '0;
    end else if (block_end) begin
      current_i_q <= '0;
      current_q_q <= '0;
    end else if (in_valid) begin
      current_i_q <= sum_i;
      current_q_q <= sum_q;
    end
  end

  always_ff @(posedge clk_update or negedge rst_n) begin
    if (!rst_n) begin
      held_i_q <= '0;
      held_q_q <= '0;
    end else if (block_end && load) begin
      held_i_q <= sum_i;
      held_q_q <= sum_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Estimates
  // ---------------------------------------------------------------------------
  estimate_t estimate_i_q;
  estimate_t estimate_q_q;
  estimate_t start_i_value;
  estimate_t start_q_value;

  assign start_i_value = estimate_t'(start_i) <<< FRAC_W;
  assign start_q_value = estimate_t'(start_q) <<< FRAC_W;

  always_ff @(posedge clk_update or negedge rst_n) begin
    if (!rst_n) begin
      estimate_i_q <= '0;
      estimate_q_q <= '0;
    end else if (!enable) begin
      estimate_i_q <= start_i_value;
      estimate_q_q <= start_q_value;
    end else if (commit && !freeze) begin
      estimate_i_q <= update(estimate_i_q, held_i_q, shift);
      estimate_q_q <= update(estimate_q_q, held_q_q, shift);
    end
  end

  assign dc_i = applied(estimate_i_q);
  assign dc_q = applied(estimate_q_q);

  // ---------------------------------------------------------------------------
  // Update clock enable
  // ---------------------------------------------------------------------------
  // A stopped loop reloads its start value only when that differs
  assign update_en = (block_end && load)
                  || (enable ? commit && !freeze
                             : estimate_i_q != start_i_value || estimate_q_q != start_q_value);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_frozen_holds : assert property (@(posedge clk) disable iff (!rst_n)
    $past(enable && freeze) |-> $stable(estimate_i_q) && $stable(estimate_q_q));

  // The update clock stops only where none of its registers would load
  a_update_stopped : assert property (@(posedge clk) disable iff (!rst_n)
    !update_en |=> {held_i_q, held_q_q, estimate_i_q, estimate_q_q}
               === $past({held_i_q, held_q_q, estimate_i_q, estimate_q_q}));

  a_estimate_range : assert property (@(posedge clk) disable iff (!rst_n)
    estimate_i_q >= ESTIMATE_MIN && estimate_i_q <= ESTIMATE_MAX
    && estimate_q_q >= ESTIMATE_MIN && estimate_q_q <= ESTIMATE_MAX);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
