// =============================================================================
// ks_joint_est_window.sv
// Projection window start from the span powers
// =============================================================================
module ks_joint_est_window
  import ks_joint_est_pkg::*;
(
  input logic             clk,
  input logic             rst_n,
  input logic             clear,
  input logic [      3:0] log2n,
  input logic [TAP_W-1:0] taps,

  // Tap powers of the centre component, one group of 16 a cycle
  input logic                                             span_valid,
  input logic                                             span_noise,
  input logic signed [SPAN_INDEX_W-1:0]                   span_group,
  input logic        [ENGINE_LANES-1:0][SPAN_POWER_W-1:0] span_power,

  output logic signed [START_W-1:0] window_start,
  output logic                      done
);

  localparam int L = ENGINE_LANES;
  localparam int C = CANDIDATES;
  localparam int S_W = SPAN_SUM_W;
  localparam int HEAD = 3 * L;

  // ---------------------------------------------------------------------------
  // Running sums over the span
  // ---------------------------------------------------------------------------
  // I(t) is the sum of the powers from tap -16 to tap t. The candidate at
  // t0 = c - 16 holds I(t0 + L' - 1) - I(t0 - 1), so the sums are kept for
  // taps -16 to 15 (tail) and for taps L' - 17 to L' + 15 (head). The head
  // starts r = (L' - 17) mod 16 lanes into its first group.
  logic signed [8:0] head_from;
  logic signed [5:0] head_group;
  logic        [3:0] head_lane;
  logic signed [5:0] last_group;

  // The window length is constant through an estimate, so its groups are
  // registered to keep them off the paths of the head shift
  assign head_from = 9'(taps) - 9'sd17;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_group <= '0;
      head_lane  <= '0;
      last_group <= '0;
    end else begin
      head_group <= 6'(head_from >>> LANE_BITS);
      head_lane  <= head_from[3:0];
      last_group <= 6'((9'(taps) + 9'd15) >> LANE_BITS);
    end
  end

  // Input and the prefix within the group
  logic                                    in_valid_q;
  logic                                    in_noise_q;
  logic signed [SPAN_INDEX_W-1:0]          in_group_q;
  logic        [           L-1:0][S_W-1:0] in_power_q;
  logic                                    pre_valid_q;
  logic                                    pre_noise_q;
  logic signed [SPAN_INDEX_W-1:0]          pre_group_q;
  logic        [           L-1:0][S_W-1:0] pre_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q  <= 1'b0;
      pre_valid_q <= 1'b0;
    end else begin
      in_valid_q  <= span_valid && !clear;
      pre_valid_q <= in_valid_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (span_valid) begin
      in_noise_q <= span_noise;
      in_group_q <= span_group;
      for (int l = 0; l < L; l++) in_power_q[l] <= S_W'(span_power[l]);
    end
  end

  // Inclusive prefix in four levels
  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      logic [L-1:0][S_W-1:0] level;
      level = in_power_q;
      for (int k = 0; k < LANE_BITS; k++) begin
        logic [L-1:0][S_W-1:0] next;
        next = level;
        for (int l = 0; l < L; l++) begin
          if (((l >> k) & 1) != 0) next[l] = level[l] + level[((l>>k)<<k)-1];
        end
        level = next;
      end
      pre_q       <= level;
      pre_noise_q <= in_noise_q;
      pre_group_q <= in_group_q;
    end
  end

  // Running total and capture
  logic [ S_W-1:0]          total;
  logic [ S_W-1:0]          noise_total;
  logic [   L-1:0][S_W-1:0] running;
  logic [   C-1:0][S_W-1:0] tail;
  logic [HEAD-1:0][S_W-1:0] head_raw;
  logic                     captured;

  always_comb begin
    for (int l = 0; l < L; l++) running[l] = total + pre_q[l];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total       <= '0;
      noise_total <= '0;
      captured    <= 1'b0;
    end else if (clear) begin
      total       <= '0;
      noise_total <= '0;
      captured    <= 1'b0;
    end else begin
      captured <= pre_valid_q && !pre_noise_q && 6'(pre_group_q) == last_group;
      if (pre_valid_q) begin
        if (pre_noise_q) noise_total <= noise_total + pre_q[L-1];
        else total <= total + pre_q[L-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    tail[0] <= '0;
    if (pre_valid_q && !pre_noise_q) begin
      for (int l = 0; l < L; l++) begin
        if (pre_group_q == -SPAN_INDEX_W'(1)) tail[1+l] <= running[l];
        if (pre_group_q == '0) tail[1+L+l] <= running[l];
      end
      for (int k = 0; k < 3; k++) begin
        if (6'(pre_group_q) == head_group + 6'(k)) begin
          for (int l = 0; l < L; l++) head_raw[k*L+l] <= running[l];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  // The head is shifted by r lanes, and every candidate's energy is the
  // difference of its two sums
  logic [C-1:0][S_W-1:0] head;
  logic [C-1:0][S_W-1:0] energy;
  logic [  3:0]          stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage <= '0;
    else if (clear) stage <= '0;
    else stage <= {stage[2:0], captured};
  end

  always_comb begin
    logic [HEAD-1:0][S_W-1:0] shifted;
    shifted = head_raw;
    for (int k = LANE_BITS - 1; k >= 0; k--) begin
      if (head_lane[k]) begin
        for (int i = 0; i < HEAD; i++) shifted[i] = i + (1 << k) < HEAD ? shifted[i+(1<<k)] : '0;
      end
    end
    for (int c = 0; c < C; c++) head[c] = shifted[c];
  end

  always_ff @(posedge clk) begin
    if (captured) begin
      for (int c = 0; c < C; c++) energy[c] <= head[c] - tail[c];
    end
  end

  // Largest energy by a tree of pairs, three levels a cycle
  localparam int LEVEL1 = 5;

  function automatic logic [S_W-1:0] larger(input logic [S_W-1:0] a, input logic [S_W-1:0] b);
    return a > b ? a : b;
  endfunction

  logic [LEVEL1-1:0][S_W-1:0] partial;
  logic [   S_W-1:0]          best;

  // Odd counts pass their last entry up unchanged
  function automatic logic [S_W-1:0] pair(input logic [C-1:0][S_W-1:0] values, input int count,
                                          input int position);
    return 2 * position + 1 < count ? larger(values[2*position], values[2*position+1]) :
      values[2*position];
  endfunction

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      logic [C-1:0][S_W-1:0] level_one;
      logic [C-1:0][S_W-1:0] level_two;
      level_one = '0;
      level_two = '0;
      for (int i = 0; i < 17; i++) level_one[i] = pair(energy, C, i);
      for (int i = 0; i < 9; i++) level_two[i] = pair(level_one, 17, i);
      for (int i = 0; i < LEVEL1; i++) partial[i] <= pair(level_two, 9, i);
    end
    if (stage[1]) begin
      best <=
        larger(larger(larger(partial[0], partial[1]), larger(partial[2], partial[3])), partial[4]);
    end
  end

  // Tie rule, then the latest candidate that passes it. The margin is four
  // taps of the noise sum, K E + 4 Z >= K max E, with K = 2^noise_log.
  logic [C-1:0] passes;
  logic [  5:0] chosen;
  logic [  3:0] noise_log;

  assign noise_log = two_noise_groups(log2n) ? 4'd5 : 4'd4;

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      logic [S_W+6:0] threshold;
      threshold = (S_W + 7)'(best) << noise_log;
      for (int c = 0; c < C; c++) begin
        passes[c] <= ((S_W + 7)'(energy[c]) << noise_log) + ((S_W + 7)'(noise_total) << 2)
                     >= threshold;
      end
    end
  end

  always_comb begin
    chosen = '0;
    for (int c = 0; c < C; c++) if (passes[c]) chosen = 6'(c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_start <= '0;
      done         <= 1'b0;
    end else begin
      done <= stage[3] && !clear;
      if (stage[3]) window_start <= START_W'(chosen) - START_W'(WINDOW_GUARD);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic logic sums_rise(input logic [C-1:0][S_W-1:0] upper,
                                     input logic [C-1:0][S_W-1:0] lower);
    for (int c = 0; c < C; c++) if (upper[c] < lower[c]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic powers_fit(input logic [L-1:0][SPAN_POWER_W-1:0] powers);
    for (int l = 0; l < L; l++) if ((powers[l] >> (S_W - 2)) != '0) return 1'b0;
    return 1'b1;
  endfunction

  // verilator lint_off SYNCASYNCNET
  a_groups_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_q && pre_valid_q && !in_noise_q && !pre_noise_q |-> in_group_q == pre_group_q + 1'b1);

  a_sums_rise :
  assert property (@(posedge clk) disable iff (!rst_n) captured |-> sums_rise(head, tail));

  a_powers_fit :
  assert property (@(posedge clk) disable iff (!rst_n) span_valid |-> powers_fit(span_power));

  a_chosen_passes :
  assert property (@(posedge clk) disable iff (!rst_n) stage[3] |-> passes != '0);

  // The noise groups follow the last span group closely enough to be summed
  // before the tie rule reads them
  a_noise_before_rule :
  assert property (@(posedge clk) disable iff (!rst_n) (|stage[3:2]) |-> !(pre_valid_q && pre_noise_q));
  // verilator lint_on SYNCASYNCNET

endmodule
