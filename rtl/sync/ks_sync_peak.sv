// =============================================================================
// ks_sync_peak.sv
// Peak search, first-path timing and fine CFO
// =============================================================================
module ks_sync_peak
  import ks_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               clear,
  input  logic                               enable,
  input  logic                               in_valid,
  input  logic        [     LANES-1:0]       in_above,
  input  logic                               in_spread,
  input  logic        [    TIME_W-1:0]       in_stamp,
  input  logic        [     LANES-1:0][23:0] in_power,
  input  logic        [     LANES-1:0][23:0] in_excess,
  input  logic        [     LANES-1:0]       in_path,
  input  logic        [     LANES-1:0]       in_far_path,
  input  logic signed [     LANES-1:0][ 9:0] in_first_re,
  input  logic signed [     LANES-1:0][ 9:0] in_first_im,
  input  logic signed [     LANES-1:0][ 9:0] in_second_re,
  input  logic signed [     LANES-1:0][ 9:0] in_second_im,
  input  logic signed [   PHASE_W-1:0]       coarse_cfo,
  input  logic                               coarse_ready,
  input  logic        [          15:0]       step,
  input  logic                               low_snr,
  input  logic        [ BACKOFF_W-1:0]       backoff,
  input  logic        [CHAN_LEN_W-1:0]       chan_len,
  input  logic        [CHAN_LEN_W-1:0]       prefix,
  input  logic        [           3:0]       reach,
  input  logic        [           5:0]       delay,
  output logic                               busy,
  output logic                               pending,
  output logic                               found,
  output sync_det_t                          det
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int POWER_W = 24;
  localparam int HALF_W = 10;
  localparam int METRIC_W = 2 * HALF_W + 1;
  localparam int PRE_BEATS = 4;
  localparam int BEATS = PRE_BEATS + 4;
  localparam int LAGS = BEATS * LANES;
  localparam int INDEX_W = $clog2(LAGS);
  localparam int SLOT_W = $clog2(BEATS);
  localparam int XY_W = 16;
  localparam int STAGES = 10;
  localparam int HALF_SHIFT = 11;
  localparam int ADVANCE_SHIFT = 4;
  localparam int ADVANCE_W = 2 * HALF_W + 1;
  localparam int METRIC_SHIFT = 5;
  localparam int LIMIT = 1 << 13;
  localparam int WEIGHT_SHIFT = 6;
  localparam int CLOSE_SHIFT = 2;
  localparam int FAR_SHIFT = 4;
  localparam int DEEP_SHIFT = 5;
  localparam int DEEP_REACH = 12;
  localparam int LOOK_BACK = 15;
  localparam int CANDIDATES = LOOK_BACK + 1;
  localparam int EXTRA_BEATS = 7;
  localparam int SEEN = (BEATS + EXTRA_BEATS) * LANES;
  localparam int ENERGY_SHIFT = 6;
  localparam int NEAR_SHIFT = 4;
  localparam int HORIZON = 15;
  localparam int ENERGY_W = POWER_W - ENERGY_SHIFT;
  localparam int CUMULATIVE_W = ENERGY_W + $clog2(SEEN);
  localparam int OFFSET_W = $clog2(CANDIDATES + 1 + SEEN);
  localparam int PADDED = (1 << OFFSET_W) + CANDIDATES;
  localparam int TOP_PAD = PADDED - CANDIDATES - SEEN;
  localparam int EXTRA_W = $clog2(EXTRA_BEATS + 1);
  localparam int QUIET_W = $clog2(SEEN + 1);
  localparam int LEAN_W = CHAN_LEN_W + 3;
  localparam int TAIL_MARGIN = 4;
  localparam int FRAMER_BACKOFF = 48;
  localparam int DELAY_BEATS = (SYNC_REF_LEN - SYNC_DET_LEN) / LANES;
  localparam int DELAY_W = $clog2(DELAY_BEATS + 1);

  typedef logic [POWER_W-1:0] power_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic signed [XY_W-1:0] coord_t;
  typedef logic signed [ADVANCE_W-1:0] advance_t;
  typedef logic signed [PHASE_W-1:0] word_t;
  typedef logic [CUMULATIVE_W-1:0] cumulative_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic signed [LEAN_W-1:0] lean_t;

  typedef struct packed {
    power_t     power;
    power_t     excess;
    logic [1:0] lane;
    half_t      first_re;
    half_t      first_im;
    half_t      second_re;
    half_t      second_im;
  } candidate_t;

  typedef enum logic [1:0] {
    IDLE,
    TRACK,
    REFINE,
    SETTLE
  } state_e;

  // ---------------------------------------------------------------------------
  // Delayed crossing
  // ---------------------------------------------------------------------------
  // A crossing is decided on the detection flags and taken on the timing
  // stream, whose beat with the same lags comes delay beats later. With no
  // delay (N = 64) it is taken at once. The search enters PEAK on the
  // crossing, so at most one is in flight, and the clear drops it.
  state_e               state_q;
  logic   [DELAY_W-1:0] pending_q;
  logic                 detect_single;
  logic                 detected;
  logic                 crossing;

  assign detect_single = enable && (|in_above);
  assign detected = state_q == IDLE && pending_q == '0 && in_valid
                  && (detect_single || (enable && in_spread));
  assign crossing = (in_valid && pending_q == DELAY_W'(1)) || (detected && delay == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (clear) begin
      pending_q <= '0;
    end else if (detected) begin
      pending_q <= DELAY_W'(delay);
    end else if (in_valid && pending_q != '0) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Strongest lane of a beat
  // ---------------------------------------------------------------------------
  logic   [1:0] beat_lane;
  power_t       beat_power;

  always_comb begin
    logic [1:0] low_lane;
    logic [1:0] high_lane;
    low_lane   = in_power[1] > in_power[0] ? 2'd1 : 2'd0;
    high_lane  = in_power[3] > in_power[2] ? 2'd3 : 2'd2;
    beat_lane  = in_power[high_lane] > in_power[low_lane] ? high_lane : low_lane;
    beat_power = in_power[beat_lane];
  end

  // ---------------------------------------------------------------------------
  // Strongest lags of the last four beats
  // ---------------------------------------------------------------------------
  // A spread crossing can come after the strongest path has passed, and on a
  // channel spread over the prefix the detection correlation can cross on a
  // lag well after the strongest tap, so the peak of every crossing is also
  // sought in the four beats before the crossing beat. The older beats are
  // reduced ahead, and ties keep the earlier beat.
  candidate_t       current;
  candidate_t       last_q;
  candidate_t       before_q;
  candidate_t       pair_q;
  logic             pair_older_q;
  candidate_t       older_q;
  logic       [2:0] older_back_q;
  candidate_t       previous;
  logic       [2:0] previous_back;

  assign current = '{
      power: beat_power,
      excess: in_excess[beat_lane],
      lane: beat_lane,
      first_re: in_first_re[beat_lane],
      first_im: in_first_im[beat_lane],
      second_re: in_second_re[beat_lane],
      second_im: in_second_im[beat_lane]
    };

  always_comb begin
    if (older_q.power >= last_q.power) begin
      previous      = older_q;
      previous_back = older_back_q;
    end else begin
      previous      = last_q;
      previous_back = 3'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q       <= '0;
      before_q     <= '0;
      pair_q       <= '0;
      pair_older_q <= 1'b0;
      older_q      <= '0;
      older_back_q <= '0;
    end else if (in_valid) begin
      last_q       <= current;
      before_q     <= last_q;
      pair_q       <= before_q.power >= last_q.power ? before_q : last_q;
      pair_older_q <= before_q.power >= last_q.power;
      older_q      <= pair_q.power >= last_q.power ? pair_q : last_q;
      older_back_q <= pair_q.power < last_q.power ? 3'd2 : pair_older_q ? 3'd4 : 3'd3;
    end
  end

  // ---------------------------------------------------------------------------
  // Window of 32 lags and its extension
  // ---------------------------------------------------------------------------
  // The peak window holds four beats before the crossing beat, the crossing
  // beat and three more, oldest lag at index 0, so the 15 lags before a peak
  // in the crossing beat are in it. Ties keep the earliest lag. The energy
  // history goes on for seven beats past the window while the fine CORDIC
  // runs, so that the window energies see the channel's tail
  // without adding latency.
  power_t      [   LAGS-1:0] history_q;
  logic        [   LAGS-1:0] path_q;
  logic        [   LAGS-1:0] far_path_q;
  cumulative_t               running_q;
  cumulative_t [   SEEN-1:0] cumulative_q;
  logic        [EXTRA_W-1:0] extra_q;
  slot_t                     slot_q;
  power_t                    peak_power_q;
  power_t                    peak_excess_q;
  index_t                    peak_index_q;
  half_t                     first_re_q;
  half_t                     first_im_q;
  half_t                     second_re_q;
  half_t                     second_im_q;
  logic        [ TIME_W-1:0] base_lag_q;
  logic                      look_back;
  logic                      take_peak;
  logic                      extending;
  logic                      history_shift;
  candidate_t                taken;
  slot_t                     taken_slot;
  cumulative_t [  LANES-1:0] beat_cumulative;
  cumulative_t               beat_total;
  logic        [QUIET_W-1:0] quiet_q;
  logic        [QUIET_W-1:0] beat_quiet;

  assign look_back = crossing && previous.power >= beat_power;
  assign take_peak = crossing || (state_q == TRACK && in_valid && beat_power > peak_power_q);
  assign taken = look_back ? previous : current;
  assign taken_slot = look_back ? slot_t'(PRE_BEATS) - slot_t'(previous_back)
                    : crossing ? slot_t'(PRE_BEATS) : slot_q;
  assign extending = (state_q == REFINE || state_q == SETTLE) && extra_q != EXTRA_W'(EXTRA_BEATS);
  assign history_shift = in_valid && (state_q == IDLE || state_q == TRACK || extending);

  // Running sum of the scaled lag excess before each lag
  always_comb begin
    cumulative_t sum;
    sum = running_q;
    for (int l = 0; l < LANES; l++) begin
      beat_cumulative[l] = sum;
      sum += cumulative_t'(in_excess[l] >> ENERGY_SHIFT);
    end
    beat_total = sum;
  end

  // Lags seen since the last lag with excess
  always_comb begin
    beat_quiet = quiet_q > QUIET_W'(SEEN - LANES) ? QUIET_W'(SEEN) : quiet_q + QUIET_W'(LANES);
    for (int l = 0; l < LANES; l++) begin
      if ((in_excess[l] >> ENERGY_SHIFT) != '0) beat_quiet = QUIET_W'(LANES - 1 - l);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q     <= '0;
      path_q        <= '0;
      far_path_q    <= '0;
      running_q     <= '0;
      cumulative_q  <= '0;
      quiet_q       <= QUIET_W'(SEEN);
      extra_q       <= '0;
      slot_q        <= '0;
      peak_power_q  <= '0;
      peak_excess_q <= '0;
      peak_index_q  <= '0;
      first_re_q    <= '0;
      first_im_q    <= '0;
      second_re_q   <= '0;
      second_im_q   <= '0;
      base_lag_q    <= '0;
    end else begin
      if (in_valid && (state_q == IDLE || state_q == TRACK)) begin
        history_q  <= {in_power, history_q[LAGS-1:LANES]};
        path_q     <= {in_path, path_q[LAGS-1:LANES]};
        far_path_q <= {in_far_path, far_path_q[LAGS-1:LANES]};
      end
      if (history_shift) begin
        running_q    <= beat_total;
        cumulative_q <= {beat_cumulative, cumulative_q[SEEN-1:LANES]};
        quiet_q      <= beat_quiet;
      end
      if (state_q == TRACK) extra_q <= '0;
      else if (extending && in_valid) extra_q <= extra_q + 1'b1;
      if (crossing) begin
        slot_q     <= slot_t'(PRE_BEATS + 1);
        base_lag_q <= in_stamp - (PRE_BEATS * LANES + SYNC_DET_LEN - 1);
      end else if (state_q == TRACK && in_valid) begin
        slot_q <= slot_q + 1'b1;
      end
      if (take_peak) begin
        peak_power_q  <= taken.power;
        peak_excess_q <= taken.excess;
        peak_index_q  <= index_t'({taken_slot, taken.lane});
        first_re_q    <= taken.first_re;
        first_im_q    <= taken.first_im;
        second_re_q   <= taken.second_re;
        second_im_q   <= taken.second_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Paths near the peak
  // ---------------------------------------------------------------------------
  // Of the 15 lags before the peak, a lag within 6 dB of the peak counts when
  // it is a path and one within 12 dB when it is a path no more than reach
  // lags before the peak, so that a sidelobe of the correlation does not pass
  // for a first path. Under a peak of at least 96 P_T a far path within
  // 15 dB and 12 lags counts as well, which a lower peak or a longer reach
  // would open to the sidelobes ahead of the channel. The peak's 8 P_T is its
  // power less its excess. A start more than L lags before the peak would
  // leave the peak outside the projection window, so neither a path nor an
  // energy candidate is taken from there.
  logic [        4:0] window_reach;
  logic [   LAGS-1:0] close;
  logic [   LAGS-1:0] far;
  logic [   LAGS-1:0] deep;
  logic [   LAGS-1:0] near;
  power_t             path_floor;
  logic [POWER_W+3:0] floor_scaled;
  logic               strong_peak;

  assign path_floor   = peak_power_q - peak_excess_q;
  assign floor_scaled = {1'b0, path_floor, 3'b000} + {2'b00, path_floor, 2'b00};
  assign strong_peak  = floor_scaled <= {4'b0000, peak_power_q};

  assign window_reach = chan_len > CHAN_LEN_W'(LOOK_BACK) ? 5'(LOOK_BACK)
                      : chan_len == '0 ? 5'd1 : 5'(chan_len);

  always_comb begin
    for (int i = 0; i < LAGS; i++) begin
      close[i] = {history_q[i], CLOSE_SHIFT'(0)} >= {CLOSE_SHIFT'(0), peak_power_q};
      far[i] = {history_q[i], FAR_SHIFT'(0)} >= {FAR_SHIFT'(0), peak_power_q};
      deep[i] = {history_q[i], DEEP_SHIFT'(0)} >= {DEEP_SHIFT'(0), peak_power_q};
      near[i]  = ((close[i] && path_q[i])
                  || (far[i] && path_q[i] && i + int'(reach) >= int'(peak_index_q))
                  || (deep[i] && far_path_q[i] && strong_peak
                      && i + DEEP_REACH >= int'(peak_index_q)
                      && i + int'(reach) >= int'(peak_index_q)))
               && index_t'(i) <= peak_index_q && i + int'(window_reach) >= int'(peak_index_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Window energies
  // ---------------------------------------------------------------------------
  // Candidate i starts at lag peak - 15 + i, and its window runs from b lags
  // before the start to L lags after it. Every candidate sees the same
  // window length, with b cut to the lags before the oldest candidate and L
  // cut to the lags seen after the peak. The energy of a window is the
  // difference of two running sums. The sums are padded in front with the
  // sum before lag 0, so candidate i reads padded entry peak + 1 + i - b at
  // its window start and peak + 1 + i + L at its end. The padding at the top
  // repeats the last sum, so that no offset can read past the array.
  //
  // A path is taken as the start only when its check window holds 15/16 of
  // the largest check energy. That window is one lag longer than L, so that
  // a path L lags after the start still counts, and ends 15 lags after the
  // peak at the latest, so that a sidelobe beyond the channel cannot rule a
  // first path out.
  cumulative_t [      PADDED-1:0] padded;
  offset_t                        front_offset_q;
  offset_t                        tail_offset_q;
  logic        [  CANDIDATES-1:0] candidate_valid_q;
  logic        [  CANDIDATES-1:0] flagged_q;
  offset_t                        horizon_offset_q;
  cumulative_t                    horizon_sum_q;
  cumulative_t [  CANDIDATES-1:0] check_q;
  cumulative_t [CANDIDATES/2-1:0] pair_check_q;
  cumulative_t                    check_floor_q;
  cumulative_t [  CANDIDATES-1:0] front_q;
  cumulative_t [    CANDIDATES:0] tail_q;
  logic                           select_valid_q;
  cumulative_t [  CANDIDATES-1:0] energy_q;
  logic                           energy_valid_q;
  cumulative_t [CANDIDATES/2-1:0] pair_energy_q;
  logic                           pair_valid_q;
  cumulative_t                    floor_energy_q;
  logic                           best_valid_q;
  logic                           start_valid_q;
  logic        [      TIME_W-1:0] window_start_q;
  logic        [    OFFSET_W-1:0] oldest;
  logic        [    OFFSET_W-1:0] back;
  logic        [    OFFSET_W-1:0] seen_after;
  logic        [    OFFSET_W-1:0] length;
  logic                           energy_start;
  logic        [  CANDIDATES-1:0] past_horizon;
  lean_t                          slack_q;
  lean_t                          lean_q;
  lean_t                          lean;

  assign padded = {{TOP_PAD{running_q}}, cumulative_q, {CANDIDATES{cumulative_q[0]}}};

  always_comb begin
    oldest = peak_index_q >= index_t'(LOOK_BACK) ? OFFSET_W'(peak_index_q - LOOK_BACK) : '0;
    back = OFFSET_W'(backoff) > oldest ? oldest : OFFSET_W'(backoff);
    seen_after = OFFSET_W'(SEEN) - OFFSET_W'(peak_index_q);
    length     = chan_len == '0 ? OFFSET_W'(1)
               : chan_len > CHAN_LEN_W'(seen_after) ? seen_after : OFFSET_W'(chan_len);
    for (int i = 0; i < CANDIDATES; i++) begin
      past_horizon[i] = int'(tail_offset_q) + i >= int'(horizon_offset_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Early lean
  // ---------------------------------------------------------------------------
  // The estimator places its projection window within 16 taps, so a start
  // before the first path costs nothing while every path stays within the
  // prefix. The start may lean before the peak by the prefix less the
  // back-off, less the span from the peak to the last lag with excess and a
  // margin for taps too weak to show. A channel of L taps from a first path at
  // or before the peak must also stay within the prefix, because a tap under
  // the excess floor can lie anywhere up to L - 1 lags after the first path.
  // A first path lies at most L - 1 lags before the peak, so the lean never
  // exceeds that.
  always_comb begin
    lean_t after;
    lean_t tail_lean;
    after = lean_t'(SEEN - 1) - lean_t'(quiet_q) - lean_t'(peak_index_q);
    if (after < 0) after = '0;
    tail_lean = lean_t'(prefix) - lean_t'(backoff) - lean_t'(TAIL_MARGIN) - after;

    lean = slack_q < tail_lean ? slack_q : tail_lean;

    if (lean > lean_t'(chan_len) - lean_t'(1)) lean = lean_t'(chan_len) - lean_t'(1);
    if (lean > lean_t'(LOOK_BACK)) lean = lean_t'(LOOK_BACK);
    if (lean > lean_t'(reach)) lean = lean_t'(reach);
    if (lean > lean_t'(peak_index_q)) lean = lean_t'(peak_index_q);

    // The framer's delay line has a beat in hand only up to a back-off of
    // 48, and larger back-offs rely on a start near the peak, so there the
    // start stays at or after lag b - 48 of the window.
    if (lean > lean_t'(peak_index_q) + lean_t'(FRAMER_BACKOFF) - lean_t'(backoff)) begin
      lean = lean_t'(peak_index_q) + lean_t'(FRAMER_BACKOFF) - lean_t'(backoff);
    end
    if (lean < 0) lean = '0;
  end

  assign energy_start = state_q == SETTLE && !extending && !select_valid_q && !energy_valid_q
                      && !pair_valid_q && !best_valid_q && !start_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_offset_q    <= '0;
      tail_offset_q     <= '0;
      slack_q           <= '0;
      lean_q            <= '0;
      candidate_valid_q <= '0;
      flagged_q         <= '0;
      horizon_offset_q  <= '0;
      horizon_sum_q     <= '0;
      check_q           <= '0;
      pair_check_q      <= '0;
      check_floor_q     <= '0;
      front_q           <= '0;
      tail_q            <= '0;
      select_valid_q    <= 1'b0;
      energy_q          <= '0;
      energy_valid_q    <= 1'b0;
      pair_energy_q     <= '0;
      pair_valid_q      <= 1'b0;
      floor_energy_q    <= '0;
      best_valid_q      <= 1'b0;
      start_valid_q     <= 1'b0;
      window_start_q    <= '0;
    end else if (clear || state_q == IDLE) begin
      select_valid_q <= 1'b0;
      energy_valid_q <= 1'b0;
      pair_valid_q   <= 1'b0;
      best_valid_q   <= 1'b0;
      start_valid_q  <= 1'b0;
    end else begin
      // Offsets, taken while the peak is final
      if (state_q == REFINE) begin
        front_offset_q <= OFFSET_W'(peak_index_q) + OFFSET_W'(1) - back;
        tail_offset_q <= OFFSET_W'(peak_index_q) + OFFSET_W'(1) + length;
        horizon_offset_q <= OFFSET_W'(peak_index_q) + OFFSET_W'(HORIZON + 1 + CANDIDATES);
        slack_q <= lean_t'(prefix) - lean_t'(backoff) + lean_t'(1)
                 - (chan_len == '0 ? lean_t'(1) : lean_t'(chan_len));
        for (int i = 0; i < CANDIDATES; i++) begin
          candidate_valid_q[i] <= int'(peak_index_q) + i >= LOOK_BACK
                               && i + int'(window_reach) >= LOOK_BACK;
          flagged_q[i] <= int'(peak_index_q) + i >= LOOK_BACK
                       && near[index_t'(int'(peak_index_q) + i - LOOK_BACK)];
        end
      end

      // Window ends
      select_valid_q <= energy_start;
      if (energy_start) begin
        front_q       <= padded[front_offset_q+:CANDIDATES];
        tail_q        <= padded[tail_offset_q+:CANDIDATES+1];
        horizon_sum_q <= padded[horizon_offset_q];
        lean_q        <= lean;
      end

      // Window energies
      energy_valid_q <= select_valid_q;
      if (select_valid_q) begin
        for (int i = 0; i < CANDIDATES; i++) begin
          energy_q[i] <= candidate_valid_q[i] ? tail_q[i] - front_q[i] : '0;
          check_q[i]  <= !candidate_valid_q[i] ? '0
                       : past_horizon[i] ? horizon_sum_q - front_q[i]
                       : tail_q[i+1] - front_q[i];
        end
      end

      // Largest energies, by pairs and then over the eight
      pair_valid_q <= energy_valid_q;
      if (energy_valid_q) begin
        for (int i = 0; i < CANDIDATES / 2; i++) begin
          pair_energy_q[i] <= energy_q[2*i+1] > energy_q[2*i] ? energy_q[2*i+1] : energy_q[2*i];
          pair_check_q[i]  <= check_q[2*i+1] > check_q[2*i] ? check_q[2*i+1] : check_q[2*i];
        end
      end

      best_valid_q <= pair_valid_q;
      if (pair_valid_q) begin
        cumulative_t largest;
        largest = pair_energy_q[0];
        for (int i = 1; i < CANDIDATES / 2; i++) begin
          if (pair_energy_q[i] > largest) largest = pair_energy_q[i];
        end
        floor_energy_q <= largest - (largest >> NEAR_SHIFT);
        largest = pair_check_q[0];
        for (int i = 1; i < CANDIDATES / 2; i++) begin
          if (pair_check_q[i] > largest) largest = pair_check_q[i];
        end
        check_floor_q <= largest - (largest >> NEAR_SHIFT);
      end

      // Latest candidate near the largest energy, or an earlier path
      if (best_valid_q) begin
        index_t pick;
        index_t first;
        pick  = peak_index_q;
        first = peak_index_q;
        for (int i = 0; i < CANDIDATES; i++) begin
          if (candidate_valid_q[i] && energy_q[i] >= floor_energy_q) begin
            pick = peak_index_q - index_t'(LOOK_BACK - i);
          end
        end
        for (int i = CANDIDATES - 1; i >= 0; i--) begin
          if (flagged_q[i] && check_q[i] >= check_floor_q) begin
            first = peak_index_q - index_t'(LOOK_BACK - i);
          end
        end
        if (first < pick) pick = first;
        if (peak_index_q - index_t'(lean_q) < pick) pick = peak_index_q - index_t'(lean_q);
        window_start_q <= base_lag_q + TIME_W'(pick);
        start_valid_q  <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase advance between the halves
  // ---------------------------------------------------------------------------
  coord_t                 advance_re_q;
  coord_t                 advance_im_q;
  logic                   advance_valid_q;
  logic                   angle_valid;
  logic signed [XY_W-1:0] angle_z;

  function automatic advance_t product(half_t left, half_t right);
    advance_t result;
    result = left * right;
    return result;
  endfunction

  // The advance is at most 2 * 448^2, which fits the CORDIC after the shift
  function automatic coord_t narrow(advance_t value);
    return coord_t'(value >>> ADVANCE_SHIFT);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Only the angle of the vectoring result is used
  logic signed [XY_W-1:0] angle_x;
  logic signed [XY_W-1:0] angle_y;
  // verilator lint_on UNUSEDSIGNAL

  ks_cordic #(
    .XY_W     (XY_W),
    .Z_W      (XY_W),
    .STAGES   (STAGES),
    .VECTORING(1'b1)
  ) u_cordic (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (advance_valid_q),
    .in_x     (advance_re_q),
    .in_y     (advance_im_q),
    .in_z     ('0),
    .out_valid(angle_valid),
    .out_x    (angle_x),
    .out_y    (angle_y),
    .out_z    (angle_z)
  );

  // ---------------------------------------------------------------------------
  // Sequence and result
  // ---------------------------------------------------------------------------
  // The fine word is the derotation step plus the phase advance over 32
  // samples. The sign reference gives the advance an error fixed by the
  // full-pilot table, about 250 kHz RMS over tables whatever the SNR, so below
  // the clean level the fine word moves the coarse word by only 1/64 of their
  // difference, the inverse-variance weight near 4 dB, and above it is not
  // used. An advance beyond an eighth of a turn is taken as an outlier.
  logic      [15:0] metric_q;
  metric_t          metric;
  logic             found_q;
  logic             angle_done_q;
  word_t            cfo_q;
  logic             blended_q;
  word_t            fine_q;
  logic             trusted_q;
  sync_det_t        det_q;
  word_t            applied;
  word_t            fine;
  logic             trusted;

  // The metric is |X|^2 / 32 of the 64-sample correlation of the peak lag,
  // which fits 16 bits
  always_comb begin
    logic signed [  HALF_W:0] re;
    logic signed [  HALF_W:0] im;
    logic signed [METRIC_W:0] re_square;
    logic signed [METRIC_W:0] im_square;
    re        = (HALF_W + 1)'(first_re_q) + (HALF_W + 1)'(second_re_q);
    im        = (HALF_W + 1)'(first_im_q) + (HALF_W + 1)'(second_im_q);
    re_square = re * re;
    im_square = im * im;
    metric    = metric_t'(re_square + im_square);
  end

  assign applied = word_t'({step, 16'h0000});
  assign fine    = applied + (word_t'(angle_z) <<< HALF_SHIFT);
  assign trusted = angle_z < coord_t'(LIMIT) && angle_z > -coord_t'(LIMIT);

  function automatic word_t blend(word_t coarse, word_t fine_word, logic use_fine);
    return use_fine ? coarse + ((fine_word - coarse) >>> WEIGHT_SHIFT) : coarse;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= IDLE;
      advance_re_q    <= '0;
      advance_im_q    <= '0;
      advance_valid_q <= 1'b0;
      metric_q        <= '0;
      found_q         <= 1'b0;
      angle_done_q    <= 1'b0;
      cfo_q           <= '0;
      blended_q       <= 1'b0;
      fine_q          <= '0;
      trusted_q       <= 1'b0;
      det_q           <= '0;
    end else begin
      advance_valid_q <= 1'b0;
      found_q         <= 1'b0;
      if (clear) begin
        state_q      <= IDLE;
        angle_done_q <= 1'b0;
      end else begin
        case (state_q)
          IDLE: if (crossing) state_q <= TRACK;

          TRACK: if (in_valid && slot_q == slot_t'(BEATS - 1)) state_q <= REFINE;

          REFINE: begin
            advance_re_q <= narrow(
              product(second_re_q, first_re_q) + product(second_im_q, first_im_q)
            );
            advance_im_q <= narrow(
              product(second_im_q, first_re_q) - product(second_re_q, first_im_q)
            );
            advance_valid_q <= 1'b1;
            metric_q        <= 16'(metric >> METRIC_SHIFT);
            angle_done_q <= 1'b0;
            state_q <= SETTLE;
          end

          // A restarted search can end its plateau after the fine angle, so
          // the fine word is kept and blended once the coarse word is ready
          SETTLE: begin
            if (angle_valid) begin
              angle_done_q <= 1'b1;
              cfo_q        <= blend(coarse_cfo, fine, low_snr && trusted);
              blended_q    <= coarse_ready;
              fine_q       <= fine;
              trusted_q    <= trusted;
            end
            if (start_valid_q && (angle_done_q || angle_valid) && coarse_ready) begin
              det_q.start <= window_start_q;
              det_q.cfo    <= !angle_done_q ? blend(coarse_cfo, fine, low_snr && trusted)
                            : blended_q ? cfo_q
                            : blend(coarse_cfo, fine_q, low_snr && trusted_q);
              det_q.metric <= metric_q;
              found_q <= 1'b1;
              angle_done_q <= 1'b0;
              state_q <= IDLE;
            end
          end

          default: state_q <= IDLE;
        endcase
      end
    end
  end

  assign busy    = state_q != IDLE || pending_q != '0;
  assign pending = pending_q != '0;
  assign found = found_q;
  assign det   = det_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_found_pulse : assert property (@(posedge clk) disable iff (!rst_n)
    found |=> !found);

  a_pending_idle : assert property (@(posedge clk) disable iff (!rst_n)
    pending_q != '0 |-> state_q == IDLE && pending_q <= DELAY_W'(DELAY_BEATS));

  a_delay_range : assert property (@(posedge clk) disable iff (!rst_n)
    delay <= 6'(DELAY_BEATS));

  a_crossing_idle : assert property (@(posedge clk) disable iff (!rst_n)
    crossing |-> state_q == IDLE);

  a_pending_cleared : assert property (@(posedge clk) disable iff (!rst_n)
    clear |=> pending_q == '0);

  // The slot and index widths hold exactly the window, so only the lower
  // bounds can fail.
  a_slot_range : assert property (@(posedge clk) disable iff (!rst_n)
    state_q == TRACK |-> slot_q > slot_t'(PRE_BEATS));

  a_offsets_in_range : assert property (@(posedge clk) disable iff (!rst_n)
    select_valid_q |-> int'(tail_offset_q) <= SEEN + 1 && front_offset_q < tail_offset_q);

  a_one_candidate : assert property (@(posedge clk) disable iff (!rst_n)
    state_q == SETTLE |-> candidate_valid_q[CANDIDATES-1]);

  a_start_near_peak : assert property (@(posedge clk) disable iff (!rst_n)
    found |-> det.start - base_lag_q <= TIME_W'(peak_index_q)
              && det.start - base_lag_q + TIME_W'(LOOK_BACK) >= TIME_W'(peak_index_q));

  a_start_in_reach : assert property (@(posedge clk) disable iff (!rst_n)
    found |-> det.start - base_lag_q + TIME_W'(window_reach) >= TIME_W'(peak_index_q)
              || det.start - base_lag_q + TIME_W'(reach) >= TIME_W'(peak_index_q));

  a_lean_in_reach : assert property (@(posedge clk) disable iff (!rst_n)
    select_valid_q |-> lean_q >= 0 && lean_q <= lean_t'(reach) && lean_q <= lean_t'(peak_index_q));

  a_angle_once : assert property (@(posedge clk) disable iff (!rst_n)
    state_q == REFINE |=> state_q == SETTLE || $past(clear));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
