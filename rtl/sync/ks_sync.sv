// =============================================================================
// ks_sync.sv
// Packet detection, timing and CFO
// =============================================================================
module ks_sync
  import ks_pkg::*;
#(
  // verilator lint_off UNUSEDPARAM
  // Both builds share one synchronizer.
  parameter cfg_t CFG = CFG_NOBUF
  // verilator lint_on UNUSEDPARAM
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         test_mode,
  input  logic                         rx_enable,
  // verilator lint_off UNUSEDSIGNAL
  // Only the symbol size and back-off fields of the static settings are read
  // here, and the energy thresholds belong to the front end.
  input  static_set_t                  static_set,
  input  sync_set_t                    sync_set,
  // verilator lint_on UNUSEDSIGNAL
  input  sync_ref_t                    sync_ref,
  input  logic        [CHAN_LEN_W-1:0] chan_len,
  input  logic                         in_valid,
  input  fe_beat_t                     in_beat,
  input  logic                         energy_wake,
  input  logic                         power_step,
  input  time_stamp_t                  settle_stamp,
  output logic                         det_valid,
  output sync_det_t                    det,
  output logic                         false_alarm,
  output logic                         search,
  output logic                         corr_active
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int IN_W = ADC_W;
  localparam int AUTO_WARM = 24;
  localparam int XCORR_WARM = 18;
  localparam int PLATEAU_END = 8;
  localparam int DIP = 4;
  localparam int NEW_PLATEAU = 8;
  localparam int STEP_MASK = 256;
  localparam int TAIL = 384;
  localparam int FALL_MARGIN = 16;
  localparam int LONG_PLATEAU = 768;
  localparam int RESTART = 1152;
  localparam int SPREAD_DELAY = 8;
  localparam int SPREAD_SPAN = 128;
  localparam int WARM_W = $clog2(AUTO_WARM + 1);
  localparam int RUN_W = $clog2((PLATEAU_END > NEW_PLATEAU ? PLATEAU_END : NEW_PLATEAU) + 1);
  localparam int XWARM_W = $clog2(XCORR_WARM + 1);
  localparam int SYMBOL_W = LOG2_NMAX + 2;
  // Every correlator register settles within 12 cycles of its last cause
  // (the fine CORDIC after a clear of the peak window)
  localparam int DRAIN_CYCLES = 31;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef logic [TIME_W-1:0] stamp_t;
  typedef logic signed [TIME_W-1:0] elapsed_t;
  typedef logic signed [IN_W-1:0] value_t;

  typedef enum logic [1:0] {
    OFF,
    ARMED,
    SEARCH,
    PEAK
  } state_e;

  state_e                  state_q;
  logic                    searching;
  logic     [  WARM_W-1:0] auto_warm_q;
  logic     [   RUN_W-1:0] below_run_q;
  logic     [   RUN_W-1:0] above_run_q;
  logic                    plateau_end_q;
  logic                    dip_q;
  stamp_t                  trigger_stamp_q;
  stamp_t                  plateau_stamp_q;
  stamp_t                  holdoff_end_q;
  logic                    holdoff_q;
  logic                    false_alarm_q;
  logic                    window_over;
  logic                    tail_over;
  logic                    step_seen;
  logic                    dip;
  logic                    new_plateau;
  logic                    restart;
  logic                    acquire;
  logic                    restarted_q;
  stamp_t                  fall_stamp_q;
  logic                    long_plateau_q;
  logic     [   RUN_W-1:0] rise_run_q;
  logic                    own_body;
  elapsed_t                since_trigger;
  logic     [SYMBOL_W-1:0] symbol_len;

  assign searching = state_q == SEARCH || state_q == PEAK;

  // ---------------------------------------------------------------------------
  // Correlator clock
  // ---------------------------------------------------------------------------
  // The input register, the correlators and the stamps taken from them change
  // only in a cycle that takes a sample, within the drain after one, while a
  // search runs or while the coarse or fine angle is being computed. The
  // state machine and its counters stay on clk, because rx_enable and the
  // energy gate move them without a sample.
  logic               active;
  logic               take;
  logic               coarse_busy;
  logic               peak_busy;
  logic [DRAIN_W-1:0] drain_q;
  logic               clk_corr;

  assign active = rx_enable && (!sync_set.energy_gate || energy_wake || searching);
  assign take   = in_valid && active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_q <= '0;
    else if (take || searching || peak_busy || coarse_busy) drain_q <= DRAIN_W'(DRAIN_CYCLES);
    else if (drain_q != '0) drain_q <= drain_q - 1'b1;
  end

  assign corr_active = take || drain_q != '0 || searching || peak_busy || coarse_busy;

  ks_clock_gate u_gate_corr (
    .clk_i (clk),
    .en_i  (corr_active),
    .test_i(test_mode),
    .clk_o (clk_corr)
  );

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // With the energy gate set the register holds its value until the wake
  // level, so the correlators behind it do not toggle while listening.
  function automatic value_t saturate(logic signed [SAMPLE_W-1:0] value);
    if (value > SAMPLE_W'((1 << (IN_W - 1)) - 1)) return value_t'((1 << (IN_W - 1)) - 1);
    if (value < -SAMPLE_W'(1 << (IN_W - 1))) return value_t'(-(1 << (IN_W - 1)));
    return value_t'(value);
  endfunction

  logic               valid_q;
  value_t [LANES-1:0] sample_i_q;
  value_t [LANES-1:0] sample_q_q;
  stamp_t             stamp_q;

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      sample_i_q <= '0;
      sample_q_q <= '0;
      stamp_q    <= '0;
    end else begin
      valid_q <= take;
      if (take) begin
        for (int l = 0; l < LANES; l++) begin
          sample_i_q[l] <= saturate(in_beat.lane[l].i);
          sample_q_q[l] <= saturate(in_beat.lane[l].q);
        end
        stamp_q <= in_beat.time_stamp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Autocorrelation
  // ---------------------------------------------------------------------------
  logic               auto_valid;
  stamp_t             auto_stamp;
  logic               auto_above;
  logic               auto_above_half;
  logic        [ 4:0] auto_log_power;
  logic               auto_clean;
  logic               low_snr_q;
  logic               block_valid;
  logic signed [31:0] block_re;
  logic signed [31:0] block_im;

  ks_sync_auto #(
    .IN_W(IN_W)
  ) u_auto (
    .clk           (clk_corr),
    .rst_n         (rst_n),
    .in_valid      (valid_q),
    .in_i          (sample_i_q),
    .in_q          (sample_q_q),
    .in_stamp      (stamp_q),
    .auto_thresh   (sync_set.auto_thresh),
    .out_valid     (auto_valid),
    .out_stamp     (auto_stamp),
    .out_above     (auto_above),
    .out_above_half(auto_above_half),
    .out_log_power (auto_log_power),
    .out_clean     (auto_clean),
    .block_valid   (block_valid),
    .block_re      (block_re),
    .block_im      (block_im)
  );

  // ---------------------------------------------------------------------------
  // Coarse CFO
  // ---------------------------------------------------------------------------
  logic                      trigger;
  logic                      plateau_cut;
  logic signed [PHASE_W-1:0] coarse_cfo;
  logic signed [PHASE_W-1:0] angle_cfo;
  logic                      angle_valid;
  logic                      angle_track;
  stamp_t                    angle_from;
  logic                      block_summed;
  logic                      word_ready;
  logic                      word_found;
  logic                      word_clean;
  logic signed [PHASE_W-1:0] word_cfo;
  logic                      coarse_ready;
  logic                      own_word;
  logic                      open_q;
  logic                      open_now;
  logic        [       15:0] step_q;
  logic        [       15:0] offset_q;

  // A block is summed only when its oldest sample, 76 samples before the
  // stamp of its newest beat, was taken after the settle of the last gain
  // change. The block comes four cycles after its newest beat is registered.
  localparam int BLOCK_DELAY = 4;
  localparam int BLOCK_SPAN = 76;

  stamp_t [BLOCK_DELAY-1:0] block_stamp_q;
  logic                     block_settled;

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) block_stamp_q <= '0;
    else block_stamp_q <= {block_stamp_q[BLOCK_DELAY-2:0], stamp_q};
  end

  assign block_settled = elapsed_t'(block_stamp_q[BLOCK_DELAY-1] - settle_stamp)
                         >= elapsed_t'(BLOCK_SPAN);

  // Tracking is open from an acquisition until the autocorrelation falls,
  // and again after a rise of eight beats, the rise that moves the fall
  assign open_now = acquire
                  || auto_above && (open_q || rise_run_q == RUN_W'(NEW_PLATEAU - 1));

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if (auto_valid) open_q <= open_now;
  end

  ks_sync_coarse u_coarse (
    .clk        (clk_corr),
    .rst_n      (rst_n),
    .start      (acquire),
    .keep       (restart),
    .cut        (plateau_cut),
    .event_valid(auto_valid),
    .event_stamp(auto_stamp),
    .event_open (open_now),
    .event_clean(auto_clean),
    .fallen     (long_plateau_q),
    .fall_stamp (fall_stamp_q),
    .own_word   (own_word),
    .block_valid(block_valid),
    .block_stamp(block_stamp_q[BLOCK_DELAY-1]),
    .settled    (block_settled),
    .block_re   (block_re),
    .block_im   (block_im),
    .busy       (coarse_busy),
    .summed     (block_summed),
    .angle_valid(angle_valid),
    .angle_track(angle_track),
    .angle_from (angle_from),
    .cfo        (angle_cfo),
    .word_ready (word_ready),
    .word_found (word_found),
    .word_clean (word_clean),
    .word       (word_cfo)
  );

  // The SNR class of the last summed block sets the weight of the fine word.
  // It is read from the metric of that block's beat, which comes four cycles
  // after the block, so that no later beat of the falling edge counts. A
  // restarted search takes the class of the block of its word.
  stamp_t class_stamp_q;
  logic   class_wait_q;
  logic   low_snr;

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      low_snr_q     <= 1'b0;
      class_stamp_q <= '0;
      class_wait_q  <= 1'b0;
    end else if (acquire) begin
      low_snr_q    <= !auto_clean;
      class_wait_q <= 1'b0;
    end else begin
      if (auto_valid && class_wait_q && auto_stamp == class_stamp_q) begin
        low_snr_q    <= !auto_clean;
        class_wait_q <= 1'b0;
      end
      if (block_summed) begin
        class_stamp_q <= block_stamp_q[BLOCK_DELAY-1];
        class_wait_q  <= 1'b1;
      end
    end
  end

  // A plateau that falls more than 1,100 samples after its trigger, longer
  // than any training with its tail, began ahead of the training, so its first
  // sum can hold samples of a burst and it takes the word of a restarted
  // search as well
  localparam int LATE_FALL = 1100;

  assign own_word = restarted_q || long_plateau_q
                  && elapsed_t'(fall_stamp_q - trigger_stamp_q) > elapsed_t'(LATE_FALL);
  assign low_snr  = own_word && word_found ? !word_clean : low_snr_q;

  // ---------------------------------------------------------------------------
  // Derotation step
  // ---------------------------------------------------------------------------
  // A new step takes effect at a sample stamp, never at the cycle of its
  // event. A trigger clears the step from nine beats after its own beat, the
  // first beat that can still be in front of the input register, and a
  // coarse angle applies 96 or 100 samples after the block or cut that
  // decided it. The derotation phase of stamp t is t * step + offset. The
  // trigger clears the offset, and a tracking step moves it so that the phase
  // runs on without a jump at the stamp where the step changes. A restarted
  // search hands det.cfo and the fine CFO its own word once the plateau has
  // ended.
  localparam int CLEAR_DELAY = 36;
  localparam int QUEUE = 2;

  typedef struct packed {
    stamp_t                    from;
    logic [15:0]               step;
    logic signed [PHASE_W-1:0] cfo;
    logic                      track;
    logic                      clear;
  } step_entry_t;

  step_entry_t [QUEUE-1:0]         queue_q;
  logic        [$clog2(QUEUE+1)-1:0] queue_count_q;
  logic signed [PHASE_W-1:0]       applied_cfo_q;
  logic                            step_due;

  assign step_due = take && queue_count_q != '0
                  && elapsed_t'(in_beat.time_stamp - queue_q[0].from) >= 0;

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      queue_q       <= '0;
      queue_count_q <= '0;
      step_q        <= '0;
      offset_q      <= '0;
      applied_cfo_q <= '0;
    end else begin
      step_entry_t [QUEUE-1:0] entries;
      int                      count;
      entries = queue_q;
      count   = int'(queue_count_q);
      if (step_due) begin
        step_q        <= entries[0].step;
        applied_cfo_q <= entries[0].cfo;
        if (entries[0].clear) offset_q <= '0;
        else if (entries[0].track) offset_q <= offset_q + 16'(entries[0].from) * (step_q - entries[0].step);
        for (int k = 0; k < QUEUE - 1; k++) entries[k] = entries[k+1];
        count = count - 1;
      end
      if (trigger) begin
        entries[0].from  = auto_stamp + stamp_t'(CLEAR_DELAY);
        entries[0].step  = '0;
        entries[0].cfo   = '0;
        entries[0].track = 1'b0;
        entries[0].clear = 1'b1;
        count            = 1;
      end else if (angle_valid && count < QUEUE) begin
        entries[count].from  = angle_from;
        entries[count].step  = angle_cfo[PHASE_W-1-:16];
        entries[count].cfo   = angle_cfo;
        entries[count].track = angle_track;
        entries[count].clear = 1'b0;
        count                = count + 1;
      end
      queue_q       <= entries;
      queue_count_q <= ($clog2(QUEUE+1))'(count);
    end
  end

  assign coarse_ready = !own_word || word_ready;
  assign coarse_cfo   = own_word && word_ready ? word_cfo : applied_cfo_q;

  // ---------------------------------------------------------------------------
  // Cross-correlation
  // ---------------------------------------------------------------------------
  logic                          xcorr_valid;
  stamp_t                        xcorr_stamp;
  logic        [LANES-1:0]       xcorr_above;
  logic                          xcorr_spread;
  logic                          xcorr_level;
  logic        [      5:0]       timing_delay;
  stamp_t                        timing_stamp;
  logic        [LANES-1:0][23:0] timing_power;
  logic        [LANES-1:0][23:0] timing_excess;
  logic        [LANES-1:0]       timing_path;
  logic        [LANES-1:0]       timing_far_path;
  logic signed [LANES-1:0][ 9:0] first_re;
  logic signed [LANES-1:0][ 9:0] first_im;
  logic signed [LANES-1:0][ 9:0] second_re;
  logic signed [LANES-1:0][ 9:0] second_im;
  logic        [      4:0]       next_scale;
  logic        [      4:0]       scale_q;
  logic        [      4:0]       top_scale_q;
  logic                          scale_held;
  logic                          below_q;
  stamp_t                        spread_from;

  // The level step of the cross-correlation follows the training power, about
  // 0.35 to 0.7 of the RMS of a derotated component, and stays fixed after
  // the plateau.
  assign next_scale = 5'((6'(auto_log_power) + 6'd7) >> 1);

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else if (auto_valid && (acquire || (state_q == SEARCH && auto_above))) begin
      scale_q <= next_scale;
    end
  end

  // A beat is quantized with the step of the metric seven beats older, taken
  // from a history by stamp, because the quantizer runs six stages ahead of
  // the metric and a pause would otherwise hand it a newer step
  localparam int SCALE_LAG = 7;
  localparam int SCALE_DEPTH = 8;

  logic   [SCALE_DEPTH-1:0][4:0] scale_history_q;
  stamp_t                        scale_stamp_q;
  stamp_t                        level_stamp;
  elapsed_t                      scale_back;
  logic   [             4:0]     level_scale;

  assign level_stamp = block_stamp_q[1];
  assign scale_back  = elapsed_t'(scale_stamp_q - level_stamp + TIME_W'(4 * SCALE_LAG)) >>> 2;
  assign level_scale = scale_back < 0 ? scale_history_q[0]
                     : scale_back >= elapsed_t'(SCALE_DEPTH) ? scale_history_q[SCALE_DEPTH-1]
                     : scale_history_q[scale_back[$clog2(SCALE_DEPTH)-1:0]];

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      scale_history_q <= '0;
      scale_stamp_q   <= '0;
    end else if (auto_valid) begin
      scale_history_q <= {scale_history_q[SCALE_DEPTH-2:0],
                          acquire || (state_q == SEARCH && auto_above) ? next_scale : scale_q};
      scale_stamp_q   <= auto_stamp;
    end
  end

  // A plateau that fades, such as a DC offset that the DC loop removes, pulls
  // the step down with it, and the noise behind it then reaches the level
  // power of a body. The largest step of the search is kept to catch that.
  // Only windows after the settle of the last gain change count, because the
  // AGC's own steps inside a training lower the step by design.
  logic auto_settled;

  assign auto_settled = elapsed_t'(auto_stamp - settle_stamp) >= elapsed_t'(BLOCK_SPAN);

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      top_scale_q <= '0;
    end else if (auto_valid && (trigger || state_q == SEARCH) && !auto_settled) begin
      top_scale_q <= '0;
    end else if (auto_valid && trigger) begin
      top_scale_q <= next_scale;
    end else if (auto_valid && state_q == SEARCH && auto_above && next_scale > top_scale_q) begin
      top_scale_q <= next_scale;
    end
  end

  ks_sync_xcorr #(
    .IN_W(IN_W)
  ) u_xcorr (
    .clk          (clk_corr),
    .rst_n        (rst_n),
    .in_valid     (valid_q && searching),
    .in_i         (sample_i_q),
    .in_q         (sample_q_q),
    .in_stamp     (stamp_q),
    .step         (step_q),
    .offset       (offset_q),
    .scale        (level_scale),
    .sync_ref        (sync_ref),
    .log2n           (static_set.log2n),
    .xcorr_thresh    (sync_set.xcorr_thresh),
    .spread_allow    (long_plateau_q),
    .spread_from     (spread_from),
    .out_valid       (xcorr_valid),
    .out_stamp       (xcorr_stamp),
    .out_above       (xcorr_above),
    .out_spread      (xcorr_spread),
    .out_level       (xcorr_level),
    .timing_delay    (timing_delay),
    .timing_stamp    (timing_stamp),
    .timing_power    (timing_power),
    .timing_excess   (timing_excess),
    .timing_path     (timing_path),
    .timing_far_path (timing_far_path),
    .timing_first_re (first_re),
    .timing_first_im (first_im),
    .timing_second_re(second_re),
    .timing_second_im(second_im)
  );

  // ---------------------------------------------------------------------------
  // Peak and result
  // ---------------------------------------------------------------------------
  logic      [ XWARM_W-1:0] xcorr_warm_q;
  logic                     peak_enable;
  logic                     peak_pending;
  logic                     peak_found;
  sync_det_t                peak_det;

  // A crossing counts only once the autocorrelation has fallen below its
  // threshold, and no earlier than C - 16 samples after that fall. The full-
  // pilot body follows the training by C samples, so earlier crossings are
  // noise peaks in the training or in its multipath tail. The plateau must
  // also have lasted 768 samples from the trigger, which truncated trainings
  // and data symbols do not reach. The window must hold a signal at the
  // scale of the step, and the step must be within one of its largest value
  // in the search.
  logic      [SYMBOL_W-1:0] prefix_len;
  logic                     past_prefix;

  assign prefix_len  = static_set.cp_quarter ? (SYMBOL_W'(1) << (static_set.log2n - 2))
                                             : (SYMBOL_W'(1) << (static_set.log2n - 3));
  assign past_prefix = elapsed_t'(xcorr_stamp - fall_stamp_q - TIME_W'(prefix_len)
                                  + FALL_MARGIN) >= 0;
  assign scale_held = 6'(scale_q) + 6'd1 >= 6'(top_scale_q);

  // A channel within the prefix puts its first path at most C - 1 lags
  // before the peak. At C = 8 the lags further back reach into the short
  // training, so there a far path alone does not move the start.
  localparam int LOOK_BACK = 15;

  logic [3:0] reach;

  assign reach = prefix_len > SYMBOL_W'(LOOK_BACK) ? 4'(LOOK_BACK) : 4'(prefix_len - 1'b1);

  assign peak_enable = state_q == SEARCH && xcorr_warm_q == XWARM_W'(XCORR_WARM) && below_q
                     && long_plateau_q && past_prefix && xcorr_level && scale_held;

  // Once a full plateau has fallen, a rise shorter than a new plateau keeps
  // the fall. A body filtered by a narrow channel can pass the trigger level
  // for a few beats, and moving the fall would shut the gates over its peak.
  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      below_q        <= 1'b0;
      fall_stamp_q   <= '0;
      long_plateau_q <= 1'b0;
      rise_run_q     <= '0;
      restarted_q    <= 1'b0;
    end else if (acquire) begin
      below_q        <= 1'b0;
      long_plateau_q <= 1'b0;
      rise_run_q     <= '0;
      restarted_q    <= restart;
    end else if (auto_valid) begin
      below_q <= !auto_above;
      rise_run_q <= !auto_above ? '0
                  : rise_run_q == RUN_W'(NEW_PLATEAU) ? rise_run_q : rise_run_q + 1'b1;
      if (!auto_above && !below_q && (!long_plateau_q || rise_run_q == RUN_W'(NEW_PLATEAU))) begin
        fall_stamp_q   <= auto_stamp;
        long_plateau_q <= since_trigger >= elapsed_t'(LONG_PLATEAU) || restarted_q;
      end
    end
  end

  // The spread sum opens 24 samples after the single-lag gate and stays open
  // for 128 samples, so that it never adds up the prefix. Its crossings come
  // from the timing stream, and the peak takes them in their own beat.
  assign spread_from = fall_stamp_q + TIME_W'(prefix_len) + TIME_W'(SPREAD_DELAY);

  ks_sync_peak u_peak (
    .clk         (clk_corr),
    .rst_n       (rst_n),
    .clear       (state_q != PEAK && state_q != SEARCH),
    .enable      (peak_enable),
    .in_valid    (xcorr_valid),
    .in_above    (xcorr_above),
    .in_spread   (xcorr_spread),
    .in_stamp    (timing_stamp),
    .in_power    (timing_power),
    .in_excess   (timing_excess),
    .in_path     (timing_path),
    .in_far_path (timing_far_path),
    .in_first_re (first_re),
    .in_first_im (first_im),
    .in_second_re(second_re),
    .in_second_im(second_im),
    .coarse_cfo  (coarse_cfo),
    .coarse_ready(coarse_ready),
    .step        (step_q),
    .low_snr     (low_snr),
    .backoff     (static_set.backoff),
    .chan_len    (chan_len),
    .prefix      (CHAN_LEN_W'(prefix_len)),
    .reach       (reach),
    .delay       (|xcorr_above ? timing_delay : '0),
    .busy        (peak_busy),
    .pending     (peak_pending),
    .found       (peak_found),
    .det         (peak_det)
  );

  // ---------------------------------------------------------------------------
  // Search control
  // ---------------------------------------------------------------------------

  assign symbol_len = (SYMBOL_W'(1) << static_set.log2n) + prefix_len;

  assign since_trigger = elapsed_t'(auto_stamp - trigger_stamp_q);
  assign window_over = auto_valid && since_trigger >= elapsed_t'(sync_set.search_window);
  assign tail_over     = auto_valid && plateau_end_q
                       && elapsed_t'(auto_stamp - plateau_stamp_q) >= elapsed_t'(TAIL);
  // A training whose echo cancels part of it can be 6 dB weaker than its own
  // body, so a step right after a full plateau is taken as that body.
  assign own_body      = long_plateau_q && below_q
                       && elapsed_t'(auto_stamp - fall_stamp_q - TIME_W'(prefix_len))
                          < elapsed_t'(SPREAD_SPAN);
  assign step_seen = power_step && since_trigger >= elapsed_t'(STEP_MASK) && !own_body;
  assign trigger       = state_q == ARMED && auto_valid && auto_above && !holdoff_q
                       && auto_warm_q == WARM_W'(AUTO_WARM);
  assign plateau_cut   = state_q == SEARCH && auto_valid && !plateau_end_q && !auto_above_half
                       && below_run_q == RUN_W'(PLATEAU_END - 1);
  // A new plateau after a dip of the searched one ends the search as a false
  // alarm, so that a training that starts during a search gets a trigger of
  // its own. A gap of 40 samples between two trainings leaves a dip of only
  // four beats under half the threshold. The dip counts only past the step
  // mask or after a restart, so that the edge of a weak trigger into a
  // stronger packet is not taken for one, and eight beats above the threshold
  // keep a data symbol from passing for a training.
  assign dip           = state_q == SEARCH && auto_valid && !auto_above_half
                       && below_run_q == RUN_W'(DIP - 1)
                       && (since_trigger >= elapsed_t'(STEP_MASK) || restarted_q);
  assign new_plateau   = state_q == SEARCH && auto_valid && auto_above && dip_q
                       && above_run_q == RUN_W'(NEW_PLATEAU - 1);
  // An unbroken plateau that outlasts any training with its multipath tail
  // restarts acquisition on its newest beat, without a false alarm. A
  // training less than 40 samples behind a pattern burst joins the burst's
  // plateau, and the restart gives it a coarse CFO and a search window of its
  // own. The restarted search counts as long, because the start of the
  // training can lie before the new stamp.
  assign restart       = state_q == SEARCH && auto_valid && auto_above && !dip_q
                       && !plateau_end_q && rise_run_q == RUN_W'(NEW_PLATEAU)
                       && since_trigger >= elapsed_t'(RESTART)
                       && !peak_busy && !window_over && !step_seen;
  assign acquire = trigger || restart;

  // A training that starts during PEAK can trigger only once PEAK ends, up to
  // M - 64 samples later than it would have with the detection's timing
  // taken at once. Its rise is kept, and a trigger after PEAK with the
  // autocorrelation above ever since takes its stamp from the rise, so that
  // the plateau of that training is measured whole. A rise before the end of
  // the hold-off is not taken.
  stamp_t rise_stamp_q;
  logic   peak_rise_q;
  logic   early_rise;

  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      rise_stamp_q <= '0;
      peak_rise_q  <= 1'b0;
    end else if (acquire) begin
      peak_rise_q <= 1'b0;
    end else if (auto_valid) begin
      if (!auto_above) begin
        peak_rise_q <= 1'b0;
      end else if (state_q == PEAK && rise_run_q == '0) begin
        rise_stamp_q <= auto_stamp;
        peak_rise_q  <= 1'b1;
      end
    end
  end

  assign early_rise = peak_rise_q && elapsed_t'(rise_stamp_q - holdoff_end_q) >= 0;

  // Stamps of the search, loaded only on correlator events
  always_ff @(posedge clk_corr or negedge rst_n) begin
    if (!rst_n) begin
      trigger_stamp_q <= '0;
      plateau_stamp_q <= '0;
      holdoff_end_q   <= '0;
    end else if (rx_enable) begin
      if (acquire) trigger_stamp_q <= trigger && early_rise ? rise_stamp_q : auto_stamp;
      if (plateau_cut) plateau_stamp_q <= auto_stamp;
      if (state_q == PEAK && peak_found) begin
        holdoff_end_q <= peak_det.start + TIME_W'(symbol_len);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= OFF;
      auto_warm_q   <= '0;
      xcorr_warm_q  <= '0;
      below_run_q   <= '0;
      above_run_q   <= '0;
      plateau_end_q <= 1'b0;
      dip_q         <= 1'b0;
      holdoff_q     <= 1'b0;
      false_alarm_q <= 1'b0;
    end else begin
      false_alarm_q <= 1'b0;

      // Fresh windows after the input was held
      if (!active) auto_warm_q <= '0;
      else if (auto_valid && auto_warm_q != WARM_W'(AUTO_WARM)) auto_warm_q <= auto_warm_q + 1'b1;

      if (holdoff_q && auto_valid && elapsed_t'(auto_stamp - holdoff_end_q) >= 0) holdoff_q <= 1'b0;

      if (!rx_enable) begin
        state_q   <= OFF;
        holdoff_q <= 1'b0;
      end else begin
        case (state_q)
          OFF: state_q <= ARMED;

          ARMED: begin
            if (trigger) begin
              state_q       <= SEARCH;
              xcorr_warm_q  <= '0;
              below_run_q   <= '0;
              above_run_q   <= '0;
              plateau_end_q <= 1'b0;
              dip_q         <= 1'b0;
            end
          end

          SEARCH: begin
            if (xcorr_valid && xcorr_warm_q != XWARM_W'(XCORR_WARM)) begin
              xcorr_warm_q <= xcorr_warm_q + 1'b1;
            end
            if (auto_valid) begin
              below_run_q <= auto_above_half ? '0
                           : below_run_q == RUN_W'(PLATEAU_END) ? below_run_q : below_run_q + 1'b1;
              above_run_q <= !auto_above || !dip_q ? '0
                           : above_run_q == RUN_W'(NEW_PLATEAU) ? above_run_q : above_run_q + 1'b1;
            end
            if (plateau_cut) plateau_end_q <= 1'b1;
            if (dip) dip_q <= 1'b1;
            if (peak_busy) begin
              state_q <= PEAK;
            end else if (window_over || tail_over || step_seen || new_plateau) begin
              state_q       <= ARMED;
              false_alarm_q <= 1'b1;
            end
          end

          PEAK: begin
            if (peak_found) begin
              state_q   <= ARMED;
              holdoff_q <= 1'b1;
            end
          end

          default: state_q <= OFF;
        endcase
      end
    end
  end

  assign det_valid   = peak_found && state_q == PEAK && rx_enable;
  assign det         = peak_det;
  assign false_alarm = false_alarm_q;
  assign search      = searching;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_det_pulse : assert property (@(posedge clk) disable iff (!rst_n)
    det_valid |=> !det_valid);

  a_false_alarm_pulse : assert property (@(posedge clk) disable iff (!rst_n)
    false_alarm |=> !false_alarm);

  a_not_both : assert property (@(posedge clk) disable iff (!rst_n)
    !(det_valid && false_alarm));

  a_no_detection_disabled : assert property (@(posedge clk) disable iff (!rst_n)
    !rx_enable |-> !det_valid);

  a_no_alarm_disabled : assert property (@(posedge clk) disable iff (!rst_n)
    !rx_enable |=> !false_alarm);

  a_gate_holds_input : assert property (@(posedge clk) disable iff (!rst_n)
    !active |=> $stable(sample_i_q) && $stable(sample_q_q));

  // A crossing still on its way to the timing stream is dropped with the
  // search, so that it never survives into the next one or a disable
  a_no_pending_idle : assert property (@(posedge clk) disable iff (!rst_n)
    !searching |=> !peak_pending);

  a_peak_idle_disabled : assert property (@(posedge clk) disable iff (!rst_n)
    !rx_enable |-> ##2 !peak_busy);

  a_restart_in_search : assert property (@(posedge clk) disable iff (!rst_n)
    restart && rx_enable |=> state_q == SEARCH && !false_alarm);

  a_warm_range : assert property (@(posedge clk) disable iff (!rst_n)
    auto_warm_q <= WARM_W'(AUTO_WARM) && below_run_q <= RUN_W'(PLATEAU_END)
      && above_run_q <= RUN_W'(NEW_PLATEAU) && rise_run_q <= RUN_W'(NEW_PLATEAU));

  // Checked where the gate is held open (test_mode), the correlator registers
  // of this module keep their value in every cycle that the gate would close.
  a_corr_closed_stable : assert property (@(posedge clk) disable iff (!rst_n)
    !corr_active |=> $stable({valid_q, sample_i_q, sample_q_q, stamp_q, block_stamp_q, low_snr_q,
                              step_q, scale_q, top_scale_q, below_q, fall_stamp_q, long_plateau_q,
                              rise_run_q, restarted_q, rise_stamp_q, peak_rise_q, open_q,
                              offset_q, queue_q, queue_count_q, applied_cfo_q,
                              trigger_stamp_q, plateau_stamp_q, holdoff_end_q}));

  // Steps are decided no faster than one a block and apply within 96 samples,
  // so two pending steps suffice, and they apply in the order of their stamps
  a_step_queue : assert property (@(posedge clk) disable iff (!rst_n)
    angle_valid && !trigger && !step_due |-> queue_count_q != ($clog2(QUEUE+1))'(QUEUE));

  a_step_order : assert property (@(posedge clk) disable iff (!rst_n)
    queue_count_q == ($clog2(QUEUE+1))'(QUEUE) |-> elapsed_t'(queue_q[1].from - queue_q[0].from) > 0);

  // A restarted search confirms only with its own word
  a_word_before_detection : assert property (@(posedge clk) disable iff (!rst_n)
    det_valid && own_word |-> word_ready);

  a_corr_closed_drained : assert property (@(posedge clk) disable iff (!rst_n)
    !corr_active |-> !valid_q && !auto_valid && !xcorr_valid && !block_valid);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
