// =============================================================================
// ks_front_end_iq.sv
// Blind IQ gain and phase estimate
// =============================================================================
module ks_front_end_iq
  import ks_pkg::*;
#(
  parameter int SPLIT_W = 29
) (
  input  logic                      clk,
  input  logic                      clk_update,
  input  logic                      rst_n,
  input  logic                      enable,
  input  logic                      freeze,
  input  logic        [        3:0] window,
  input  logic        [        2:0] shift,
  input  logic signed [       15:0] start_gain,
  input  logic signed [       15:0] start_phase,
  input  logic                      in_valid,
  input  sample_t     [  LANES-1:0] in_lanes,
  input  logic                      split_valid,
  input  logic        [SPLIT_W-1:0] split_i,
  input  logic        [SPLIT_W-1:0] split_q,
  input  logic                      block_end,
  input  logic                      commit,
  input  logic                      load,
  input  logic                      idle,
  output logic signed [       15:0] iq_gain,
  output logic signed [       15:0] iq_phase,
  output logic                      apply,
  output logic                      update_en
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int CROSS_W = 2 * SAMPLE_W - 1;
  localparam int BEAT_CROSS_W = CROSS_W + 2;
  localparam int BLOCK_BEATS = 64;
  localparam int BLOCK_W = SPLIT_W + $clog2(BLOCK_BEATS) + 1;
  localparam int SUM_W = 48;
  localparam int WINDOW_MAX = 9;
  localparam int COUNT_W = WINDOW_MAX + 3;
  localparam int NORM_MSB = 14;
  localparam int TERM_W = 17;
  localparam int PRODUCT_W = 16 + TERM_W;
  localparam int NORM_SHIFT_W = $clog2(SUM_W);
  localparam int GAIN_TOP = 32767;
  localparam int DELAY = 2;
  localparam int BLOCK_MSB = 20;
  localparam int BLOCK_POWER_W = BLOCK_W + 1;
  localparam int BLOCK_SHIFT_W = $clog2(BLOCK_POWER_W) + 1;
  localparam int SCALED_W = BLOCK_MSB + 2;

  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic signed [BEAT_CROSS_W-1:0] beat_cross_t;
  typedef logic signed [BLOCK_W-1:0] block_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic [NORM_SHIFT_W-1:0] shift_t;
  typedef logic [BLOCK_POWER_W-1:0] block_power_t;
  typedef logic signed [BLOCK_SHIFT_W-1:0] block_shift_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  localparam sum_t TERM_MAX = sum_t'((1 <<< (TERM_W - 1)) - 1);
  localparam sum_t TERM_MIN = -sum_t'(1 <<< (TERM_W - 1));

  function automatic term_t saturate_term(sum_t value);
    if (value > TERM_MAX) return term_t'(TERM_MAX);
    if (value < TERM_MIN) return term_t'(TERM_MIN);
    return term_t'(value);
  endfunction

  function automatic shift_t norm_shift(sum_t value);
    shift_t amount;
    amount = '0;
    for (int b = NORM_MSB + 1; b < SUM_W; b++) begin
      if (value[b]) amount = shift_t'(b - NORM_MSB);
    end
    return amount;
  endfunction

  // Leading one of the block power, less the target position
  function automatic block_shift_t block_shift(block_power_t value);
    block_shift_t amount;
    amount = -block_shift_t'(BLOCK_MSB);
    for (int b = 1; b < BLOCK_POWER_W; b++) begin
      if (value[b]) amount = block_shift_t'(b - BLOCK_MSB);
    end
    return amount;
  endfunction

  // The scaled block power is under 2^(BLOCK_MSB + 1), which bounds all three
  // terms
  function automatic scaled_t scale_block(block_t value, block_shift_t amount);
    if (amount >= 0) return scaled_t'(sum_t'(value) >>> amount);
    return scaled_t'(sum_t'(value) <<< (-amount));
  endfunction

  // ---------------------------------------------------------------------------
  // Beat cross term, aligned with the split powers
  // ---------------------------------------------------------------------------
  cross_t      [LANES-1:0] cross_q;
  beat_cross_t             beat_cross_q;
  logic        [DELAY-1:0] block_end_q;
  logic        [DELAY-1:0] commit_q;
  logic        [DELAY-1:0] load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_q      <= '0;
      beat_cross_q <= '0;
      block_end_q  <= '0;
      commit_q     <= '0;
      load_q       <= '0;
    end else begin
      if (in_valid) begin
        for (int l = 0; l < LANES; l++) cross_q[l] <= in_lanes[l].i * in_lanes[l].q;
      end
      beat_cross_q <= beat_cross_t'(cross_q[0]) + beat_cross_t'(cross_q[1])
                    + beat_cross_t'(cross_q[2]) + beat_cross_t'(cross_q[3]);
      block_end_q <= {block_end_q[DELAY-2:0], block_end};
      commit_q <= {commit_q[DELAY-2:0], commit};
      load_q <= {load_q[DELAY-2:0], load};
    end
  end

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  block_t current_i_q;
  block_t current_q_q;
  block_t current_c_q;
  block_t held_i_q;
  block_t held_q_q;
  block_t held_c_q;
  block_t next_i;
  block_t next_q;
  block_t next_c;
  logic   block_done;
  logic   held_load;

  assign block_done = block_end_q[DELAY-1];
  assign next_i = current_i_q + (split_valid ? block_t'(split_i) : '0);
  assign next_q = current_q_q + (split_valid ? block_t'(split_q) : '0);
  assign next_c = current_c_q + (split_valid ? block_t'(beat_cross_q) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_i_q <= '0;
      current_q_q <= '0;
      current_c_q <= '0;
    end else if (block_done) begin
      current_i_q <= '0;
      current_q_q <= '0;
      current_c_q <= '0;
    end else if (split_valid) begin
      current_i_q <= next_i;
      current_q_q <= next_q;
      current_c_q <= next_c;
    end
  end

  assign held_load = block_done && load_q[DELAY-1];

  always_ff @(posedge clk_update or negedge rst_n) begin
    if (!rst_n) begin
      held_i_q <= '0;
      held_q_q <= '0;
      held_c_q <= '0;
    end else if (held_load) begin
      held_i_q <= next_i;
      held_q_q <= next_q;
      held_c_q <= next_c;
    end
  end

  // ---------------------------------------------------------------------------
  // Block weight
  // ---------------------------------------------------------------------------
  // Every block is scaled to about the same power before it enters the window,
  // so that the few loud packet blocks at the AGC target cannot outweigh the
  // idle noise. The held sums stay put for a whole block, which leaves two
  // cycles for the shift before the next commit reads them.
  block_shift_t block_shift_q;
  scaled_t      scaled_i_q;
  scaled_t      scaled_q_q;
  scaled_t      scaled_c_q;

  always_ff @(posedge clk_update or negedge rst_n) begin
    if (!rst_n) begin
      block_shift_q <= '0;
      scaled_i_q    <= '0;
      scaled_q_q    <= '0;
      scaled_c_q    <= '0;
    end else begin
      block_shift_q <= block_shift(block_power_t'(held_i_q) + block_power_t'(held_q_q));
      scaled_i_q    <= scale_block(held_i_q, block_shift_q);
      scaled_q_q    <= scale_block(held_q_q, block_shift_q);
      scaled_c_q    <= scale_block(held_c_q, block_shift_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums and update
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SUM,
    NORMALIZE,
    TERMS,
    PRODUCT,
    RESULT,
    PENDING
  } step_e;

  step_e                     step_q;
  sum_t                      power_i_q;
  sum_t                      power_q_q;
  sum_t                      cross_sum_q;
  logic        [COUNT_W-1:0] blocks_q;
  logic        [COUNT_W-1:0] blocks_needed;
  shift_t                    norm_q;
  term_t                     difference_q;
  term_t                     correlation_q;
  product_t                  product_q;
  logic signed [       15:0] gain_q;
  logic signed [       15:0] phase_q;
  logic signed [       15:0] pending_gain_q;
  logic signed [       15:0] pending_phase_q;
  logic                      take;
  logic                      apply_now;
  sum_t                      gain_sum;
  sum_t                      phase_sum;

  assign blocks_needed = COUNT_W'(1) << ((window > 4'(WINDOW_MAX) ? WINDOW_MAX : int'(window)) + 2);
  assign take = step_q == SUM && commit_q[DELAY-1] && block_done && !freeze;
  assign apply_now = step_q == PENDING && idle && !freeze;

  assign gain_sum = sum_t'(gain_q) + (sum_t'(product_q) >>> (16 + int'(shift)));
  assign phase_sum = sum_t'(phase_q) - (sum_t'(correlation_q) >>> int'(shift));

  always_ff @(posedge clk_update or negedge rst_n) begin
    if (!rst_n) begin
      step_q          <= SUM;
      power_i_q       <= '0;
      power_q_q       <= '0;
      cross_sum_q     <= '0;
      blocks_q        <= '0;
      norm_q          <= '0;
      difference_q    <= '0;
      correlation_q   <= '0;
      product_q       <= '0;
      gain_q          <= 16'sd16384;
      phase_q         <= '0;
      pending_gain_q  <= '0;
      pending_phase_q <= '0;
    end else if (!enable || freeze) begin
      step_q      <= SUM;
      power_i_q   <= '0;
      power_q_q   <= '0;
      cross_sum_q <= '0;
      blocks_q    <= '0;
      if (!enable) begin
        gain_q  <= start_gain;
        phase_q <= start_phase;
      end
    end else begin
      case (step_q)
        SUM: begin
          if (take) begin
            power_i_q   <= power_i_q + sum_t'(scaled_i_q);
            power_q_q   <= power_q_q + sum_t'(scaled_q_q);
            cross_sum_q <= cross_sum_q + sum_t'(scaled_c_q);
            blocks_q    <= blocks_q + 1'b1;
            if (blocks_q + 1'b1 >= blocks_needed) step_q <= NORMALIZE;
          end
        end

        NORMALIZE: begin
          norm_q <= norm_shift(power_i_q);
          step_q <= TERMS;
        end

        TERMS: begin
          difference_q  <= saturate_term((power_i_q - power_q_q) >>> norm_q);
          correlation_q <= saturate_term(cross_sum_q >>> norm_q);
          step_q        <= PRODUCT;
        end

        PRODUCT: begin
          product_q <= gain_q * difference_q;
          step_q    <= RESULT;
        end

        RESULT: begin
          if (gain_sum < 0) pending_gain_q <= '0;
          else if (gain_sum > sum_t'(GAIN_TOP)) pending_gain_q <= 16'(GAIN_TOP);
          else pending_gain_q <= 16'(gain_sum);

          if (phase_sum > sum_t'(32767)) pending_phase_q <= 16'sd32767;
          else if (phase_sum < -sum_t'(32768)) pending_phase_q <= -16'sd32768;
          else pending_phase_q <= 16'(phase_sum);

          step_q <= PENDING;
        end

        PENDING: begin
          if (apply_now) begin
            gain_q      <= pending_gain_q;
            phase_q     <= pending_phase_q;
            power_i_q   <= '0;
            power_q_q   <= '0;
            cross_sum_q <= '0;
            blocks_q    <= '0;
            step_q      <= SUM;
          end
        end

        default: step_q <= SUM;
      endcase
    end
  end

  assign iq_gain  = gain_q;
  assign iq_phase = phase_q;
  assign apply    = apply_now && enable;

  // ---------------------------------------------------------------------------
  // Update clock enable
  // ---------------------------------------------------------------------------
  // The weight and the scaled sums follow a held load by one and two cycles.
  // Both flags are set in reset, so that the two cycles after it load as the
  // ungated registers would. A stopped or frozen loop only clears sums that
  // are not empty and reloads a start value that differs.
  logic [DELAY-1:0] moved_q;
  logic             sums_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) moved_q <= '1;
    else moved_q <= {moved_q[DELAY-2:0], held_load};
  end

  assign sums_empty = step_q == SUM && blocks_q == '0;

  assign update_en = held_load || moved_q != '0
                  || (enable && !freeze && (take || step_q != SUM))
                  || ((!enable || freeze) && !sums_empty)
                  || (!enable && (gain_q != start_gain || phase_q != start_phase));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_change_only_idle : assert property (@(posedge clk) disable iff (!rst_n)
    $past(enable) && enable && ($changed(gain_q) || $changed(phase_q)) |-> $past(idle));

  a_frozen_holds : assert property (@(posedge clk) disable iff (!rst_n)
    $past(enable && freeze) |-> $stable(gain_q) && $stable(phase_q));

  a_block_scaled : assert property (@(posedge clk) disable iff (!rst_n)
    take |-> $stable(held_i_q) && $stable(held_q_q) && $stable(held_c_q)
      && $past($stable(held_i_q) && $stable(held_q_q) && $stable(held_c_q)));

  a_scaled_range : assert property (@(posedge clk) disable iff (!rst_n)
    take |-> scaled_i_q >= 0 && scaled_q_q >= 0);

  a_block_count : assert property (@(posedge clk) disable iff (!rst_n)
    blocks_q <= blocks_needed || step_q != SUM);

  a_empty_sums : assert property (@(posedge clk) disable iff (!rst_n)
    sums_empty |-> power_i_q == '0 && power_q_q == '0 && cross_sum_q == '0);

  // The update clock stops only where none of its registers would load
  a_update_stopped : assert property (@(posedge clk) disable iff (!rst_n)
    !update_en |=> {held_i_q, held_q_q, held_c_q, block_shift_q, scaled_i_q, scaled_q_q,
                    scaled_c_q, step_q, power_i_q, power_q_q, cross_sum_q, blocks_q, norm_q,
                    difference_q, correlation_q, product_q, gain_q, phase_q, pending_gain_q,
                    pending_phase_q}
               === $past({held_i_q, held_q_q, held_c_q, block_shift_q, scaled_i_q, scaled_q_q,
                          scaled_c_q, step_q, power_i_q, power_q_q, cross_sum_q, blocks_q,
                          norm_q, difference_q, correlation_q, product_q, gain_q, phase_q,
                          pending_gain_q, pending_phase_q}));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
