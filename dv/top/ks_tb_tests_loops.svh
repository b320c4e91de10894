// =============================================================================
// ks_tb_tests_loops.svh
// Top-level tests of the front-end loops
// =============================================================================

localparam int  LOOP_DC_EN       = 'h001;
localparam int  LOOP_IQ_EN       = 'h010;
localparam int  LOOP_AGC_EN      = 'h100;
localparam int  LOOPS_ALL        = LOOP_DC_EN | LOOP_IQ_EN | LOOP_AGC_EN;

localparam int  AGC_TARGET       = 228;
localparam int  AGC_LISTEN       = 1;
localparam int  SETTLE_LIMIT     = 11;
localparam int  SETTLE_RESET     = 8;
localparam int  GAIN_MAX         = 63;
localparam real AGC_ACCURACY_DB  = 0.7;
localparam real CLIP_POWER_DB    = 66.2;

// Idle noise of most loop tests at FE_GAIN = IDLE_GAIN, 3.8 dB under the
// wake level of the programmer's ENERGY_THRESH (600 LSB^2)
localparam int  IDLE_GAIN        = 50;
localparam real IDLE_NOISE_DB    = 24.0;

// Margin of the listening word under the wake level
localparam real LISTEN_MARGIN_DB = 3.0;

// Settled-from limit of the short training for the coarse CFO sum, and the
// signal-loss release after a packet's last sample
localparam int  SETTLED_LIMIT    = 436;
localparam int  RELEASE_LIMIT    = 168;

// IQ window of the loop tests (WINDOW 4, 16,384 samples) and the readback
// limit, four times the statistics' noise of 1 / sqrt(M) in gain and phase
localparam int  IQ_WINDOW        = 4;
localparam int  IQ_GAIN_LIMIT    = 512;
localparam int  IQ_PHASE_LIMIT   = 1024;

localparam int  POLL_CYCLES      = 16;

// =============================================================================
// Front-end draw
// =============================================================================
// Settle time, RF delay, DC offset and IQ imbalance of one run. A delay of -1
// draws D again at every change of rf_gain.
class ks_tb_rf_draw;

  int      dc_limit;
  int      gain_limit;
  int      phase_limit;

  rand int settle;
  rand int delay;
  rand bit ramp;
  rand int dc_i;
  rand int dc_q;
  rand int gain_error;
  rand int phase;

  // Gain error in 0.01 dB, phase in 0.01 degrees
  constraint c_settle {
    settle inside {[0 : SETTLE_LIMIT]};
    delay inside {-1, [0 : 4 * settle]};
    delay dist {-1 := 2, 4 * settle := 1, [0 : 4 * settle] :/ 1};
  }
  constraint c_dc {
    dc_i inside {[-dc_limit : dc_limit]};
    dc_q inside {[-dc_limit : dc_limit]};
  }
  constraint c_iq {
    gain_error inside {[-gain_limit : gain_limit]};
    phase inside {[-phase_limit : phase_limit]};
  }

  function new(int dc_limit = 8, int gain_limit = 50, int phase_limit = 300);
    this.dc_limit    = dc_limit;
    this.gain_limit  = gain_limit;
    this.phase_limit = phase_limit;
  endfunction

  function void apply(ks_tb_rf rf);
    rf.settle_max   = 4 * settle;
    rf.settle_delay = delay;
    rf.settle_shape = ramp ? SETTLE_RAMP : SETTLE_STEP;
    rf.dc_i         = dc_i;
    rf.dc_q         = dc_q;
    rf.iq_gain      = from_db20(gain_error / 100.0) - 1.0;
    rf.iq_phase     = phase / 100.0 * PI / 180.0;
  endfunction

  // A draw from another simulator's log, as settle,delay,ramp,dc_i,dc_q,gain,phase
  function void override();
    string text;
    int ramp_value;
    if (!$value$plusargs("rf_draw=%s", text)) return;
    if ($sscanf(text, "%d,%d,%d,%d,%d,%d,%d", settle, delay, ramp_value, dc_i, dc_q, gain_error,
                phase) != 7) begin
      $fatal(1, "rf_draw %s is not seven numbers", text);
    end
    ramp = ramp_value != 0;
  endfunction

  function string describe();
    return $sformatf("SETTLE %0d, D %s, %s, DC %0d/%0d, IQ %0.2f dB %0.2f deg", settle,
                     delay < 0 ? "drawn" : $sformatf("%0d", delay), ramp ? "ramp" : "step",
                     dc_i, dc_q, gain_error / 100.0, phase / 100.0);
  endfunction

endclass

// =============================================================================
// Readback of the applied DC and IQ values
// =============================================================================
typedef struct {
  longint unsigned cycle;
  int              position;
  bit [31:0]       dc;
  bit [31:0]       iq;
} fe_poll_t;

class ks_tb_loop_monitor;

  ks_tb_env env;
  fe_poll_t polls[$];
  bit       running;
  bit       busy;

  function new(ks_tb_env env);
    this.env     = env;
    this.running = 1'b0;
    this.busy    = 1'b0;
  endfunction

  // Each change of the DC or IQ words goes to the RF model's correction
  // track, so the reference receiver corrects as the design did
  task automatic start();
    if (running) return;
    running = 1'b1;
    fork
      while (running) begin
        fe_poll_t poll;
        busy = 1'b1;
        env.apb.read(REG_FE_DC_EST, poll.dc);
        env.apb.read(REG_FE_IQ_EST, poll.iq);
        poll.cycle    = env.vif.cycle;
        poll.position = env.source.position;
        if (polls.size() == 0 || poll.dc != polls[$].dc || poll.iq != polls[$].iq) begin
          env.source.rf.track(poll.position, signed12(poll.dc[11:0]), signed12(poll.dc[27:16]),
                              signed16(poll.iq[15:0]), signed16(poll.iq[31:16]));
          $display("[%0d] air %0d: FE_DC_EST %0d/%0d, FE_IQ_EST %0d/%0d", poll.cycle,
                   poll.position, signed12(poll.dc[11:0]), signed12(poll.dc[27:16]),
                   signed16(poll.iq[15:0]), signed16(poll.iq[31:16]));
        end
        polls.push_back(poll);
        busy = 1'b0;
        repeat (POLL_CYCLES) @(posedge env.vif.clk);
      end
    join_none
  endtask

  task automatic stop();
    running = 1'b0;
    while (busy) @(posedge env.vif.clk);
  endtask

  static function int signed12(bit [11:0] value);
    return int'($signed(value));
  endfunction

  static function int signed16(bit [15:0] value);
    return int'($signed(value));
  endfunction

  // Polls whose position lies in [first, last]
  function void between(int first, int last, ref fe_poll_t result[$]);
    result.delete();
    foreach (polls[i]) begin
      if (polls[i].position >= first && polls[i].position <= last) result.push_back(polls[i]);
    end
  endfunction

