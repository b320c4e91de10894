// =============================================================================
// ks_front_end_agc.sv
// Digital AGC with settle timer
// =============================================================================
module ks_front_end_agc
  import ks_pkg::*;
#(
  parameter int WINDOW_W = 34,
  parameter int LATENCY  = 9
) (
  input  logic                      clk,
  input  logic                      clk_measure,
  input  logic                      rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // The DC and IQ fields of the settings belong to the other loops.
  input  fe_set_t                   fe_set,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                      in_valid,
  input  logic       [  TIME_W-1:0] in_stamp,
  input  logic                      clip_valid,
  input  logic                      clip,
  input  logic                      window_valid,
  input  logic       [WINDOW_W-1:0] window_power,
  input  logic                      window_wake,
  input  logic                      power_step,
  input  logic                      false_alarm,
  input  logic                      framing,
  input  logic                      locked,
  input  logic                      searching,
  input  logic                      det_valid,
  output logic       [  GAIN_W-1:0] gain,
  output logic       [  TIME_W-1:0] settle_stamp,
  output agc_state_e                state,
  output logic       [         8:0] level,
  output logic                      measure_en
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int WINDOW_BEATS = 16;
  localparam int MANTISSA_BITS = 5;
  localparam int EXPONENT_W = $clog2(WINDOW_W);
  localparam int LEVEL_W = 12;
  localparam int STEP_W = LEVEL_W + 2;
  localparam int GAIN_SUM_W = STEP_W + 1;
  localparam int FRESH_W = $clog2(WINDOW_BEATS + 1);
  localparam int SETTLE_W = 8;
  localparam int LOSS_BEATS = 16;
  localparam int LOSS_W = $clog2(LOSS_BEATS + 1);
  localparam int LOSS_SHIFT = 4;
  localparam int CLIP_HISTORY = 8;
  localparam int CLIP_MAJORITY = 4;
  localparam int TRIGGER_BEATS = 288;
  localparam int TRIGGER_W = $clog2(TRIGGER_BEATS + 1);
  localparam int WINDOW_DB = 289;
  localparam int EXPONENT_DB = 1541;
  localparam int REFRESH_BIT = 17;
  localparam int REFRESH_BACK = 1 << 16;
  localparam int GAIN_MAX = (1 << GAIN_W) - 1;

  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [EXPONENT_W-1:0] exponent_t;
  typedef logic [MANTISSA_BITS-1:0] mantissa_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [GAIN_SUM_W-1:0] gain_sum_t;
  typedef logic signed [TIME_W-1:0] elapsed_t;

  // round(160 log10(1 + (f + 0.5) / 32)), 1/16 dB
  function automatic level_t mantissa_db(mantissa_t f);
    case (f)
      5'd0:    return level_t'(1);
      5'd1:    return level_t'(3);
      5'd2:    return level_t'(5);
      5'd3:    return level_t'(7);
      5'd4:    return level_t'(9);
      5'd5:    return level_t'(11);
      5'd6:    return level_t'(13);
      5'd7:    return level_t'(15);
      5'd8:    return level_t'(16);
      5'd9:    return level_t'(18);
      5'd10:   return level_t'(20);
      5'd11:   return level_t'(21);
      5'd12:   return level_t'(23);
      5'd13:   return level_t'(24);
      5'd14:   return level_t'(26);
      5'd15:   return level_t'(27);
      5'd16:   return level_t'(29);
      5'd17:   return level_t'(30);
      5'd18:   return level_t'(32);
      5'd19:   return level_t'(33);
      5'd20:   return level_t'(34);
      5'd21:   return level_t'(36);
      5'd22:   return level_t'(37);
      5'd23:   return level_t'(38);
      5'd24:   return level_t'(40);
      5'd25:   return level_t'(41);
      5'd26:   return level_t'(42);
      5'd27:   return level_t'(43);
      5'd28:   return level_t'(44);
      5'd29:   return level_t'(45);
      5'd30:   return level_t'(47);
      default: return level_t'(48);
    endcase
  endfunction

  function automatic exponent_t leading_one(window_t value);
    exponent_t position;
    position = '0;
    for (int b = 1; b < WINDOW_W; b++) begin
      if (value[b]) position = exponent_t'(b);
    end
    return position;
  endfunction

  function automatic mantissa_t mantissa(window_t value, exponent_t position);
    return mantissa_t'({value, {MANTISSA_BITS{1'b0}}} >> position);
  endfunction

  function automatic step_t limit(step_t value, logic [GAIN_W-1:0] most);
    if (value > step_t'(most)) return step_t'(most);
    if (value < -step_t'(most)) return -step_t'(most);
    return value;
  endfunction

  function automatic logic [GAIN_W-1:0] clamp_gain(gain_sum_t value);
    if (value < 0) return '0;
    if (value > gain_sum_t'(GAIN_MAX)) return GAIN_W'(GAIN_MAX);
    return GAIN_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  agc_state_e                state_q;
  logic       [  GAIN_W-1:0] gain_q;
  logic       [  GAIN_W-1:0] gain_next;
  agc_state_e                state_next;
  logic                      change;
  logic       [SETTLE_W-1:0] settle_count_q;
  logic       [  TIME_W-1:0] settle_stamp_q;
  logic       [   LATENCY:1] fresh_pipe_q;
  logic       [ FRESH_W-1:0] fresh_count_q;
  logic       [  LOSS_W-1:0] loss_count_q;
  logic                      owned_q;
  logic                      framing_q;
  logic                      fresh_in;
  logic                      fresh_window;
  logic                      above_wake;

  assign above_wake = window_wake;
  assign fresh_in = settle_count_q == '0;
  assign fresh_window = window_valid && fresh_pipe_q[LATENCY]
                      && fresh_count_q >= FRESH_W'(WINDOW_BEATS - 1);

  // ---------------------------------------------------------------------------
  // Level in dB
  // ---------------------------------------------------------------------------
  // Three stages, so the gain word changes 12 cycles after the newest beat of
  // the measured window is accepted.
  logic      measure;
  logic      exponent_valid_q;
  exponent_t exponent_q;
  mantissa_t mantissa_q;
  logic      level_valid_q;
  level_t    level_q;
  level_t    last_level_q;
  logic      kill;

  assign measure = fresh_window && (state_q == AGC_COARSE || state_q == AGC_FINE)
                 && !exponent_valid_q && !level_valid_q;

  always_ff @(posedge clk_measure or negedge rst_n) begin
    if (!rst_n) begin
      exponent_valid_q <= 1'b0;
      exponent_q       <= '0;
      mantissa_q       <= '0;
      level_valid_q    <= 1'b0;
      level_q          <= '0;
      last_level_q     <= '0;
    end else begin
      exponent_valid_q <= measure && !kill;
      level_valid_q    <= exponent_valid_q && !kill;

      if (measure) begin
        exponent_q <= leading_one(window_power);
        mantissa_q <= mantissa(window_power, leading_one(window_power));
      end

      if (exponent_valid_q) begin
        level_q <= level_t'((int'(exponent_q) * EXPONENT_DB) >>> 5) + mantissa_db(mantissa_q) -
          level_t'(WINDOW_DB);
      end

      if (level_valid_q && !kill) last_level_q <= level_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Step from the level
  // ---------------------------------------------------------------------------
  step_t error_value;
  step_t step_raw;
  step_t step_coarse;
  step_t step_fine;

  assign error_value = step_t'({fe_set.agc_target, 2'b00}) - step_t'(level_q);
  assign step_raw    = (error_value + step_t'(8)) >>> 4;
  assign step_coarse = limit(step_raw, fe_set.agc_coarse_max);
  assign step_fine   = limit(step_raw, fe_set.agc_fine_max);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic                       acquiring;
  logic                       clip_counts;
  logic                       clip_previous_q;
  logic    [CLIP_HISTORY-2:0] clip_history_q;
  logic    [             1:0] clip_steps_q;
  logic                       clip_settle_q;
  logic                       clip_act;
  logic                       clip_release;
  logic    [      GAIN_W-1:0] clip_amount;
  logic                       step_act;
  logic                       framing_end;
  logic                       packet_held;
  logic                       signal_low;
  logic                       signal_lost;
  window_t                    hold_power_q;
  logic                       hold_valid_q;
  logic                       trigger_seen_q;
  logic    [   TRIGGER_W-1:0] trigger_wait_q;
  logic                       no_trigger;
  logic                       release_to_start;

  function automatic int ones(logic [CLIP_HISTORY-1:0] bits);
    int count;
    count = 0;
    for (int b = 0; b < CLIP_HISTORY; b++) count += int'(bits[b]);
    return count;
  endfunction

  // Only the settle of a clip step holds clipping off, because its beats can
  // still be taken at the old word. No other change can have caused it.
  assign acquiring = state_q == AGC_LISTEN || state_q == AGC_COARSE || state_q == AGC_FINE;
  assign clip_counts = clip_valid && clip && (fresh_pipe_q[1] || !clip_settle_q);
  assign clip_act = acquiring && clip_counts && clip_previous_q;
  assign clip_release = state_q == AGC_FROZEN && clip_valid && ones(
    {clip_history_q[CLIP_HISTORY-2:0], clip}
  ) >= CLIP_MAJORITY;

  // Further clip steps before a measurement double, so two cover the range
  always_comb begin
    if (clip_steps_q == 2'd0 || state_q == AGC_FROZEN) clip_amount = fe_set.agc_clip_step;
    else if (clip_steps_q == 2'd1 && !fe_set.agc_clip_step[GAIN_W-1]) begin
      clip_amount = fe_set.agc_clip_step << 1;
    end else clip_amount = GAIN_W'(GAIN_MAX);
  end

  // A frozen word takes a power step only while a header is pending, where
  // the sequencer ends the packet for it. The body of a packet whose training
  // an echo weakened steps too, and the synchronizer ignores that step.
  assign step_act = power_step && (state_q == AGC_FINE || (state_q == AGC_FROZEN && locked));
  assign framing_end = framing_q && !framing && owned_q;

  // A confirmed packet near the wake level can dip under it at a word of 63,
  // so only the fall under the hold level counts while it is locked or framed.
  // Its framing ends the freeze instead.
  assign packet_held = det_valid || (owned_q && (locked || framing));
  assign signal_low = (!above_wake && !packet_held)
                    || (hold_valid_q && {window_power, LOSS_SHIFT'(0)} < {LOSS_SHIFT'(0), hold_power_q});
  assign signal_lost = window_valid && signal_low && loss_count_q == LOSS_W'(LOSS_BEATS - 1);
  assign no_trigger = !trigger_seen_q && trigger_wait_q == TRIGGER_W'(TRIGGER_BEATS);
  // A false alarm of a later search must not move the gain inside a
  // confirmed packet, so it releases only a freeze that no packet holds
  assign release_to_start = state_q == AGC_FROZEN
                          && (framing_end || (false_alarm && !packet_held) || signal_lost
                              || no_trigger);
  assign kill = !fe_set.agc_en || fe_set.agc_freeze || step_act || clip_act || clip_release
              || release_to_start;

  // ---------------------------------------------------------------------------
  // Next state and gain word
  // ---------------------------------------------------------------------------
  always_comb begin
    state_next = state_q;
    gain_next  = gain_q;

    if (!fe_set.agc_en) begin
      state_next = AGC_OFF;
      gain_next  = fe_set.gain;
    end else if (fe_set.agc_freeze) begin
      state_next = state_q == AGC_OFF ? AGC_LISTEN : state_q;
    end else if (state_q == AGC_OFF) begin
      state_next = AGC_LISTEN;
    end else if (step_act) begin
      state_next = state_q == AGC_FINE ? AGC_COARSE : AGC_LISTEN;
    end else if (release_to_start) begin
      state_next = AGC_LISTEN;
      gain_next  = fe_set.gain;
    end else if (clip_act || clip_release) begin
      state_next = AGC_COARSE;
      gain_next  = clamp_gain(gain_sum_t'(gain_q) - gain_sum_t'(clip_amount));
    end else if (level_valid_q) begin
      if (state_q == AGC_COARSE && step_coarse != 0) begin
        state_next = AGC_FINE;
        gain_next  = clamp_gain(gain_sum_t'(gain_q) + gain_sum_t'(step_coarse));
      end else begin
        state_next = AGC_FROZEN;
        if (state_q == AGC_FINE)
          gain_next = clamp_gain(gain_sum_t'(gain_q) + gain_sum_t'(step_fine));
      end
    end else if (state_q == AGC_LISTEN && fresh_window && above_wake) begin
      state_next = AGC_COARSE;
    end
  end

  assign change = gain_next != gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= AGC_OFF;
      gain_q    <= '0;
      owned_q   <= 1'b0;
      framing_q <= 1'b0;
    end else begin
      state_q   <= state_next;
      gain_q    <= gain_next;
      framing_q <= framing;
      if (state_next != AGC_FROZEN) owned_q <= 1'b0;
      else if (det_valid && state_q == AGC_FROZEN) owned_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Settle timer and fresh beats
  // ---------------------------------------------------------------------------
  // A change clears the fresh flags of the beats in flight, which were taken
  // at the old gain. The stamp is moved up behind the time stamps while
  // nothing changes, so a block compares against it without a wrap.
  logic     [TIME_W-1:0] next_stamp;
  elapsed_t              since_settle;

  assign next_stamp   = in_valid ? in_stamp + TIME_W'(LANES) : in_stamp;
  assign since_settle = elapsed_t'(in_stamp - settle_stamp_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
      settle_stamp_q <= -TIME_W'(REFRESH_BACK);
      fresh_pipe_q   <= '0;
    end else if (change) begin
      settle_count_q <= fe_set.agc_settle;
      settle_stamp_q <= next_stamp + (TIME_W'(fe_set.agc_settle) << 2);
      fresh_pipe_q   <= '0;
    end else begin
      if (in_valid && settle_count_q != '0) settle_count_q <= settle_count_q - 1'b1;
      if (since_settle >= elapsed_t'(1 << REFRESH_BIT)) begin
        settle_stamp_q <= in_stamp - TIME_W'(REFRESH_BACK);
      end
      fresh_pipe_q <= {fresh_pipe_q[LATENCY-1:1], in_valid && fresh_in};
    end
  end

  // ---------------------------------------------------------------------------
  // Fresh windows and signal loss
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_count_q <= '0;
      loss_count_q  <= '0;
    end else begin
      if (change || step_act || (state_q == AGC_LISTEN && state_next == AGC_COARSE)) begin
        fresh_count_q <= '0;
      end else if (window_valid) begin
        if (!fresh_pipe_q[LATENCY]) fresh_count_q <= '0;
        else if (fresh_count_q != FRESH_W'(WINDOW_BEATS)) fresh_count_q <= fresh_count_q + 1'b1;
      end

      if (state_q != AGC_FROZEN || state_next != AGC_FROZEN) loss_count_q <= '0;
      else if (det_valid) loss_count_q <= '0;
      else if (window_valid) begin
        if (!signal_low) loss_count_q <= '0;
        else if (loss_count_q != LOSS_W'(LOSS_BEATS)) loss_count_q <= loss_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clip history, hold level and trigger wait
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_previous_q <= 1'b0;
      clip_history_q  <= '0;
      clip_steps_q    <= '0;
      clip_settle_q   <= 1'b0;
      trigger_seen_q  <= 1'b0;
      trigger_wait_q  <= '0;
    end else begin
      if (change) clip_previous_q <= 1'b0;
      else if (clip_valid) clip_previous_q <= clip_counts;
      if (clip_valid) clip_history_q <= {clip_history_q[CLIP_HISTORY-3:0], clip};

      if (clip_act || clip_release) clip_settle_q <= 1'b1;
      else if (change) clip_settle_q <= 1'b0;

      if (state_next == AGC_LISTEN || state_next == AGC_OFF || (level_valid_q && !kill)) begin
        clip_steps_q <= '0;
      end else if ((clip_act || clip_release) && clip_steps_q != 2'd3) begin
        clip_steps_q <= clip_steps_q + 1'b1;
      end

      if (state_next == AGC_LISTEN || state_next == AGC_OFF) begin
        trigger_seen_q <= 1'b0;
        trigger_wait_q <= '0;
      end else begin
        if (searching) trigger_seen_q <= 1'b1;
        if (in_valid && trigger_wait_q != TRIGGER_W'(TRIGGER_BEATS)) begin
          trigger_wait_q <= trigger_wait_q + 1'b1;
        end
      end
    end
  end

  // The first settled window of a frozen word
  always_ff @(posedge clk_measure or negedge rst_n) begin
    if (!rst_n) begin
      hold_power_q <= '0;
      hold_valid_q <= 1'b0;
    end else if (state_q != AGC_FROZEN || state_next != AGC_FROZEN) begin
      hold_valid_q <= 1'b0;
    end else if (fresh_window && !hold_valid_q) begin
      hold_power_q <= window_power;
      hold_valid_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Measurement clock enable
  // ---------------------------------------------------------------------------
  // The level pipeline moves only from a measurement, and the hold level only
  // while the word is frozen or until its flag clears
  assign measure_en = measure || exponent_valid_q || level_valid_q || state_q == AGC_FROZEN
                    || hold_valid_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign gain = gain_q;
  assign settle_stamp = settle_stamp_q;
  assign state = state_q;

  always_comb begin
    if (last_level_q < 0) level = '0;
    else if ((last_level_q >>> 2) > level_t'(511)) level = 9'd511;
    else level = 9'(last_level_q >>> 2);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_frozen_holds : assert property (@(posedge clk) disable iff (!rst_n)
    state_q == AGC_FROZEN && state_next == AGC_FROZEN |-> !change);

  a_freeze_holds : assert property (@(posedge clk) disable iff (!rst_n)
    fe_set.agc_en && fe_set.agc_freeze && $past(fe_set.agc_en) |-> !change);

  a_off_follows : assert property (@(posedge clk) disable iff (!rst_n)
    state_q == AGC_OFF |-> gain_q == $past(fe_set.gain));

  a_no_measure_settling : assert property (@(posedge clk) disable iff (!rst_n)
    measure |-> fresh_pipe_q[LATENCY]);

  a_fresh_bound : assert property (@(posedge clk) disable iff (!rst_n)
    fresh_count_q <= FRESH_W'(WINDOW_BEATS) && loss_count_q <= LOSS_W'(LOSS_BEATS));

  a_packet_loss_by_level : assert property (@(posedge clk) disable iff (!rst_n)
    signal_lost && owned_q && (locked || framing)
    |-> hold_valid_q && {window_power, LOSS_SHIFT'(0)} < {LOSS_SHIFT'(0), hold_power_q});

  // The measurement clock stops only where none of its registers would load
  a_measure_stopped : assert property (@(posedge clk) disable iff (!rst_n)
    !measure_en |=> {exponent_valid_q, exponent_q, mantissa_q, level_valid_q, level_q,
                     last_level_q, hold_power_q, hold_valid_q}
                === $past({exponent_valid_q, exponent_q, mantissa_q, level_valid_q, level_q,
                           last_level_q, hold_power_q, hold_valid_q}));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
