// =============================================================================
// ks_sync_auto.sv
// Lag-16 autocorrelation, window power and trigger metric
// =============================================================================
module ks_sync_auto
  import ks_pkg::*;
#(
  parameter int IN_W = 12
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               in_valid,
  input  logic signed [ LANES-1:0][IN_W-1:0] in_i,
  input  logic signed [ LANES-1:0][IN_W-1:0] in_q,
  input  logic        [TIME_W-1:0]           in_stamp,
  input  logic        [      15:0]           auto_thresh,
  output logic                               out_valid,
  output logic        [TIME_W-1:0]           out_stamp,
  output logic                               out_above,
  output logic                               out_above_half,
  output logic        [       4:0]           out_log_power,
  output logic                               out_clean,
  output logic                               block_valid,
  output logic signed [      31:0]           block_re,
  output logic signed [      31:0]           block_im
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int LAG_BEATS = 16 / LANES;
  localparam int WINDOW_BEATS = 64 / LANES;
  localparam int PRODUCT_W = 2 * IN_W;
  localparam int LANE_W = PRODUCT_W + 1;
  localparam int BEAT_SUM_W = LANE_W + 2;
  localparam int SUM_W = BEAT_SUM_W + $clog2(WINDOW_BEATS);
  localparam int POWER_W = SUM_W + 1;
  localparam int NORM_W = 16;
  localparam int NORM_SHIFT_W = $clog2(POWER_W);
  localparam int SQUARE_W = 2 * NORM_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [BEAT_SUM_W-1:0] beat_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic [NORM_W-1:0] norm_power_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [SQUARE_W+3:0] compare_t;

  function automatic square_t square(norm_t value);
    logic signed [SQUARE_W-1:0] result;
    result = value * value;
    return square_t'(result);
  endfunction

  typedef struct packed {
    product_t ac;
    product_t bd;
    product_t bc;
    product_t ad;
    product_t aa;
    product_t bb;
  } products_t;

  // ---------------------------------------------------------------------------
  // Lag line
  // ---------------------------------------------------------------------------
  logic signed [LAG_BEATS-1:0][LANES-1:0][IN_W-1:0] lag_i_q;
  logic signed [LAG_BEATS-1:0][LANES-1:0][IN_W-1:0] lag_q_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_i_q <= '0;
      lag_q_q <= '0;
    end else if (in_valid) begin
      lag_i_q <= {lag_i_q[LAG_BEATS-2:0], in_i};
      lag_q_q <= {lag_q_q[LAG_BEATS-2:0], in_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  function automatic product_t multiply(logic signed [IN_W-1:0] left,
                                        logic signed [IN_W-1:0] right);
    product_t result;
    result = left * right;
    return result;
  endfunction

  products_t [ LANES-1:0] product_q;
  logic      [TIME_W-1:0] stamp_product_q;
  logic                   valid_product_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q       <= '0;
      stamp_product_q <= '0;
      valid_product_q <= 1'b0;
    end else begin
      valid_product_q <= in_valid;
      if (in_valid) begin
        for (int l = 0; l < LANES; l++) begin
          product_q[l].ac <= multiply(in_i[l], lag_i_q[LAG_BEATS-1][l]);
          product_q[l].bd <= multiply(in_q[l], lag_q_q[LAG_BEATS-1][l]);
          product_q[l].bc <= multiply(in_q[l], lag_i_q[LAG_BEATS-1][l]);
          product_q[l].ad <= multiply(in_i[l], lag_q_q[LAG_BEATS-1][l]);
          product_q[l].aa <= multiply(in_i[l], in_i[l]);
          product_q[l].bb <= multiply(in_q[l], in_q[l]);
        end
        stamp_product_q <= in_stamp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane and beat sums
  // ---------------------------------------------------------------------------
  lane_t [ LANES-1:0] lane_re_q;
  lane_t [ LANES-1:0] lane_im_q;
  lane_t [ LANES-1:0] lane_power_q;
  logic  [TIME_W-1:0] stamp_lane_q;
  logic               valid_lane_q;
  beat_t              beat_re_q;
  beat_t              beat_im_q;
  beat_t              beat_power_q;
  logic  [TIME_W-1:0] stamp_beat_q;
  logic               valid_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_re_q    <= '0;
      lane_im_q    <= '0;
      lane_power_q <= '0;
      stamp_lane_q <= '0;
      valid_lane_q <= 1'b0;
      beat_re_q    <= '0;
      beat_im_q    <= '0;
      beat_power_q <= '0;
      stamp_beat_q <= '0;
      valid_beat_q <= 1'b0;
    end else begin
      valid_lane_q <= valid_product_q;
      valid_beat_q <= valid_lane_q;
      if (valid_product_q) begin
        for (int l = 0; l < LANES; l++) begin
          lane_re_q[l]    <= lane_t'(product_q[l].ac) + lane_t'(product_q[l].bd);
          lane_im_q[l]    <= lane_t'(product_q[l].bc) - lane_t'(product_q[l].ad);
          lane_power_q[l] <= lane_t'(product_q[l].aa) + lane_t'(product_q[l].bb);
        end
        stamp_lane_q <= stamp_product_q;
      end
      if (valid_lane_q) begin
        beat_re_q    <= beat_t'(lane_re_q[0]) + beat_t'(lane_re_q[1])
                      + beat_t'(lane_re_q[2]) + beat_t'(lane_re_q[3]);
        beat_im_q    <= beat_t'(lane_im_q[0]) + beat_t'(lane_im_q[1])
                      + beat_t'(lane_im_q[2]) + beat_t'(lane_im_q[3]);
        beat_power_q <= beat_t'(lane_power_q[0]) + beat_t'(lane_power_q[1])
                      + beat_t'(lane_power_q[2]) + beat_t'(lane_power_q[3]);
        stamp_beat_q <= stamp_lane_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Moving sums over 64 samples
  // ---------------------------------------------------------------------------
  beat_t [        WINDOW_BEATS-1:0] history_re_q;
  beat_t [        WINDOW_BEATS-1:0] history_im_q;
  beat_t [        WINDOW_BEATS-1:0] history_power_q;
  sum_t                             sum_re_q;
  sum_t                             sum_im_q;
  sum_t                             sum_power_q;
  sum_t  [           LAG_BEATS-1:0] lagged_power_q;
  logic  [              TIME_W-1:0] stamp_sum_q;
  logic                             valid_sum_q;
  logic  [$clog2(WINDOW_BEATS)-1:0] block_beat_q;
  logic                             block_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_re_q    <= '0;
      history_im_q    <= '0;
      history_power_q <= '0;
      sum_re_q        <= '0;
      sum_im_q        <= '0;
      sum_power_q     <= '0;
      lagged_power_q  <= '0;
      stamp_sum_q     <= '0;
      valid_sum_q     <= 1'b0;
      block_beat_q    <= '0;
      block_end_q     <= 1'b0;
    end else begin
      valid_sum_q <= valid_beat_q;
      if (valid_beat_q) begin
        history_re_q <= {history_re_q[WINDOW_BEATS-2:0], beat_re_q};
        history_im_q <= {history_im_q[WINDOW_BEATS-2:0], beat_im_q};
        history_power_q <= {history_power_q[WINDOW_BEATS-2:0], beat_power_q};
        sum_re_q <= sum_re_q + sum_t'(beat_re_q) - sum_t'(history_re_q[WINDOW_BEATS-1]);
        sum_im_q <= sum_im_q + sum_t'(beat_im_q) - sum_t'(history_im_q[WINDOW_BEATS-1]);
        sum_power_q <= sum_power_q + sum_t'(beat_power_q) - sum_t'(history_power_q[WINDOW_BEATS-1]);
        lagged_power_q <= {lagged_power_q[LAG_BEATS-2:0], sum_power_q};
        stamp_sum_q <= stamp_beat_q;
        block_beat_q <= block_beat_q + 1'b1;
        block_end_q <= &block_beat_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  // The power is that of both windows of the lag product, so |C| never exceeds
  // half of it and the metric stays below one on a falling edge as well.
  power_t both_power;

  assign both_power = power_t'(sum_power_q) + power_t'(lagged_power_q[LAG_BEATS-1]);

  function automatic logic [NORM_SHIFT_W-1:0] norm_shift(power_t value);
    logic [NORM_SHIFT_W-1:0] amount;
    amount = '0;
    for (int b = NORM_W; b < POWER_W; b++) begin
      if (value[b]) amount = NORM_SHIFT_W'(b - NORM_W + 1);
    end
    return amount;
  endfunction

  // Position of the leading one of the power, for the cross-correlation scale
  function automatic logic [4:0] leading_one(power_t value);
    logic [4:0] position;
    position = '0;
    for (int b = 1; b < POWER_W; b++) begin
      if (value[b]) position = 5'(b);
    end
    return position;
  endfunction

  logic        [             4:0] log_power_q;
  norm_t                          norm_re_q;
  norm_t                          norm_im_q;
  norm_power_t                    norm_power_q;
  logic        [      TIME_W-1:0] stamp_norm_q;
  logic                           valid_norm_q;
  logic        [NORM_SHIFT_W-1:0] shift;

  assign shift = norm_shift(both_power);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_re_q    <= '0;
      norm_im_q    <= '0;
      norm_power_q <= '0;
      log_power_q  <= '0;
      stamp_norm_q <= '0;
      valid_norm_q <= 1'b0;
    end else begin
      valid_norm_q <= valid_sum_q;
      if (valid_sum_q) begin
        log_power_q  <= leading_one(both_power);
        norm_re_q    <= norm_t'(sum_re_q >>> shift);
        norm_im_q    <= norm_t'(sum_im_q >>> shift);
        norm_power_q <= norm_power_t'(both_power >> shift);
        stamp_norm_q <= stamp_sum_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Metric products
  // ---------------------------------------------------------------------------
  square_t                  thresh_product;
  square_t                  square_re_q;
  square_t                  square_im_q;
  norm_power_t              thresh_power_q;
  norm_power_t              power_pass_q;
  logic        [TIME_W-1:0] stamp_square_q;
  logic        [       4:0] log_square_q;
  logic                     valid_square_q;
  square_t                  magnitude_q;
  square_t                  limit_q;
  square_t                  power_square_q;
  logic        [TIME_W-1:0] stamp_limit_q;
  logic        [       4:0] log_limit_q;
  logic                     valid_limit_q;

  assign thresh_product = auto_thresh * norm_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_re_q    <= '0;
      square_im_q    <= '0;
      thresh_power_q <= '0;
      power_pass_q   <= '0;
      stamp_square_q <= '0;
      log_square_q   <= '0;
      valid_square_q <= 1'b0;
      magnitude_q    <= '0;
      limit_q        <= '0;
      power_square_q <= '0;
      stamp_limit_q  <= '0;
      log_limit_q    <= '0;
      valid_limit_q  <= 1'b0;
    end else begin
      valid_square_q <= valid_norm_q;
      valid_limit_q  <= valid_square_q;
      if (valid_norm_q) begin
        square_re_q <= square(norm_re_q);
        square_im_q <= square(norm_im_q);
        thresh_power_q <= norm_power_t'(thresh_product >> NORM_W);
        power_pass_q <= norm_power_q;
        stamp_square_q <= stamp_norm_q;
        log_square_q <= log_power_q;
      end
      if (valid_square_q) begin
        magnitude_q    <= square_re_q + square_im_q;
        limit_q        <= thresh_power_q * power_pass_q;
        power_square_q <= power_pass_q * power_pass_q;
        stamp_limit_q  <= stamp_square_q;
        log_limit_q    <= log_square_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold flags
  // ---------------------------------------------------------------------------
  // |C|^2 * 2^18 > thr * P^2 with P the power of both windows, which is
  // |C|^2 / (P/2)^2 > thr / 2^16 in the normalized scale. The clean flag is
  // the same metric above 0.75, an SNR of about 8 dB on the training.
  logic              above_q;
  logic              above_half_q;
  logic              clean_q;
  logic [TIME_W-1:0] stamp_out_q;
  logic [       4:0] log_out_q;
  logic              valid_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q      <= 1'b0;
      above_half_q <= 1'b0;
      clean_q      <= 1'b0;
      stamp_out_q  <= '0;
      log_out_q    <= '0;
      valid_out_q  <= 1'b0;
    end else begin
      valid_out_q <= valid_limit_q;
      if (valid_limit_q) begin
        above_q <= (compare_t'(magnitude_q) << 2) > compare_t'(limit_q);
        above_half_q <= (compare_t'(magnitude_q) << 3) > compare_t'(limit_q);
        clean_q      <= (compare_t'(magnitude_q) << 4)
                      > (compare_t'(power_square_q) << 1) + compare_t'(power_square_q);
        stamp_out_q <= stamp_limit_q;
        log_out_q   <= log_limit_q;
      end
    end
  end

  assign out_valid      = valid_out_q;
  assign out_stamp      = stamp_out_q;
  assign out_above      = above_q;
  assign out_above_half = above_half_q;
  assign out_log_power  = log_out_q;
  assign out_clean      = clean_q;

  // Every sixteenth window is a whole block of 64 samples
  assign block_valid    = valid_sum_q && block_end_q;
  assign block_re       = 32'(sum_re_q);
  assign block_im       = 32'(sum_im_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Each truncating shift can add one to |C| against P/2
  function automatic logic magnitude_bound(square_t magnitude, norm_power_t power);
    logic [  NORM_W-1:0] half;
    logic [SQUARE_W+1:0] bound;
    half  = NORM_W'(power >> 1) + NORM_W'(2);
    bound = half * half;
    return (SQUARE_W + 2)'(magnitude) <= bound;
  endfunction

  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_latency : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ##8 out_valid);

  a_half_below_full : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_above |-> out_above_half);

  // Cauchy-Schwarz bound of the correlation by the power of its two windows
  a_correlation_bound : assert property (@(posedge clk) disable iff (!rst_n)
    valid_square_q |-> magnitude_bound(square_re_q + square_im_q, power_pass_q));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