endclass

// =============================================================================
// Tests
// =============================================================================
class ks_tb_loop_tests extends ks_tb_tests;

  ks_tb_loop_monitor monitor;
  real               noise_db;
  int                fe_gain;
  int                settle;

  function new(ks_tb_env env);
    super.new(env);
    monitor = new(env);
  endfunction

  // Clears known for a name that is not one of these tests
  task automatic run_loops(string name, output bit known);
    known = 1'b1;
    case (name)
      "loops_iq_balanced":    iq_balanced();
      "loops_iq_converge":    iq_converge();
      "loops_settle":         settle_worst();
      "loops_gain_range":     gain_range();
      "loops_level_step":     level_step();
      "loops_idle":           idle();
      "loops_idle_wake":      idle_wake();
      "loops_reset":          reset_converging();
      "loops_accuracy":       accuracy_loops(200);
      "loops_accuracy_short": accuracy_loops(10);
      default:                known = 1'b0;
    endcase
    monitor.stop();
  endtask

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  // Noise power in LSB^2 (dB) at the ADC at word fe_gain, which FE_GAIN holds
  function void set_noise(real power_db, int word);
    noise_db      = power_db;
    fe_gain       = word;
    env.noise_rms = $sqrt(10.0 ** ((power_db - (word - GAIN_NOMINAL)) / 10.0));
    env.source.noise_rms = env.noise_rms;
    env.programmer.gain_word = word;
  endfunction

  function ks_tb_rf_draw new_draw(int dc_limit = 8, int gain_limit = 50, int phase_limit = 300);
    ks_tb_rf_draw result = new(dc_limit, gain_limit, phase_limit);
    if (!result.randomize()) $fatal(1, "front-end draw did not randomize");
    return result;
  endfunction

  task automatic setup(ks_tb_static_cfg cfg, ks_tb_rf_draw rf_draw, int loops = LOOPS_ALL);
    rf_draw.override();
    settle = rf_draw.settle;
    rf_draw.apply(env.source.rf);
    env.configure(cfg);
    env.apb.write(REG_FE_IQ_LOOP, IQ_WINDOW);
    env.apb.write(REG_FE_AGC_SETTLE, rf_draw.settle);
    env.apb.write(REG_FE_LOOP, loops);
    monitor.start();
    $display("[%0d] loops 0x%03h, FE_GAIN %0d, noise %0.1f dB, %s", env.vif.cycle, loops, fe_gain,
             noise_db, rf_draw.describe());
  endtask

  // A packet whose training has the given mean power in dB over 1 LSB^2 at
  // the ADC at word fe_gain
  function ks_tb_pkt_cfg loop_packet(int modulation, real power_db, int nsym = 3);
    ks_tb_pkt_cfg pkt = env.new_pkt();
    pkt.modulation = modulation;
    pkt.nsym       = nsym;
    pkt.flags      = env.rng.integer_in(0, 3);
    pkt.snr_db     = power_db - noise_db;
    pkt.cfo_hz     = env.rng.range(-100.0e3, 100.0e3);
    return pkt;
  endfunction

  // Gaussian burst of the given power at fe_gain
  function void append_noise_burst(ks_tb_channel channel, int count, real power_db);
    int start = channel.length();
    real variance = 10.0 ** ((power_db - (fe_gain - GAIN_NOMINAL)) / 10.0);
    channel.append_silence(count);
    for (int i = 0; i < count; i++) begin
      channel.air[start + i] = cadd(channel.air[start + i], env.rng.cgauss(variance));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function ks_tb_expected entry_of(ks_tb_packet packet);
    foreach (env.scoreboard.expected[i]) begin
      if (env.scoreboard.expected[i].packet == packet) return env.scoreboard.expected[i];
    end
    return null;
  endfunction

  // First sample after the settle of the last gain change before an air
  // index, counted from the packet's first training sample
  function int settled_from(ks_tb_packet packet, int index);
    int c = env.source.rf.change_before(index);
    int settled;
    if (c < 0) return 0;
    settled = env.source.rf.changes[c].first + 4 * settle - packet.air_start;
    return settled > 0 ? settled : 0;
  endfunction

  // Record gain against the word on every sample from the first full-pilot
  // prefix to the packet's end, the AGC's level over the settled training,
  // the settled-from sample and the DC and IQ words through the packet
  function void check_loop_packet(ks_tb_packet packet, int settled_limit = SETTLED_LIMIT,
                                  int release_limit = 0);
    ks_tb_expected entry = entry_of(packet);
    string name = packet.describe();
    int first = packet.air_fp_body - packet.cfg.prefix;
    int last = packet.air_start + packet.samples.size() - 1;
    int settled = settled_from(packet, first);
    int gain;
    real power = 0.0;
    int count = 0;
    real level_db;
    fe_poll_t during[$];

    if (entry == null || !entry.have_record) return;
    gain = entry.item.record.gain;
    for (int i = first; i <= last; i++) begin
      if (env.source.gain_used[i] != gain) begin
        env.scoreboard.fail($sformatf(
            "%s: record gain %0d, sample %0d of the packet was received at %0.2f dB", name, gain,
            i - packet.air_start, env.source.gain_used[i]));
        break;
      end
    end

    // Level of the training after the settle, as the AGC measures it
    for (int i = packet.air_start + settled; i < packet.air_start + SHORT_LENGTH; i++) begin
      cplx_t value;
      env.source.rf.use_words_at(i);
      value = env.source.rf.corrected(env.source.adc[i]);
      power += cabs2(value);
      count++;
    end
    level_db = count > 0 ? db10(power / count) : -1.0;
    $display("  %s: gain %0d, settled from sample %0d, training level %0.2f dB at the ADC",
             name, gain, settled, level_db);
    if (settled > settled_limit) begin
      env.scoreboard.fail($sformatf("%s: gain settled from training sample %0d, limit %0d", name,
                                    settled, settled_limit));
    end
    if (gain > 0 && gain < GAIN_MAX && packet.pkt.snr_db >= 30.0 && count >= 256
        && abs_real(level_db - AGC_TARGET / 4.0) > AGC_ACCURACY_DB) begin
      env.scoreboard.fail($sformatf("%s: training level %0.2f dB at gain %0d, target %0.2f dB",
                                    name, level_db, gain, AGC_TARGET / 4.0));
    end

    // Return to FE_GAIN after the packet's last sample on the air
    if (gain != fe_gain) begin
      int air_end = last + packet.taps.size() - 1;
      int returned = -1;
      foreach (env.source.rf.changes[c]) begin
        if (returned < 0 && env.source.rf.changes[c].first > first) begin
          returned = env.source.rf.changes[c].first - air_end;
        end
      end
      $display("  %s: rf_gain back at FE_GAIN %0d samples after the packet's end", name, returned);
      if (release_limit > 0 && (returned < 0 || returned > release_limit)) begin
        env.scoreboard.fail($sformatf("%s: rf_gain back at FE_GAIN %0d samples after the packet's end, limit %0d",
                                      name, returned, release_limit));
      end
    end

    // The IQ words change only between packets and the DC loop is frozen
    // from confirmation, and neither learns from the training
    monitor.between(packet.air_start + 256, last, during);
    foreach (during[p]) begin
      if (during[p].dc != during[0].dc || during[p].iq != during[0].iq) begin
        env.scoreboard.fail($sformatf(
            "%s: FE_DC_EST 0x%08h FE_IQ_EST 0x%08h at sample %0d, 0x%08h 0x%08h at sample %0d",
            name, during[0].dc, during[0].iq, during[0].position - packet.air_start,
            during[p].dc, during[p].iq, during[p].position - packet.air_start));
        break;
      end
    end
  endfunction

  // Every FE_IQ_EST read from a position on within the limits of the ideal
  // correction of the RF model
  function void check_iq_readback(int from_position, string what);
    int ideal_gain = ks_tb_programmer::ideal_iq_gain(env.source.rf);
    int ideal_phase = ks_tb_programmer::ideal_iq_phase(env.source.rf);
    int worst_gain = 0;
    int worst_phase = 0;
    int changes = 0;
    int checked = 0;
    foreach (monitor.polls[p]) begin
      int gain_error;
      int phase_error;
      if (p > 0 && monitor.polls[p].iq != monitor.polls[p-1].iq) changes++;
      if (monitor.polls[p].position < from_position) continue;
      gain_error  = ks_tb_loop_monitor::signed16(monitor.polls[p].iq[15:0]) - ideal_gain;
      phase_error = ks_tb_loop_monitor::signed16(monitor.polls[p].iq[31:16]) - ideal_phase;
      if (gain_error < 0) gain_error = -gain_error;
      if (phase_error < 0) phase_error = -phase_error;
      if (gain_error > worst_gain) worst_gain = gain_error;
      if (phase_error > worst_phase) worst_phase = phase_error;
      checked++;
    end
    $display("%s: %0d IQ updates seen, %0d reads checked, worst error %0d in gain and %0d in phase against %0d/%0d (limits %0d, %0d)",
             what, changes, checked, worst_gain, worst_phase, ideal_gain, ideal_phase,
             IQ_GAIN_LIMIT, IQ_PHASE_LIMIT);
    if (checked == 0) env.scoreboard.fail($sformatf("%s: no FE_IQ_EST read to check", what));
    if (worst_gain > IQ_GAIN_LIMIT || worst_phase > IQ_PHASE_LIMIT) begin
      env.scoreboard.fail($sformatf("%s: FE_IQ_EST off the ideal by %0d in gain and %0d in phase",
                                    what, worst_gain, worst_phase));
    end
  endfunction

  // Largest first-order shift of the IQ fixed point that packet blocks can
  // give, 2 rho K_p / K of unity (front_end.rst Section 7), over any window
  // of K blocks from a position on. Every 256-sample block inside a packet's
  // header and data is a packet block with its own rho, every block clear of
  // the packets by a block before and 1,024 samples after is idle, and the
  // others are never committed.
  function real iq_bias_bound(int from_position);
    int window = 1 << (IQ_WINDOW + 2);
    int base = env.source.reset_base;
    int first = base + (from_position - base + 255) / 256 * 256;
    real rho[$];
    real sum = 0.0;
    real largest = 0.0;

    for (int b = first; b + 256 <= env.source.adc.size(); b += 256) begin
      bit idle = 1'b1;
      bit data = 1'b0;
      foreach (env.scoreboard.expected[i]) begin
        ks_tb_packet packet = env.scoreboard.expected[i].packet;
        int data_start = packet.air_fp_body + packet.pkt.fp_count() * packet.cfg.period() + 16;
        int air_end = packet.air_start + packet.samples.size() + packet.taps.size() - 1;
        if (b + 256 > packet.air_start - 256 && b < air_end + 1024) idle = 1'b0;
        if (b >= data_start && b + 256 <= air_end) data = 1'b1;
      end
      if (data) rho.push_back(block_rho(b));
      else if (idle) rho.push_back(0.0);
    end

    foreach (rho[i]) begin
      sum += rho[i];
      if (i >= window) sum -= rho[i-window];
      if (sum > largest) largest = sum;
    end
    return 2.0 * largest / window;
  endfunction

  // Improper part |sum x^2| / sum |x|^2 of the corrected samples of a block
  function real block_rho(int first);
    cplx_t values[] = env.source.samples(first, 256);
    cplx_t square = cx(0.0);
    real power = 0.0;
    foreach (values[i]) begin
      square = cadd(square, cmul(values[i], values[i]));
      power += cabs2(values[i]);
    end
    return power > 0.0 ? $sqrt(cabs2(square)) / power : 0.0;
  endfunction

  // FE_DC_EST within 1 LSB of the RF model's offset
  task automatic check_dc_readback(string what);
    bit [31:0] value;
    int dc_i;
    int dc_q;
    env.apb.read(REG_FE_DC_EST, value);
    dc_i = ks_tb_loop_monitor::signed12(value[11:0]);
    dc_q = ks_tb_loop_monitor::signed12(value[27:16]);
    $display("[%0d] %s: FE_DC_EST %0d/%0d, offset %0.0f/%0.0f", env.vif.cycle, what, dc_i, dc_q,
             env.source.rf.dc_i, env.source.rf.dc_q);
    if (abs_real(dc_i - env.source.rf.dc_i) > 1.0
        || abs_real(dc_q - env.source.rf.dc_q) > 1.0) begin
      env.scoreboard.fail($sformatf("%s: FE_DC_EST %0d/%0d, offset %0.0f/%0.0f", what, dc_i, dc_q,
                                    env.source.rf.dc_i, env.source.rf.dc_q));
    end
  endtask

  // Share of the cycles from first on with rf_gain at FE_GAIN
  function void show_share(longint unsigned first, string what);
    longint unsigned at_gain = 0;
    foreach (env.source.gain_cycle[g]) begin
      longint unsigned from = env.source.gain_cycle[g] > first ? env.source.gain_cycle[g] : first;
      longint unsigned to = g + 1 < env.source.gain_cycle.size() ? env.source.gain_cycle[g+1] :
          env.vif.cycle;
      if (env.source.gain_value[g] == fe_gain && to > from) at_gain += to - from;
    end
    $display("[%0d] %s: rf_gain at FE_GAIN for %0.1f %% of the last %0d cycles", env.vif.cycle,
             what, 100.0 * at_gain / (env.vif.cycle - first), env.vif.cycle - first);
  endfunction

  // FE_AGC_EST listening at FE_GAIN
  task automatic check_listening(string what);
    bit [31:0] value;
    env.apb.read(REG_FE_AGC_EST, value);
    $display("[%0d] %s: AGC state %0d, gain %0d, level %0d", env.vif.cycle, what, value[10:8],
             value[5:0], value[24:16]);
    if (value[10:8] != AGC_LISTEN || value[5:0] != fe_gain) begin
      env.scoreboard.fail($sformatf("%s: AGC state %0d at gain %0d, expected listening at %0d",
                                    what, value[10:8], value[5:0], fe_gain));
    end
  endtask

  // Sends a batch and checks each packet's loop figures
  task automatic send_checked(ks_tb_pkt_cfg list[$], int lead = 512, int tail = 4096,
                              int release_limit = 0);
    expect_e outcomes[$];
    ks_tb_packet sent[$];
    foreach (list[p]) outcomes.push_back(EXPECT_OK);
    env.send(list, outcomes, lead, tail, sent);
    env.drain();
    foreach (sent[p]) check_loop_packet(sent[p], SETTLED_LIMIT, release_limit);
  endtask

  // ---------------------------------------------------------------------------
  // Balanced front end: the IQ estimate stays at the identity
  // ---------------------------------------------------------------------------
  // The IQ limits hold while the packet blocks can move the fixed point by
  // less than 3 / sqrt(M). That bound is printed from the stimulus, adding
  // the blocks' improper parts in phase, so it can pass 3 / sqrt(M) where
  // the true bias does not. A window that holds blocks taken while the DC
  // loop is still removing the drawn offset is biased by the product of the
  // two residuals, and no limit is given for it, so the reads are checked
  // from the second IQ update after FE_DC_EST has settled within 1 LSB of
  // the offset.
  task automatic iq_balanced();
    int start;
    int settled;
    int from;
    real bias;
    real noise_floor = 1.0 / $sqrt(real'(1 << (IQ_WINDOW + 10)));

    set_noise(IDLE_NOISE_DB, IDLE_GAIN);
    setup(env.new_cfg(64, 16, 2, 4, 4), new_draw(8, 0, 0));
    start = env.source.position;
    for (int batch = 0; batch < 3; batch++) begin
      ks_tb_pkt_cfg list[$];
      for (int p = 0; p < 8; p++) begin
        ks_tb_pkt_cfg pkt = loop_packet(any_modulation(), noise_db + env.rng.range(30.0, 45.0),
                                        env.rng.integer_in(1, 8));
        pkt.gap = MIN_GAP + 4 * env.rng.integer_in(0, 1024);
        list.push_back(pkt);
      end
      send_checked(list, 16384);
    end

    bias = iq_bias_bound(start);
    $display("balanced front end: packet blocks can move the IQ fixed point by %0.4f of unity, %0.2f / sqrt(M), %0d in gain and %0d in phase",
             bias, bias / noise_floor, $rtoi(bias * 16384.0), $rtoi(bias * 32768.0));
    settled = dc_settled_from(start);
    from = iq_change_after(settled, 2);
    $display("balanced front end: FE_DC_EST settled by air %0d, IQ reads checked from air %0d",
             settled, from);
    if (from < 0) begin
      env.scoreboard.fail("balanced front end: no second IQ update after the DC loop settled");
    end else begin
      check_iq_readback(from, "balanced front end");
    end
    env.expect_counter(COUNT_PACKETS, 24, 24, "CNT_PACKETS");
  endtask

  // Air position of the first read from which every FE_DC_EST read lies
  // within 1 LSB of the RF model's offset, or -1
  function int dc_settled_from(int from_position);
    int result = -1;
    foreach (monitor.polls[p]) begin
      bit near = abs_real(ks_tb_loop_monitor::signed12(monitor.polls[p].dc[11:0])
                          - env.source.rf.dc_i) <= 1.0
                 && abs_real(ks_tb_loop_monitor::signed12(monitor.polls[p].dc[27:16])
                             - env.source.rf.dc_q) <= 1.0;
      if (monitor.polls[p].position < from_position) continue;
      if (!near) result = -1;
      else if (result < 0) result = monitor.polls[p].position;
    end
    return result;
  endfunction

  // Air position of the read that shows the given change of FE_IQ_EST after
  // a position, or -1
  function int iq_change_after(int from_position, int change);
    int seen = 0;
    if (from_position < 0) return -1;
    for (int p = 1; p < monitor.polls.size(); p++) begin
      if (monitor.polls[p].position <= from_position) continue;
      if (monitor.polls[p].iq != monitor.polls[p-1].iq) seen++;
      if (seen == change) return monitor.polls[p].position;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Known imbalance: the IQ estimate converges to its correction
  // ---------------------------------------------------------------------------
  // Eight windows of idle noise and packets come before the readback is checked
  task automatic iq_converge();
    ks_tb_rf_draw rf_draw = new_draw(8, 100, 500);
    int settled_position;
    set_noise(IDLE_NOISE_DB, IDLE_GAIN);
    if (!rf_draw.randomize() with {gain_error inside {[-100 : -30], [30 : 100]};
                                   phase inside {[-500 : -200], [200 : 500]};}) begin
      $fatal(1, "front-end draw did not randomize");
    end
    setup(env.new_cfg(64, 16, 2, 4, 4), rf_draw);
    for (int batch = 0; batch < 4; batch++) begin
      ks_tb_pkt_cfg list[$];
      if (batch == 3) settled_position = env.source.position;
      for (int p = 0; p < 4; p++) begin
        ks_tb_pkt_cfg pkt = loop_packet(any_modulation(), noise_db + env.rng.range(30.0, 45.0),
                                        env.rng.integer_in(1, 8));
        pkt.gap = MIN_GAP + 4 * env.rng.integer_in(0, 1024);
        list.push_back(pkt);
      end
      send_checked(list, batch == 0 ? 131072 : 16384);
    end
    check_iq_readback(settled_position, "known imbalance");
  endtask

  // ---------------------------------------------------------------------------
  // Packets during an idle settle at SETTLE 11 and D = 44
  // ---------------------------------------------------------------------------
  // A burst moves the gain, and the packet starts in the beat after the
  // release returns rf_gain to FE_GAIN. A noise burst over the clip level
  // leaves a step up (signal-loss release), a weak training burst a step down
  // (false-alarm release). In the last case the packet clips over the word
  // that the AGC froze for a long training burst, which the packet cuts off.
  task automatic settle_worst();
    ks_tb_rf_draw rf_draw = new_draw(8, 30, 200);
    string cases[4] = '{"weak packet, step up", "clipping packet, step up",
                        "clipping packet, step down", "clipping packet, frozen word"};
    int limits[4];
    set_noise(IDLE_NOISE_DB, IDLE_GAIN);
    // The settle time and delay are set after the draw, because Verilator's
    // solver refuses them as inline equalities against the delay's dist
    if (!rf_draw.randomize()) $fatal(1, "front-end draw did not randomize");
    rf_draw.settle = SETTLE_LIMIT;
    rf_draw.delay  = 4 * SETTLE_LIMIT;
    limits = '{12 * SETTLE_LIMIT + 280, 16 * SETTLE_LIMIT + 240, 16 * SETTLE_LIMIT + 240,
               16 * SETTLE_LIMIT + 248};
    setup(env.new_cfg(64, 16, 2, 4, 4), rf_draw);
    env.wait_position(env.source.position + 65536);

    foreach (cases[c]) begin
      ks_tb_channel burst = new(env.rng, env.noise_rms);
      ks_tb_channel channel = new(env.rng, env.noise_rms);
      ks_tb_packet packet;
      ks_tb_pkt_cfg pkt;
      bit left = 1'b0;
      bit ready = 1'b0;
      int waited = 0;
      int held = 0;
      int offset;

      burst.append_silence(256);
      case (c)
        0, 1:    append_noise_burst(burst, 800, 64.0);
        2:       burst.append_false_trigger(600, 10.0);
        default: burst.append_false_trigger(3000, 10.0);
      endcase
      burst.finish();
      void'(env.source.load(burst));

      // Wait for the word to leave FE_GAIN and to return, or in the last
      // case to hold away from it for 64 cycles
      while (waited < 20000 && !ready) begin
        @(negedge env.vif.clk);
        waited++;
        if (env.vif.rf_gain != fe_gain) begin
          held = left && env.vif.rf_gain == env.source.rf.word ? held + 1 : 0;
          left = 1'b1;
          if (c == 3 && held >= 64) ready = 1'b1;
        end else if (left && c < 3) begin
          ready = 1'b1;
        end
      end
      if (!ready) begin
        env.scoreboard.fail($sformatf("%s: rf_gain %0d 20000 cycles after the burst, FE_GAIN %0d",
                                      cases[c], env.vif.rf_gain, fe_gain));
        continue;
      end

      pkt = loop_packet(c == 0 ? MOD_QAM16 : MOD_QPSK, c == 0 ? noise_db + 30.0 : 72.0, 4);
      packet = env.tx.build(pkt);
      channel.append_packet(packet);
      channel.append_silence(MIN_GAP + 4096);
      channel.finish();
      env.packets = env.tx.count;
      env.programmer.write_packet(pkt);
      offset = env.source.load(channel);
      packet.air_start   += offset;
      packet.air_fp_body += offset;
      env.scoreboard.add(packet, EXPECT_OK);
      $display("[%0d] %s: sending %s at air %0d, %0d samples after the last change, to %0d",
               env.vif.cycle, cases[c], packet.describe(), packet.air_start,
               packet.air_start - env.source.rf.changes[$].first, env.source.rf.word);
      while (!env.source.stream_done()) @(posedge env.vif.clk);
      env.drain();
      check_loop_packet(packet, limits[c]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // The whole gain range with DC offset and IQ imbalance
  // ---------------------------------------------------------------------------
  // FE_GAIN is 63, the noise 33 dB under the target there. The packets need
  // every ninth word from 63 down to 0, and the last one reaches the ADC limit
  // at word 0, 129 dB over the target at FE_GAIN.
  task automatic gain_range();
    ks_tb_pkt_cfg list[$];
    set_noise(IDLE_NOISE_DB, GAIN_MAX);
    setup(env.new_cfg(64, 16, 2, 4, 4), new_draw(10, 50, 300));
    for (int word = GAIN_MAX; word >= 0; word -= 9) begin
      ks_tb_pkt_cfg pkt = loop_packet(word > 0 ? any_modulation() : MOD_QPSK,
                                      AGC_TARGET / 4.0 + GAIN_MAX - word, 3);
      list.push_back(pkt);
    end
    list.push_back(loop_packet(MOD_BPSK, CLIP_POWER_DB + GAIN_MAX, 3));
    foreach (list[p]) list[p].gap = MIN_GAP + 1024;
    send_checked(list, 65536);
    check_dc_readback("after the gain range");
  endtask

  // ---------------------------------------------------------------------------
  // A 30 dB level step between two packets at the minimum gap
  // ---------------------------------------------------------------------------
  // Weak to strong and strong to weak, at SETTLE 8 and at a drawn SETTLE.
  // Each packet's word must return to FE_GAIN within 168 samples of its last
  // sample, by the signal-loss release.
  task automatic level_step();
    for (int run = 0; run < 2; run++) begin
      ks_tb_rf_draw rf_draw = new_draw(8, 50, 300);
      ks_tb_pkt_cfg list[$];
      real weak_db = IDLE_NOISE_DB + env.rng.range(30.0, 34.0);
      set_noise(IDLE_NOISE_DB, IDLE_GAIN);
      if (run == 0) begin
        if (!rf_draw.randomize()) $fatal(1, "front-end draw did not randomize");
        rf_draw.settle = SETTLE_RESET;
        if (rf_draw.delay > 4 * SETTLE_RESET) rf_draw.delay = 4 * SETTLE_RESET;
      end
      setup(env.new_cfg(64, 16, 2, 4, 4), rf_draw);
      list.push_back(loop_packet(MOD_QAM16, weak_db, 2));
      list.push_back(loop_packet(MOD_QAM16, weak_db + 30.0, 2));
      list.push_back(loop_packet(MOD_QAM64, weak_db, 2));
      list.push_back(loop_packet(MOD_QAM16, weak_db + 30.0, 2));
      send_checked(list, 16384, 4096, RELEASE_LIMIT);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Idle listening with the loops running
  // ---------------------------------------------------------------------------
  // The noise is 3.8 dB under the wake level and the DC offset small, and the
  // AGC must never leave listen
  task automatic idle();
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg none[$];
    expect_e outcomes[$];
    ks_tb_rf_draw rf_draw = new_draw(8, 50, 300);
    string what = "idle";
    longint unsigned first_cycle;
    int alarms;
    int words[$];
    int start;

    set_noise(IDLE_NOISE_DB, IDLE_GAIN);
    setup(env.new_cfg(64, 16, 2, 4, 4), rf_draw);
    env.programmer.read_counter(COUNT_FALSE_ALARMS, alarms);
    first_cycle = env.vif.cycle;
    start = env.source.position;
    env.send(none, outcomes, 0, 400000, sent);
    env.drain(2000);
    if (env.scoreboard.records != 0) begin
      env.scoreboard.fail($sformatf("%s: %0d records from noise", what, env.scoreboard.records));
    end
    env.expect_counter(COUNT_PACKETS, 0, 0, "CNT_PACKETS");
    env.expect_counter(COUNT_FALSE_ALARMS, alarms, alarms, "CNT_FALSE_ALARMS");
    foreach (env.source.gain_cycle[g]) begin
      if (env.source.gain_cycle[g] > first_cycle && env.source.gain_value[g] != fe_gain) begin
        $display("[%0d] %s: rf_gain first left FE_GAIN at cycle %0d, to %0d", env.vif.cycle,
                 what, env.source.gain_cycle[g], env.source.gain_value[g]);
        break;
      end
    end
    env.source.gains_between(first_cycle + 20000, env.vif.cycle, words);
    $display("[%0d] %s: rf_gain took %p in the last %0d cycles", env.vif.cycle, what, words,
             env.vif.cycle - first_cycle - 20000);
    if (words.size() != 1 || words[0] != fe_gain) begin
      env.scoreboard.fail($sformatf("%s: rf_gain took %p, expected %0d throughout", what, words,
                                    fe_gain));
    end
    check_listening(what);
    check_dc_readback(what);
    check_iq_readback(start + 200000, what);
  endtask

  // ---------------------------------------------------------------------------
  // Idle at the listening word, then an offset over the wake level
  // ---------------------------------------------------------------------------
  // Highest word whose mean noise lies LISTEN_MARGIN_DB or more under
  // ENERGY_THRESH, for noise of power_db at word
  function int listening_word(real power_db, int word);
    real wake_db = db10(real'(env.programmer.sync_energy[15:0]));
    for (int g = GAIN_MAX; g > 0; g--) begin
      if (power_db + (g - word) <= wake_db - LISTEN_MARGIN_DB) return g;
    end
    return 0;
  endfunction

  // Air position of the last read before the DC readback shows a residual
  // offset power under an eighth of the noise power. Each rail of the
  // applied offset can lie half an LSB from the estimate, so half an LSB is
  // added to each residual.
  function int offset_removed(real noise_power, int from_position);
    for (int p = 1; p < monitor.polls.size(); p++) begin
      real residual_i;
      real residual_q;
      if (monitor.polls[p-1].position < from_position) continue;
      residual_i = abs_real(ks_tb_loop_monitor::signed12(monitor.polls[p].dc[11:0])
                            - env.source.rf.dc_i) + 0.5;
      residual_q = abs_real(ks_tb_loop_monitor::signed12(monitor.polls[p].dc[27:16])
                            - env.source.rf.dc_q) + 0.5;
      if (residual_i ** 2 + residual_q ** 2 <= noise_power / 8.0) begin
        return monitor.polls[p-1].position;
      end
    end
    return -1;
  endfunction

  // rf_gain at FE_GAIN from a cycle on
  function void check_gain_held(longint unsigned first_cycle, string what);
    foreach (env.source.gain_cycle[g]) begin
      if (env.source.gain_cycle[g] > first_cycle && env.source.gain_value[g] != fe_gain) begin
        env.scoreboard.fail($sformatf("%s: rf_gain left FE_GAIN %0d for %0d at cycle %0d", what,
                                      fe_gain, env.source.gain_value[g],
                                      env.source.gain_cycle[g]));
        break;
      end
    end
    show_share(first_cycle, what);
  endfunction

  task automatic idle_wake();
    ks_tb_packet sent[$];
    ks_tb_pkt_cfg none[$];
    expect_e outcomes[$];
    ks_tb_rf_draw rf_draw;
    string what;
    longint unsigned first_cycle;
    int word = listening_word(IDLE_NOISE_DB, IDLE_GAIN);
    int alarms;
    int allowed;
    int start;
    int removed;
    int search_window = env.programmer.sync_search[11:0];
    bit done;

    // Noise alone at the listening word
    what = "idle at the listening word";
    rf_draw = new_draw(8, 50, 300);
    set_noise(IDLE_NOISE_DB + (word - IDLE_GAIN), word);
    setup(env.new_cfg(64, 16, 2, 4, 4), rf_draw);
    $display("[%0d] %s: FE_GAIN %0d, noise %0.2f dB under the wake level", env.vif.cycle, what,
             fe_gain, db10(real'(env.programmer.sync_energy[15:0])) - noise_db);
    env.programmer.read_counter(COUNT_FALSE_ALARMS, alarms);
    first_cycle = env.vif.cycle;
    start = env.source.position;
    env.send(none, outcomes, 0, 400000, sent);
    env.drain(2000);
    if (env.scoreboard.records != 0) begin
      env.scoreboard.fail($sformatf("%s: %0d records from noise", what, env.scoreboard.records));
    end
    env.expect_counter(COUNT_PACKETS, 0, 0, "CNT_PACKETS");
    env.expect_counter(COUNT_FALSE_ALARMS, alarms, alarms, "CNT_FALSE_ALARMS");
    check_gain_held(first_cycle, what);
    check_listening(what);
    check_dc_readback(what);
    check_iq_readback(start + 200000, what);

    // Offset of 40/-40 LSB over the wake level, loops enabled while receiving
    what = "idle with a DC offset over the wake level";
    rf_draw = new_draw(40, 50, 300);
    if (!rf_draw.randomize() with {dc_i == 40; dc_q == -40;}) begin
      $fatal(1, "front-end draw did not randomize");
    end
    set_noise(IDLE_NOISE_DB + (word - IDLE_GAIN), word);
    env.apb.write(REG_FE_LOOP, 0);
    setup(env.new_cfg(64, 16, 2, 4, 4), rf_draw);
    env.programmer.read_counter(COUNT_FALSE_ALARMS, alarms);
    first_cycle = env.vif.cycle;
    start = env.source.position;
    removed = -1;
    allowed = -1;
    done = 1'b0;
    fork
      begin
        env.send(none, outcomes, 0, 400000, sent);
        done = 1'b1;
      end

      // False alarms located in time
      begin
        int count = alarms;
        while (!done) begin
          int value;
          repeat (4 * POLL_CYCLES) @(posedge env.vif.clk);
          env.programmer.read_counter(COUNT_FALSE_ALARMS, value);
          if (value != count) begin
            $display("[%0d] %s: %0d false alarms by air %0d, %0d samples after FE_LOOP",
                     env.vif.cycle, what, value - alarms, env.source.position,
                     env.source.position - start);
            count = value;
          end
        end
      end

      // A search that began before the removal can end in a false alarm up
      // to a search window later, so the counter is taken there
      begin
        int seen = monitor.polls.size();
        while (!done && removed < 0) begin
          @(posedge env.vif.clk);
          if (monitor.polls.size() != seen) begin
            seen = monitor.polls.size();
            removed = offset_removed(10.0 ** (noise_db / 10.0), start);
          end
        end
        if (removed >= 0) begin
          env.wait_position(removed + search_window);
          env.programmer.read_counter(COUNT_FALSE_ALARMS, allowed);
          $display("[%0d] %s: offset removed by air %0d, %0d samples after FE_LOOP, %0d false alarms by air %0d",
                   env.vif.cycle, what, removed, removed - start, allowed - alarms,
                   removed + search_window);
        end
      end
    join
    env.drain(2000);
    if (env.scoreboard.records != 0) begin
      env.scoreboard.fail($sformatf("%s: %0d records from noise", what, env.scoreboard.records));
    end
    env.expect_counter(COUNT_PACKETS, 0, 0, "CNT_PACKETS");
    if (allowed < 0) begin
      env.scoreboard.fail($sformatf("%s: FE_DC_EST never showed the offset path ended", what));
    end else begin
      env.expect_counter(COUNT_FALSE_ALARMS, allowed, allowed, "CNT_FALSE_ALARMS");
    end
    check_gain_held(first_cycle, what);
    check_listening(what);
    check_dc_readback(what);
    check_iq_readback(start + 200000, what);
  endtask

  // ---------------------------------------------------------------------------
  // Reset during AGC convergence
  // ---------------------------------------------------------------------------
  // The reset comes one beat after the AGC's first step on a clipping
  // packet. The first APB access after reset reads FE_AGC_EST.
  task automatic reset_converging();
    ks_tb_static_cfg cfg = env.new_cfg(64, 16, 2, 4, 4);
    ks_tb_pkt_cfg list[$];
    ks_tb_packet sent[$];
    bit [31:0] value;

    set_noise(IDLE_NOISE_DB, IDLE_GAIN);
    setup(cfg, new_draw(8, 50, 300));
    list.push_back(loop_packet(MOD_QPSK, 75.0, 8));
    fork
      env.send(list, '{EXPECT_NONE}, 20000, 4096, sent);
      begin
        wait (env.batch.size() == 1);
        env.wait_position(env.batch[0].air_start);
        while (env.vif.rf_gain == fe_gain) @(negedge env.vif.clk);
        $display("[%0d] AGC stepped to %0d, reset", env.vif.cycle, env.vif.rf_gain);
        @(negedge env.vif.clk);
        monitor.stop();
        reset_with_read(20);
      end
    join

    // Reset values of the loop registers
    check_register(REG_FE_LOOP, 32'h0, "FE_LOOP");
    check_register(REG_FE_GAIN, 32'h0, "FE_GAIN");
    check_register(REG_FE_DC_EST, 32'h0, "FE_DC_EST");
    check_register(REG_FE_IQ_EST, 32'h0000_4000, "FE_IQ_EST");
    check_register(REG_FE_AGC_SETTLE, SETTLE_RESET, "FE_AGC_SETTLE");

    // Program again and receive
    list.delete();
    set_noise(IDLE_NOISE_DB, IDLE_GAIN);
    setup(cfg, new_draw(8, 50, 300));
    list.push_back(loop_packet(MOD_QAM16, 75.0, 4));
    list.push_back(loop_packet(MOD_QPSK, IDLE_NOISE_DB + 32.0, 4));
    send_checked(list, 16384);
  endtask

  task automatic check_register(int address, bit [31:0] expected, string name);
    bit [31:0] value;
    env.apb.read(address, value);
    if (value != expected) begin
      env.scoreboard.fail($sformatf("%s reads 0x%08h after reset, expected 0x%08h", name, value,
                                    expected));
    end
  endtask

  // As env.reset with an early access, but the first access reads
  // FE_AGC_EST, and rf_gain is checked at FE_GAIN's reset value throughout
  task automatic reset_with_read(int cycles);
    @(negedge env.vif.clk);
    env.vif.rst_n = 1'b0;
    env.scoreboard.reset_epoch();
    env.enabled = 1'b0;
    fe_gain = 0;
    repeat (cycles) begin
      @(negedge env.vif.clk);
      if (env.vif.rf_gain !== '0) begin
        env.scoreboard.fail($sformatf("rf_gain %0d in reset, expected 0", env.vif.rf_gain));
      end
    end
    env.vif.rst_n = 1'b1;
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      if (edge_count == 3) begin
        fork
          early_read();
        join_none
      end
      @(negedge env.vif.clk);
      if (env.vif.s_axis_tready !== (edge_count == 3)) begin
        env.scoreboard.fail($sformatf("s_axis_tready %b after rising edge %0d of reset returned",
                                      env.vif.s_axis_tready, edge_count));
      end
      if (env.vif.rf_gain !== '0) begin
        env.scoreboard.fail($sformatf("rf_gain %0d after reset, expected 0", env.vif.rf_gain));
      end
    end
    env.watchdog.progress("reset released");
    repeat (4) @(posedge env.vif.clk);
  endtask

  task automatic early_read();
    bit [31:0] value;
    longint unsigned third_edge = env.vif.cycle + 1;
    env.apb.read(REG_FE_AGC_EST, value);
    $display("[%0d] first access after reset: FE_AGC_EST 0x%08h", env.vif.cycle, value);
    if (value != 32'h0) begin
      env.scoreboard.fail($sformatf("FE_AGC_EST reads 0x%08h in the first access after reset",
                                    value));
    end
    if (env.apb.completed != third_edge + 2) begin
      env.scoreboard.fail($sformatf("first access after reset completed %0d edges after the third",
                                    env.apb.completed - third_edge));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy with the loops enabled
  // ---------------------------------------------------------------------------
  // The accuracy packets at 30 dB over an idle noise 3.8 dB under the wake
  // level, a drawn DC offset of up to 8 LSB and IQ imbalance of up to 0.5 dB
  // and 3 degrees, and 131,072 samples of idle for the IQ estimate first
  task automatic accuracy_loops(int count);
    int start;
    set_noise(IDLE_NOISE_DB, IDLE_GAIN);
    setup(env.new_cfg(512, 64, 8, 16, 16), new_draw(8, 50, 300));
    env.wait_position(env.source.position + 131072);
    start = env.source.position;
    accuracy(count);
    check_iq_readback(start, "accuracy run");
  endtask

endclass
