// =============================================================================
// ks_front_end_energy.sv
// Windowed power, wake level and power steps
// =============================================================================
module ks_front_end_energy
  import ks_pkg::*;
#(
  parameter int WINDOW_W = 34,
  parameter int SPLIT_W  = 29
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   test_mode,
  input  logic                   in_valid,
  input  sample_t [   LANES-1:0] in_lanes,
  input  logic                   in_mask,
  input  logic    [        15:0] energy_thresh,
  input  logic    [        15:0] step_thresh,
  input  logic                   locked,
  output logic                   energy_wake,
  output logic                   power_wake,
  output logic                   offset_wake,
  output logic                   window_wake,
  output logic                   power_step,
  output logic                   split_valid,
  output logic    [ SPLIT_W-1:0] split_i,
  output logic    [ SPLIT_W-1:0] split_q,
  output logic                   window_valid,
  output logic    [WINDOW_W-1:0] window_power
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int WINDOW_BEATS = 16;
  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int HALF_W = SQUARE_W + 2;
  localparam int BEAT_POWER_W = HALF_W + 1;
  localparam int THRESH_W = 16;
  localparam int REF_W = WINDOW_W + THRESH_W;
  localparam int MEAN_SHIFT = 6;
  localparam int STEP_FRAC = 8;
  localparam int BLOCK_W = $clog2(WINDOW_BEATS);
  localparam int BEAT_SUM_W = SAMPLE_W + 2;
  localparam int MEAN_W = BEAT_SUM_W + $clog2(WINDOW_BEATS);
  localparam int MEAN_SQUARE_W = 2 * MEAN_W - 1;
  localparam int SPREAD_W = WINDOW_W + MEAN_SHIFT + 1;

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic [BEAT_POWER_W-1:0] beat_power_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [REF_W-1:0] reference_t;
  typedef logic signed [BEAT_SUM_W-1:0] beat_sum_t;
  typedef logic signed [MEAN_W-1:0] mean_t;
  typedef logic [MEAN_SQUARE_W-1:0] mean_square_t;
  typedef logic [SPREAD_W-1:0] spread_t;

  function automatic square_t square(logic signed [SAMPLE_W-1:0] value);
    logic signed [SQUARE_W:0] extended;
    extended = (SQUARE_W + 1)'(value);
    return square_t'(extended * extended);
  endfunction

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  square_t [LANES-1:0] square_i_q;
  square_t [LANES-1:0] square_q_q;
  logic                valid_square_q;
  logic                mask_square_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_i_q     <= '0;
      square_q_q     <= '0;
      valid_square_q <= 1'b0;
      mask_square_q  <= 1'b0;
    end else begin
      valid_square_q <= in_valid;
      mask_square_q  <= in_valid && in_mask;
      if (in_valid) begin
        for (int l = 0; l < LANES; l++) begin
          square_i_q[l] <= square(in_lanes[l].i);
          square_q_q[l] <= square(in_lanes[l].q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat power
  // ---------------------------------------------------------------------------
  half_t       [        1:0] half_q;
  logic                      valid_half_q;
  logic                      mask_half_q;
  beat_power_t               beat_power_q;
  logic                      valid_beat_q;
  logic                      mask_beat_q;
  logic        [SPLIT_W-1:0] split_i_q;
  logic        [SPLIT_W-1:0] split_q_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q       <= '0;
      valid_half_q <= 1'b0;
      mask_half_q  <= 1'b0;
      beat_power_q <= '0;
      valid_beat_q <= 1'b0;
      mask_beat_q  <= 1'b0;
      split_i_q    <= '0;
      split_q_q    <= '0;
    end else begin
      valid_half_q <= valid_square_q;
      valid_beat_q <= valid_half_q;
      mask_half_q  <= mask_square_q;
      mask_beat_q  <= mask_half_q;
      if (valid_square_q) begin
        for (int h = 0; h < 2; h++) begin
          half_q[h] <= half_t'(square_i_q[2*h]) + half_t'(square_q_q[2*h])
                     + half_t'(square_i_q[2*h+1]) + half_t'(square_q_q[2*h+1]);
        end
        split_i_q <= SPLIT_W'(square_i_q[0]) + SPLIT_W'(square_i_q[1]) + SPLIT_W'(square_i_q[2])
                   + SPLIT_W'(square_i_q[3]);
        split_q_q <= SPLIT_W'(square_q_q[0]) + SPLIT_W'(square_q_q[1]) + SPLIT_W'(square_q_q[2])
                   + SPLIT_W'(square_q_q[3]);
      end
      if (valid_half_q) beat_power_q <= beat_power_t'(half_q[0]) + beat_power_t'(half_q[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Moving window and block history
  // ---------------------------------------------------------------------------
  // The history is a file of rows written in turn, so only one row is clocked
  // per beat. The beat count is the row pointer, and the row it points at
  // holds the beat written sixteen beats before, or zero after reset.
  window_t                   window_q;
  logic        [BLOCK_W-1:0] block_beat_q;
  logic                      block_end_q;
  logic                      valid_window_q;
  logic                      mask_window_q;
  window_t                   block_recent_q;
  beat_power_t               oldest_power;

  ks_ram_rows #(
    .T    (beat_power_t),
    .DEPTH(WINDOW_BEATS)
  ) u_history (
    .clk       (clk),
    .rst_n     (rst_n),
    .test_mode (test_mode),
    .write_en  (valid_beat_q),
    .write_addr(block_beat_q),
    .write_data(beat_power_q),
    .read_addr (block_beat_q),
    .read_data (oldest_power)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q       <= '0;
      block_beat_q   <= '0;
      block_end_q    <= 1'b0;
      valid_window_q <= 1'b0;
      mask_window_q  <= 1'b0;
      block_recent_q <= '0;
    end else begin
      valid_window_q <= valid_beat_q;
      mask_window_q  <= mask_beat_q;
      if (valid_beat_q) begin
        window_q     <= window_q + window_t'(beat_power_q) - window_t'(oldest_power);
        block_beat_q <= block_beat_q + 1'b1;
        block_end_q  <= &block_beat_q;
      end
      if (valid_window_q && block_end_q) block_recent_q <= window_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Window mean
  // ---------------------------------------------------------------------------
  // The wake level compares the power about the window's mean, so a DC
  // offset that the loop has not yet removed wakes neither the synchronizer
  // nor the AGC. The mean path starts at the input register, one stage ahead
  // of the power path, so that both windows are ready in the same cycle.
  // The beat sums are written two stages ahead of the beat power, so they
  // keep a file and a row pointer of their own. Delaying them to the power's
  // stage would cost more flops than the second pointer.
  typedef struct packed {
    beat_sum_t i;
    beat_sum_t q;
  } beat_sums_t;

  beat_sum_t                  beat_sum_i_q;
  beat_sum_t                  beat_sum_q_q;
  logic         [BLOCK_W-1:0] mean_row_q;
  beat_sums_t                 newest_sums;
  beat_sums_t                 oldest_sums;
  mean_t                      mean_i_q;
  mean_t                      mean_q_q;
  mean_square_t               mean_square_i_q;
  mean_square_t               mean_square_q_q;
  spread_t                    mean_power_q;

  assign newest_sums.i = beat_sum_i_q;
  assign newest_sums.q = beat_sum_q_q;

  ks_ram_rows #(
    .T    (beat_sums_t),
    .DEPTH(WINDOW_BEATS)
  ) u_mean_history (
    .clk       (clk),
    .rst_n     (rst_n),
    .test_mode (test_mode),
    .write_en  (valid_square_q),
    .write_addr(mean_row_q),
    .write_data(newest_sums),
    .read_addr (mean_row_q),
    .read_data (oldest_sums)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sum_i_q    <= '0;
      beat_sum_q_q    <= '0;
      mean_row_q      <= '0;
      mean_i_q        <= '0;
      mean_q_q        <= '0;
      mean_square_i_q <= '0;
      mean_square_q_q <= '0;
      mean_power_q    <= '0;
    end else begin
      if (in_valid) begin
        beat_sum_i_q <= beat_sum_t'(in_lanes[0].i) + beat_sum_t'(in_lanes[1].i)
                      + beat_sum_t'(in_lanes[2].i) + beat_sum_t'(in_lanes[3].i);
        beat_sum_q_q <= beat_sum_t'(in_lanes[0].q) + beat_sum_t'(in_lanes[1].q)
                      + beat_sum_t'(in_lanes[2].q) + beat_sum_t'(in_lanes[3].q);
      end

      if (valid_square_q) begin
        mean_row_q <= mean_row_q + 1'b1;
        mean_i_q   <= mean_i_q + mean_t'(beat_sum_i_q) - mean_t'(oldest_sums.i);
        mean_q_q   <= mean_q_q + mean_t'(beat_sum_q_q) - mean_t'(oldest_sums.q);
      end

      if (valid_half_q) begin
        mean_square_i_q <= mean_square_t'(mean_i_q * mean_i_q);
        mean_square_q_q <= mean_square_t'(mean_q_q * mean_q_q);
      end

      if (valid_beat_q) mean_power_q <= spread_t'(mean_square_i_q) + spread_t'(mean_square_q_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Step reference
  // ---------------------------------------------------------------------------
  // Unlocked, the reference moves to the block before the newest one at every
  // block end, so the product is formed from the newest block before it is
  // replaced. The first window with locked high becomes the reference until
  // locked falls, so the packet's own block-to-block variation cannot end it,
  // and the running reference returns at the next block end after that. The
  // first window after a gain change's settle is held the same way for 48
  // beats, until the blocks behind the running reference are settled too.
  localparam int SETTLE_HOLD = 48;
  localparam int HOLD_W = $clog2(SETTLE_HOLD + 1);

  reference_t              step_reference_q;
  logic                    lock_held_q;
  logic                    lock_capture;
  logic                    mask_seen_q;
  logic       [HOLD_W-1:0] settle_hold_q;
  logic                    settle_capture;

  assign lock_capture = valid_window_q && locked && !lock_held_q;
  assign settle_capture = valid_window_q && !mask_window_q && mask_seen_q && !lock_held_q
                        && !lock_capture;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_reference_q <= '0;
      lock_held_q      <= 1'b0;
      mask_seen_q      <= 1'b0;
      settle_hold_q    <= '0;
    end else begin
      if (!locked) lock_held_q <= 1'b0;
      else if (lock_capture) lock_held_q <= 1'b1;

      if (valid_window_q && mask_window_q) mask_seen_q <= 1'b1;
      else if (settle_capture) mask_seen_q <= 1'b0;

      if (settle_capture) settle_hold_q <= HOLD_W'(SETTLE_HOLD);
      else if (valid_window_q && settle_hold_q != '0) settle_hold_q <= settle_hold_q - 1'b1;

      if (lock_capture || settle_capture) begin
        step_reference_q <= step_thresh * window_q;
      end else if (valid_window_q && block_end_q && !lock_held_q && settle_hold_q == '0) begin
        step_reference_q <= step_thresh * block_recent_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wake level and step pulse
  // ---------------------------------------------------------------------------
  logic    wake;
  logic    step_level;
  logic    step_level_q;
  logic    energy_wake_q;
  logic    power_wake_q;
  logic    offset_wake_q;
  logic    power_step_q;
  logic    loud;
  window_t wake_level;
  spread_t spread;

  assign wake_level = window_t'(energy_thresh) << MEAN_SHIFT;
  assign loud       = window_q > wake_level;
  assign spread     = (spread_t'(window_q) << MEAN_SHIFT) - mean_power_q;
  assign wake       = spread > (spread_t'(energy_thresh) << (2 * MEAN_SHIFT));
  assign step_level = wake && ((reference_t'(window_q) << STEP_FRAC) > step_reference_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_wake_q <= 1'b0;
      power_wake_q  <= 1'b0;
      offset_wake_q <= 1'b0;
      step_level_q  <= 1'b0;
      power_step_q  <= 1'b0;
    end else begin
      power_step_q <= 1'b0;
      if (valid_window_q) begin
        energy_wake_q <= wake;
        power_wake_q  <= loud;
        offset_wake_q <= (spread_t'(mean_power_q) << 3) > spread;
        step_level_q  <= step_level;
        power_step_q  <= step_level && !step_level_q && !mask_window_q;
      end
    end
  end

  assign energy_wake  = energy_wake_q;
  assign power_wake   = power_wake_q;
  assign offset_wake  = offset_wake_q;
  assign window_wake  = wake;
  assign power_step   = power_step_q;
  assign split_valid  = valid_half_q;
  assign split_i      = split_i_q;
  assign split_q      = split_q_q;
  assign window_valid = valid_window_q;
  assign window_power = window_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_step_is_pulse : assert property (@(posedge clk) disable iff (!rst_n)
    power_step |=> !power_step);

  a_step_needs_wake : assert property (@(posedge clk) disable iff (!rst_n)
    power_step |-> energy_wake);

  a_reference_held : assert property (@(posedge clk) disable iff (!rst_n)
    lock_held_q && locked |=> $stable(step_reference_q));

  a_spread_positive : assert property (@(posedge clk) disable iff (!rst_n)
    valid_window_q |-> mean_power_q <= spread_t'(window_q) << MEAN_SHIFT);

  a_window_bound : assert property (@(posedge clk) disable iff (!rst_n)
    window_q <= window_t'(WINDOW_BEATS) * window_t'({BEAT_POWER_W{1'b1}}));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
