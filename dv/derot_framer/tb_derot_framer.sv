// =============================================================================
// tb_derot_framer.sv
// Derotator and framer testbench against a window model
// =============================================================================
module tb_derot_framer;
  import ks_pkg::*;
  import tb_ofdm_pkg::*;

  // The detection deadline and the sequencer's start delay that the delay
  // line is sized for. The synchronizer's timing stream runs SYNC_REF_LEN - 64
  // samples behind its detection, which moves the deadline and the longest
  // start delay K by as much.
  localparam int SYNC_DEADLINE = 192 + (SYNC_REF_LEN - 64);
  localparam int START_CYCLES = 2;
  localparam int START_DELAY_MAX = 63 + (SYNC_REF_LEN - 64) / 4;
  localparam int MARGIN = 12;
  localparam real TOLERANCE = 2.0;
  localparam real NOISE_RMS = 40.0;
  localparam int WATCHDOG_CYCLES = 100000;
  // The synchronizer's correlators run from at least 650 samples before the
  // first window start of a packet it detects. The bench opens them only
  // 16 samples before it, and for random wake bursts in between.
  localparam int WAKE_LEAD = 16;
  localparam int WAKE_AFTER_START = 4;

  logic                     clk;
  logic                     clk_core;
  logic                     core_enable;
  logic                     rst_n;
  static_set_t              static_set;
  logic                     in_valid;
  fe_beat_t                 in_beat;
  logic                     start;
  logic        [ CTX_W-1:0] start_ctx;
  sync_det_t                start_det;
  logic                     start_two_fp;
  logic                     stop;
  logic                     nsym_valid;
  logic        [NSYM_W-1:0] nsym;
  logic                     framing;
  logic                     out_valid;
  frame_beat_t              out_beat;
  logic                     corr_active;
  logic                     open_framing;
  logic                     open_out_valid;
  frame_beat_t              open_out_beat;
  int                       mismatches;
  longint                   closed_cycles;
  int                       wake_left;
  longint                   wake_cycle;

  ks_clock_gate u_gate (
    .clk_i (clk),
    .en_i  (core_enable),
    .test_i(1'b0),
    .clk_o (clk_core)
  );

  ks_derot_framer #(
    .CFG(CFG_NOBUF)
  ) u_dut (
    .clk         (clk),
    .clk_core    (clk_core),
    .rst_n       (rst_n),
    .test_mode   (1'b0),
    .corr_active (corr_active),
    .static_set  (static_set),
    .in_valid    (in_valid),
    .in_beat     (in_beat),
    .start       (start),
    .start_ctx   (start_ctx),
    .start_det   (start_det),
    .start_two_fp(start_two_fp),
    .stop        (stop),
    .nsym_valid  (nsym_valid),
    .nsym        (nsym),
    .framing     (framing),
    .out_valid   (out_valid),
    .out_beat    (out_beat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Input record
  // ---------------------------------------------------------------------------
  int     sample_i[longint];
  int     sample_q[longint];
  longint stamp;
  int     errors;

  // ---------------------------------------------------------------------------
  // Window model
  // ---------------------------------------------------------------------------
  // One entry per window that must come out, in order
  typedef struct {
    longint    first;
    longint    offset;
    longint    cfo;
    int        n;
    sym_desc_t desc;
    bit        content;
  } window_t;

  window_t expected     [$];
  int      windows_seen;
  int      beats_seen;
  real     worst_error;
  int      saturated;

  function automatic sym_desc_t describe(int ctx, bit two_fp, int k, int backoff);
    sym_desc_t d;
    d.ctx     = CTX_W'(ctx);
    d.backoff = BACKOFF_W'(backoff);
    if (k == 0 || (two_fp && k == 1)) begin
      d.kind  = SYM_FULL_PILOT;
      d.index = NSYM_W'(k);
    end else if (k == (two_fp ? 2 : 1)) begin
      d.kind  = SYM_HEADER;
      d.index = '0;
    end else begin
      d.kind  = SYM_DATA;
      d.index = NSYM_W'(k - (two_fp ? 2 : 1));
    end
    return d;
  endfunction

  // Derotated sample n of window k: x[W_k + n] exp(-j 2 pi F (k (N + C) + n) / 2^32)
  function automatic void derotate(window_t w, int n, output real re, output real im,
                                   output bit clipped);
    longint turns;
    real    angle;
    real    x;
    real    y;
    turns   = (w.cfo * (w.offset + n)) & 64'hffff_ffff;
    angle   = -2.0 * PI * real'(turns) / 4294967296.0;
    x       = real'(sample_i[w.first+n]);
    y       = real'(sample_q[w.first+n]);
    re      = x * $cos(angle) - y * $sin(angle);
    im      = x * $sin(angle) + y * $cos(angle);
    clipped = 1'b0;
    if (re > 8191.0) begin
      re      = 8191.0;
      clipped = 1'b1;
    end
    if (re < -8192.0) begin
      re      = -8192.0;
      clipped = 1'b1;
    end
    if (im > 8191.0) begin
      im      = 8191.0;
      clipped = 1'b1;
    end
    if (im < -8192.0) begin
      im      = -8192.0;
      clipped = 1'b1;
    end
  endfunction

  window_t current;
  int      beat_index;
  bit      in_window;

  always @(posedge clk) begin
    real re;
    real im;
    real error;
    bit  clipped;
    if (rst_n && out_valid) begin
      if (out_beat.sop) begin
        if (in_window) begin
          $error("framer: sop inside a window");
          errors++;
        end
        if (expected.size() == 0) begin
          $error("framer: window %s %0d with none expected", out_beat.desc.kind.name(),
                 out_beat.desc.index);
          errors++;
          current.n = 1 << static_set.log2n;
        end else begin
          current = expected.pop_front();
          if (out_beat.desc !== current.desc) begin
            $error("framer: descriptor ctx %0d %s %0d b %0d, want ctx %0d %s %0d b %0d",
                   out_beat.desc.ctx, out_beat.desc.kind.name(), out_beat.desc.index,
                   out_beat.desc.backoff, current.desc.ctx, current.desc.kind.name(),
                   current.desc.index, current.desc.backoff);
            errors++;
          end
        end
        in_window  = 1'b1;
        beat_index = 0;
        windows_seen++;
      end
      if (!in_window) begin
        $error("framer: beat outside a window");
        errors++;
      end else begin
        if (out_beat.desc !== current.desc) begin
          $error("framer: descriptor changed inside a window");
          errors++;
        end
        for (int l = 0; l < LANES && current.content; l++) begin
          derotate(current, 4 * beat_index + l, re, im, clipped);
          error = re - real'(out_beat.lane[l].i);
          if (error < 0.0) error = -error;
          if (im - real'(out_beat.lane[l].q) > error) error = im - real'(out_beat.lane[l].q);
          if (real'(out_beat.lane[l].q) - im > error) error = real'(out_beat.lane[l].q) - im;
          if (error > worst_error) worst_error = error;
          if (clipped) saturated++;
          if (error > TOLERANCE) begin
            $error("framer: %s %0d sample %0d gave (%0d, %0d), want (%.1f, %.1f)",
                   current.desc.kind.name(), current.desc.index, 4 * beat_index + l,
                   out_beat.lane[l].i, out_beat.lane[l].q, re, im);
            errors++;
          end
        end
        if (out_beat.eop != (4 * (beat_index + 1) == current.n)) begin
          $error("framer: eop on beat %0d of a %0d-sample window", beat_index, current.n);
          errors++;
        end
        if (!framing) begin
          $error("framer: beat while framing is low");
          errors++;
        end
        beat_index++;
        beats_seen++;
        if (out_beat.eop) in_window = 1'b0;
      end
    end
  end

  // Replays of the delay line, one per start inside a window
  localparam int REPLAYS = 9;

  int     replays;
  longint last_replay;

  always @(posedge clk) begin
    if (rst_n && longint'(u_dut.replay) > last_replay) replays++;
    last_replay = rst_n ? longint'(u_dut.replay) : 0;
  end

  // First windows that met a window being sent and could not be replayed
  localparam int DROPPED_FIRSTS = 2;

  int dropped_firsts;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_ctrl.first_window && u_dut.u_ctrl.emitting_q
        && !u_dut.u_ctrl.replay_start) begin
      dropped_firsts++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  typedef enum {
    CMD_START,
    CMD_STOP,
    CMD_NSYM
  } command_e;

  typedef struct {
    longint   at;
    command_e kind;
    int       ctx;
    longint   first_body;
    longint   cfo;
    bit       two_fp;
    int       count;
  } command_t;

  command_t commands    [$];
  bit       gate_starts;
  int       since_start;

  // Complex Gaussian samples of the given RMS, or full-scale corners
  function automatic void next_sample(longint at, real rms, bit corners);
    if (corners) begin
      sample_i[at] = $urandom_range(1) ? 8191 : -8192;
      sample_q[at] = $urandom_range(1) ? 8191 : -8192;
    end else begin
      sample_i[at] = int'(rms * gaussian());
      sample_q[at] = int'(rms * gaussian());
    end
  endfunction

  // One beat, with any command due at its stamp
  task automatic drive_beat(bit corners, real rms);
    bit wake;
    @(negedge clk);
    start      = 1'b0;
    stop       = 1'b0;
    nsym_valid = 1'b0;
    wake       = wake_left > 0 || since_start < WAKE_AFTER_START;
    foreach (commands[k]) begin
      if (commands[k].kind == CMD_START
          && stamp + LANES > commands[k].first_body - longint'(static_set.backoff) - WAKE_LEAD) begin
        wake = 1'b1;
      end
    end
    corr_active = wake;
    since_start++;
    while (commands.size() != 0 && commands[0].at <= stamp) begin
      command_t c;
      c = commands.pop_front();
      case (c.kind)
        CMD_START: begin
          start           = 1'b1;
          start_ctx       = CTX_W'(c.ctx);
          start_det.start = TIME_W'(c.first_body);
          start_det.cfo   = PHASE_W'(c.cfo);
          start_two_fp    = c.two_fp;
          since_start     = 0;
          if (gate_starts) core_enable = 1'b0;
        end
        CMD_STOP: stop = 1'b1;
        default: begin
          nsym_valid = 1'b1;
          nsym       = NSYM_W'(c.count);
        end
      endcase
    end
    for (int l = 0; l < LANES; l++) begin
      if (!sample_i.exists(stamp + l)) next_sample(stamp + l, rms, corners);
      in_beat.lane[l].i = SAMPLE_W'(sample_i[stamp+l]);
      in_beat.lane[l].q = SAMPLE_W'(sample_q[stamp+l]);
    end
    in_beat.time_stamp = TIME_W'(stamp);
    in_valid           = 1'b1;
    stamp += LANES;
  endtask

  task automatic run(int beats, bit corners = 1'b0, real rms = 1000.0, bit gaps = 1'b0);
    repeat (beats) begin
      drive_beat(corners, rms);
      if (gaps && $urandom_range(11) == 0) begin
        @(negedge clk);
        in_valid    = 1'b0;
        corr_active = wake_left > 0;
        start       = 1'b0;
        stop        = 1'b0;
        nsym_valid  = 1'b0;
      end
    end
  endtask

  // Fill the record with a packet stream so the windows carry real symbols
  task automatic load_packet(longint at, int n, int prefix, bit two_fp, real cfo_hz,
                             output longint fp_body);
    stream_model stream;
    packet_model packet;
    int          delays [] = '{0, 2, 5};
    real         gains  [] = '{1.0, 0.5, 0.3};
    stream = new(NOISE_RMS);
    packet = new(n, prefix, two_fp, 6);
    packet.build();
    stream.place(packet, 28.0, cfo_hz, delays, gains);
    stream.silence(64);
    stream.digitize();
    foreach (stream.adc_i[i]) begin
      sample_i[at+i] = stream.adc_i[i];
      sample_q[at+i] = stream.adc_q[i];
    end
    fp_body = at + stream.placed[0].fp_body;
  endtask

  // Expected windows of one packet: windows 0 to last, with the ones listed
  // as suppressed left out
  task automatic expect_packet(int ctx, longint first_body, int backoff, longint cfo, bit two_fp,
                               int last, int skip_until = -1);
    int n;
    int period;
    n      = 1 << static_set.log2n;
    period = n + (static_set.cp_quarter ? n / 4 : n / 8);
    for (int k = 0; k <= last; k++) begin
      window_t w;
      if (k <= skip_until) continue;
      w.first   = first_body - backoff + longint'(k) * period;
      w.offset  = longint'(k) * period;
      w.cfo     = cfo;
      w.n       = n;
      w.desc    = describe(ctx, two_fp, k, backoff);
      w.content = 1'b1;
      expected.push_back(w);
    end
  endtask

  task automatic set_symbol(int n, int prefix, int backoff);
    static_set.log2n      = 4'($clog2(n));
    static_set.cp_quarter = prefix == n / 4;
    static_set.backoff    = BACKOFF_W'(backoff);
  endtask

  // Read-back delay of the line in samples: the deadline, one beat for the
  // beat that passes it, the start delay and the back-off rounded up to a
  // beat, at most START_DELAY_MAX beats
  function automatic int line_delay();
    int samples;
    samples = SYNC_DEADLINE + 4 * (START_CYCLES + 1) + 4 * ((int'(static_set.backoff) + 3) / 4);
    return samples > 4 * START_DELAY_MAX ? 4 * START_DELAY_MAX : samples;
  endfunction

  // Input stamp at which a request is taken with the delayed stream at the
  // given sample, the read-back delay plus the realignment beat
  function automatic longint taken_at(longint sample);
    return sample + line_delay() + 8;
  endfunction

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((framing || commands.size() != 0 || expected.size() != 0) && guard < 20000) begin
      run(1);
      guard++;
    end
    if (guard >= 20000) begin
      $error("framer: still framing after the last window");
      errors++;
    end
    run(8);
    if (framing || expected.size() != 0) begin
      $error("framer: %0d windows missing", expected.size());
      errors++;
      expected.delete();
    end
  endtask

  function automatic command_t start_command(longint at, int ctx, longint first_body, longint cfo,
                                             bit two_fp);
    command_t c;
    c.at         = at;
    c.kind       = CMD_START;
    c.ctx        = ctx;
    c.first_body = first_body;
    c.cfo        = cfo;
    c.two_fp     = two_fp;
    return c;
  endfunction

  function automatic command_t simple_command(longint at, command_e kind, int count = 0);
    command_t c;
    c.at    = at;
    c.kind  = kind;
    c.count = count;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  function automatic longint window_start(longint first_body, int backoff, int k);
    int n;
    n = 1 << static_set.log2n;
    return first_body - backoff + longint'(k) * (n + (static_set.cp_quarter ? n / 4 : n / 8));
  endfunction

  task automatic run_cases();
    int     deadline_backoffs[] = '{0, 1, 8, 13, 45, 48};
    int     late_offsets[] = '{56, 61};
    longint latest;
    longint body;
    longint body_b;
    longint cfo;
    longint first;
    longint closed_before;
    int     gate_left;

    // Starts at the latest the synchronizer and sequencer allow, in the beat
    // that passes det.start + SYNC_DEADLINE and two cycles later, with the
    // first window on the last lane, at back-offs that round up and up to 48,
    // where the delay reaches START_DELAY_MAX beats
    foreach (deadline_backoffs[i]) begin
      set_symbol(128, 16, deadline_backoffs[i]);
      load_packet(stamp + 600, 128, 16, 1'b0, 2.2e6, body);
      while ((body - deadline_backoffs[i]) % 4 != 3) body++;
      cfo = cfo_word(2.2e6);
      latest = body + SYNC_DEADLINE + 3 + 4 * START_CYCLES;
      commands.push_back(start_command(latest - latest % 4, i % 2, body, cfo, 1'b0));
      commands.push_back(simple_command(
                         taken_at(window_start(body, deadline_backoffs[i], 1) + 20), CMD_NSYM, 1));
      expect_packet(i % 2, body, deadline_backoffs[i], cfo, 1'b0, 2);
      wait_idle();
    end

    // Header-time count: full pilot, header and data 1 to 3
    set_symbol(64, 16, 4);
    load_packet(stamp + 600, 64, 16, 1'b0, 3.84e6, body);
    cfo = cfo_word(3.84e6);
    commands.push_back(start_command(body - 4 - 100, 0, body, cfo, 1'b0));
    commands.push_back(simple_command(taken_at(window_start(body, 4, 1) + 30), CMD_NSYM, 3));
    expect_packet(0, body, 4, cfo, 1'b0, 4);
    wait_idle();

    // Late count: data 3 has started when a count of 2 arrives
    set_symbol(128, 16, 0);
    load_packet(stamp + 700, 128, 16, 1'b1, -4.2e6, body);
    while ((body - 0) % 4 != 1) body++;
    cfo = cfo_word(-4.2e6);
    commands.push_back(start_command(body - 120, 1, body, cfo, 1'b1));
    commands.push_back(simple_command(taken_at(window_start(body, 0, 5) + 40), CMD_NSYM, 2));
    expect_packet(1, body, 0, cfo, 1'b1, 5);
    wait_idle();

    // Stop inside data 3
    set_symbol(256, 64, 10);
    load_packet(stamp + 800, 256, 64, 1'b0, 1.1e6, body);
    while ((body - 10) % 4 != 2) body++;
    cfo = cfo_word(1.1e6);
    commands.push_back(start_command(body - 10 - 60, 0, body, cfo, 1'b0));
    commands.push_back(simple_command(taken_at(window_start(body, 10, 4) + 100), CMD_STOP));
    expect_packet(0, body, 10, cfo, 1'b0, 4);
    wait_idle();

    // Stop in the prefix after the header
    set_symbol(512, 64, 7);
    load_packet(stamp + 900, 512, 64, 1'b0, -0.7e6, body);
    while ((body - 7) % 4 != 3) body++;
    cfo = cfo_word(-0.7e6);
    commands.push_back(start_command(body - 7 - 20, 1, body, cfo, 1'b0));
    commands.push_back(simple_command(taken_at(window_start(body, 7, 1) + 512 + 30), CMD_STOP));
    expect_packet(1, body, 7, cfo, 1'b0, 1);
    wait_idle();

    // Back-to-back packets, each start taken with the core clock gated
    set_symbol(64, 8, 2);
    gate_starts = 1'b1;
    for (int p = 0; p < 3; p++) begin
      load_packet(stamp + 500, 64, 8, p == 1, -2.0e6 + 1.9e6 * p, body);
      cfo = cfo_word(-2.0e6 + 1.9e6 * p);
      commands.push_back(start_command(body - 2 - 150, p % 2, body, cfo, p == 1));
      commands.push_back(simple_command(taken_at(window_start(body, 2, 1) + 20), CMD_NSYM, 1 + p));
      expect_packet(p % 2, body, 2, cfo, p == 1, (p == 1 ? 2 : 1) + 1 + p);
      gate_left = 0;
      while (commands.size() != 0 || framing || expected.size() != 0) begin
        run(1);
        if (!core_enable) begin
          gate_left++;
          if (gate_left == 3) begin
            core_enable = 1'b1;
            gate_left   = 0;
          end
        end
      end
      run(8);
    end
    gate_starts = 1'b0;
    core_enable = 1'b1;

    // A start while framing, with the new first window inside the window that
    // is being sent. The old window is sent in full, its samples after the new
    // start are not checked, and the new packet opens with its first full pilot
    // from the replayed stream.
    set_symbol(128, 32, 5);
    load_packet(stamp + 600, 128, 32, 1'b0, 2.4e6, body);
    cfo = cfo_word(2.4e6);
    commands.push_back(start_command(body - 5 - 100, 0, body, cfo, 1'b0));
    first  = window_start(body, 5, 3);
    body_b = first + 60 + 5 + 1;
    load_packet(body_b - 5 - 32 - 128 - 1024 + 32, 128, 32, 1'b1, -1.3e6, body_b);
    body_b = first + 60 + 5 + 1;
    commands.push_back(start_command(taken_at(first + 20), 1, body_b, cfo_word(-1.3e6), 1'b1));
    commands.push_back(simple_command(taken_at(window_start(body_b, 5, 2) + 40), CMD_NSYM, 1));
    expect_packet(0, body, 5, cfo, 1'b0, 3);
    expected[$].content = 1'b0;
    expect_packet(1, body_b, 5, cfo_word(-1.3e6), 1'b1, 3);
    wait_idle();

    // The same at N = 512, with the new first window 16 samples into an old
    // window, so that almost the whole window is replayed
    set_symbol(512, 64, 2);
    load_packet(stamp + 600, 512, 64, 1'b0, -0.9e6, body);
    cfo = cfo_word(-0.9e6);
    commands.push_back(start_command(body - 2 - 100, 0, body, cfo, 1'b0));
    first  = window_start(body, 2, 2);
    body_b = first + 16 + 2;
    load_packet(body_b - 2 - 64 - 512 - 1024 + 64, 512, 64, 1'b0, 1.6e6, body_b);
    body_b = first + 16 + 2;
    commands.push_back(start_command(taken_at(first + 4), 1, body_b, cfo_word(1.6e6), 1'b0));
    commands.push_back(simple_command(taken_at(window_start(body_b, 2, 1) + 40), CMD_NSYM, 2));
    expect_packet(0, body, 2, cfo, 1'b0, 2);
    expected[$].content = 1'b0;
    expect_packet(1, body_b, 2, cfo_word(1.6e6), 1'b0, 3);
    wait_idle();

    // A second start inside a window at N = 512 before the framer is idle. The
    // first replay of 126 beats stays in force, so the second start needs 252
    // and cannot be replayed. Its first window is dropped with its descriptor,
    // and the packet opens with its second full pilot or its header.
    for (int two_fp = 0; two_fp < 2; two_fp++) begin
      longint body_c;
      int     header_k;
      set_symbol(512, 64, 2);
      load_packet(stamp + 600, 512, 64, 1'b0, 0.8e6, body);
      while ((body - 2) % 4 != 0) body++;
      cfo = cfo_word(0.8e6);
      commands.push_back(start_command(body - 2 - 100, 0, body, cfo, 1'b0));
      first  = window_start(body, 2, 2);
      body_b = first + 16 + 2;
      commands.push_back(start_command(taken_at(first + 4), 1, body_b, cfo_word(-1.2e6), 1'b0));
      first    = window_start(body_b, 2, 1);
      body_c   = first + 16 + 2;
      header_k = two_fp ? 2 : 1;
      commands.push_back(start_command(
                         taken_at(first + 4) + 4 * 126, 0, body_c, cfo_word(2.1e6), two_fp));
      commands.push_back(simple_command(
                         taken_at(window_start(body_c, 2, header_k) + 40) + 4 * 126, CMD_NSYM, 1));
      expect_packet(0, body, 2, cfo, 1'b0, 2);
      expected[$].content = 1'b0;
      expect_packet(1, body_b, 2, cfo_word(-1.2e6), 1'b0, 1);
      expected[$].content = 1'b0;
      expect_packet(0, body_c, 2, cfo_word(2.1e6), two_fp, header_k + 1, 0);
      wait_idle();
      if (u_dut.replay != '0) begin
        $error("framer: replay of %0d beats left after framing ended", u_dut.replay);
        errors++;
      end
    end

    // Two starts in a row at N = 64, each inside a window of the packet before.
    // The first replays 13 beats, so the second is taken 52 samples later in
    // input stamps, and the count follows both replays of 22 beats.
    set_symbol(64, 8, 0);
    load_packet(stamp + 600, 64, 8, 1'b0, 0.5e6, body);
    cfo = cfo_word(0.5e6);
    commands.push_back(start_command(body - 100, 0, body, cfo, 1'b0));
    first  = window_start(body, 0, 3);
    body_b = first + 20;
    commands.push_back(start_command(taken_at(first + 4), 1, body_b, cfo_word(-0.5e6), 1'b0));
    latest = window_start(body_b, 0, 2) + 36;
    commands.push_back(start_command(taken_at(latest - 16) + 52, 0, latest, cfo_word(1.0e6), 1'b0));
    commands.push_back(simple_command(taken_at(window_start(latest, 0, 1) + 10) + 88, CMD_NSYM, 1));
    expect_packet(0, body, 0, cfo, 1'b0, 3);
    expected[$].content = 1'b0;
    expect_packet(1, body_b, 0, cfo_word(-0.5e6), 1'b0, 2);
    expected[$].content = 1'b0;
    expect_packet(0, latest, 0, cfo_word(1.0e6), 1'b0, 2);
    wait_idle();
    if (u_dut.replay != '0) begin
      $error("framer: replay of %0d beats left after framing ended", u_dut.replay);
      errors++;
    end

    // A start while framing that lands in a prefix
    set_symbol(64, 16, 3);
    load_packet(stamp + 600, 64, 16, 1'b0, 0.3e6, body);
    cfo = cfo_word(0.3e6);
    commands.push_back(start_command(body - 3 - 100, 0, body, cfo, 1'b0));
    first  = window_start(body, 3, 2) + 64 + 6;
    body_b = first + 200;
    commands.push_back(start_command(taken_at(first), 1, body_b, cfo_word(-0.3e6), 1'b0));
    commands.push_back(simple_command(taken_at(window_start(body_b, 3, 1) + 10), CMD_NSYM, 2));
    expect_packet(0, body, 3, cfo, 1'b0, 2);
    expect_packet(1, body_b, 3, cfo_word(-0.3e6), 1'b0, 3);
    wait_idle();

    // No count at all: framing ends after data symbol 255
    set_symbol(64, 16, 0);
    body = stamp + 400;
    cfo  = cfo_word(-5.0e6);
    commands.push_back(start_command(body - 100, 0, body, cfo, 1'b0));
    expect_packet(0, body, 0, cfo, 1'b0, 256);
    wait_idle();

    // Full-scale corners under a large CFO saturate after rotation
    set_symbol(64, 16, 1);
    body = stamp + 401;
    cfo  = 64'd536870912;
    commands.push_back(start_command(body - 1 - 100, 1, body, cfo, 1'b0));
    commands.push_back(simple_command(taken_at(window_start(body, 1, 1) + 10), CMD_NSYM, 1));
    expect_packet(1, body, 1, cfo, 1'b0, 2);
    while (commands.size() != 0 || framing || expected.size() != 0) run(1, 1'b1);
    run(8);

    // Gaps in the input stream
    set_symbol(256, 32, 6);
    load_packet(stamp + 700, 256, 32, 1'b1, 4.9e6, body);
    cfo = cfo_word(4.9e6);
    commands.push_back(start_command(body - 6 - 120, 0, body, cfo, 1'b1));
    commands.push_back(simple_command(taken_at(window_start(body, 6, 2) + 50), CMD_NSYM, 2));
    expect_packet(0, body, 6, cfo, 1'b1, 4);
    while (commands.size() != 0 || framing || expected.size() != 0) run(1, 1'b0, 1000.0, 1'b1);
    run(8);

    // Reset in the middle of a window, then a clean packet
    set_symbol(128, 16, 0);
    body = stamp + 500;
    cfo  = cfo_word(1.0e6);
    commands.push_back(start_command(body - 100, 0, body, cfo, 1'b0));
    while (stamp < body + 40 + line_delay() + 8) run(1);
    @(negedge clk);
    rst_n    = 1'b0;
    in_valid = 1'b0;
    commands.delete();
    expected.delete();
    in_window = 1'b0;
    repeat (2) @(posedge clk);
    if (framing || out_valid) begin
      $error("framer: outputs active in reset");
      errors++;
    end
    @(negedge clk) rst_n = 1'b1;
    body = stamp + 600;
    commands.push_back(start_command(body - 100, 1, body, cfo, 1'b0));
    commands.push_back(simple_command(taken_at(window_start(body, 0, 1) + 10), CMD_NSYM, 1));
    expect_packet(1, body, 0, cfo, 1'b0, 2);
    wait_idle();

    // Idle listening: a long stretch with only wake bursts, then a packet
    // whose second start lands inside its data window and replays
    closed_before = closed_cycles;
    set_symbol(128, 16, 6);
    run(5000);
    if (closed_cycles - closed_before < 3000) begin
      $error("framer: delay-line clock closed in only %0d idle cycles",
             closed_cycles - closed_before);
      errors++;
    end
    load_packet(stamp + 800, 128, 16, 1'b0, -1.8e6, body);
    cfo = cfo_word(-1.8e6);
    commands.push_back(start_command(body - 6 - 100, 0, body, cfo, 1'b0));
    first  = window_start(body, 6, 2);
    body_b = first + 40 + 6 + 1;
    load_packet(body_b - 6 - 16 - 128 - 1024 + 16, 128, 16, 1'b0, 0.9e6, body_b);
    body_b = first + 40 + 6 + 1;
    commands.push_back(start_command(taken_at(first + 20), 1, body_b, cfo_word(0.9e6), 1'b0));
    commands.push_back(simple_command(taken_at(window_start(body_b, 6, 1) + 40), CMD_NSYM, 1));
    expect_packet(0, body, 6, cfo, 1'b0, 2);
    expected[$].content = 1'b0;
    expect_packet(1, body_b, 6, cfo_word(0.9e6), 1'b0, 2);
    wait_idle();
    run(3000);

    // New first windows in the last two beats of an old window at N = 64. The
    // rest of the window and two beats are fewer than the beats that the read
    // path takes to step back, so the replay is lengthened to five beats.
    foreach (late_offsets[i]) begin
      set_symbol(64, 16, 2);
      load_packet(stamp + 600, 64, 16, 1'b0, 1.4e6, body);
      while ((body - 2) % 4 != 0) body++;
      cfo = cfo_word(1.4e6);
      commands.push_back(start_command(body - 2 - 100, 0, body, cfo, 1'b0));
      first  = window_start(body, 2, 3);
      body_b = first + late_offsets[i] + 2;
      load_packet(body_b - 2 - 16 - 64 - 1024 + 16, 64, 16, 1'b0, -2.6e6, body_b);
      body_b = first + late_offsets[i] + 2;
      commands.push_back(start_command(taken_at(first + 20), 1, body_b, cfo_word(-2.6e6), 1'b0));
      commands.push_back(simple_command(taken_at(window_start(body_b, 2, 1) + 40), CMD_NSYM, 1));
      expect_packet(0, body, 2, cfo, 1'b0, 3);
      expected[$].content = 1'b0;
      expect_packet(1, body_b, 2, cfo_word(-2.6e6), 1'b0, 2);
      wait_idle();
    end
  endtask

  initial begin
    errors         = 0;
    mismatches     = 0;
    wake_left      = 0;
    wake_cycle     = 0;
    closed_cycles  = 0;
    since_start    = WAKE_AFTER_START;
    corr_active    = 1'b0;
    stamp          = 0;
    windows_seen   = 0;
    beats_seen     = 0;
    worst_error    = 0.0;
    saturated      = 0;
    in_window      = 1'b0;
    gate_starts    = 1'b0;
    core_enable    = 1'b1;
    in_valid       = 1'b0;
    in_beat        = '0;
    start          = 1'b0;
    start_ctx      = '0;
    start_det      = '0;
    start_two_fp   = 1'b0;
    stop           = 1'b0;
    nsym_valid     = 1'b0;
    nsym           = '0;
    static_set     = '0;
    replays        = 0;
    last_replay    = 0;
    dropped_firsts = 0;
    set_symbol(64, 16, 0);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    run(80);

    run_cases();

    if (replays != REPLAYS) begin
      $error("framer: %0d replays of the delay line, want %0d", replays, REPLAYS);
      errors++;
    end
    if (dropped_firsts != DROPPED_FIRSTS) begin
      $error("framer: %0d first windows dropped, want %0d", dropped_firsts, DROPPED_FIRSTS);
      errors++;
    end

    $display("framer: %0d windows, %0d beats, worst error %.2f LSB, %0d clipped samples",
             windows_seen, beats_seen, worst_error, saturated);
    $display("framer: delay-line clock closed in %0d cycles, %0d cycles differ from the open clock",
             closed_cycles, mismatches);
    if (mismatches != 0) errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Gated against open delay-line clock
  // ---------------------------------------------------------------------------
  // The second instance and its monitors come after the stimulus, so that the
  // cases draw the same random numbers as before they were added
  ks_derot_framer #(
    .CFG(CFG_NOBUF)
  ) u_open (
    .clk         (clk),
    .clk_core    (clk_core),
    .rst_n       (rst_n),
    .test_mode   (1'b1),
    .corr_active (corr_active),
    .static_set  (static_set),
    .in_valid    (in_valid),
    .in_beat     (in_beat),
    .start       (start),
    .start_ctx   (start_ctx),
    .start_det   (start_det),
    .start_two_fp(start_two_fp),
    .stop        (stop),
    .nsym_valid  (nsym_valid),
    .nsym        (nsym),
    .framing     (open_framing),
    .out_valid   (open_out_valid),
    .out_beat    (open_out_beat)
  );

  // Outputs compared in every cycle
  always @(posedge clk) begin
    if (rst_n && {framing, out_valid, out_beat} !== {open_framing, open_out_valid, open_out_beat}) begin
      if (mismatches < 10) $error("framer: gated and open framers differ at stamp %0d", stamp);
      mismatches++;
    end
    if (rst_n && !u_dut.line_enable) closed_cycles++;
  end

  // Wake bursts of the correlators, one every 701 cycles, 1 to 259 cycles
  // long, drawing no random numbers
  always @(posedge clk) begin
    wake_cycle++;
    if (wake_left > 0) wake_left <= wake_left - 1;
    else if (wake_cycle % 701 == 0) wake_left <= 1 + 43 * int'((wake_cycle / 701) % 7);
  end

endmodule
