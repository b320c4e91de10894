// =============================================================================
// tb_sample_side.sv
// Front end, synchronizer and framer together
// =============================================================================
module tb_sample_side;
  import ks_pkg::*;
  import tb_ofdm_pkg::*;

  localparam real NOISE_RMS = 16.0;
  localparam int SEQUENCER_DELAY = 2;
  localparam real TOLERANCE = 2.0;

  logic                            clk;
  logic                            rst_n;
  logic                            in_valid;
  logic        [LANES*2*ADC_W-1:0] in_data;
  fe_set_t                         fe_set;
  sync_set_t                       sync_set;
  static_set_t                     static_set;
  sync_ref_t                       sync_ref;
  logic                            fe_valid;
  fe_beat_t                        fe_beat;
  logic                            energy_wake;
  logic                            power_step;
  logic                            det_valid;
  sync_det_t                       det;
  logic                            false_alarm;
  logic                            searching;
  logic        [       TIME_W-1:0] settle_stamp;
  logic                            start;
  logic        [        CTX_W-1:0] start_ctx;
  sync_det_t                       start_det;
  logic                            start_two_fp;
  logic                            nsym_valid;
  logic        [       NSYM_W-1:0] nsym;
  logic                            framing;
  logic                            out_valid;
  frame_beat_t                     out_beat;
  logic                            corr_active;
  logic                            open_framing;
  logic                            open_out_valid;
  frame_beat_t                     open_out_beat;
  int                              mismatches;
  longint                          closed_cycles;

  ks_front_end #(
    .CFG(CFG_NOBUF)
  ) u_front_end (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_data     (in_data),
    .fe_set      (fe_set),
    .sync_set    (sync_set),
    .static_set  (static_set),
    .two_fp      (1'b0),
    .locked      (1'b0),
    .framing     (1'b0),
    .det_valid   (det_valid),
    .det_start   (det.start),
    .searching   (searching),
    .false_alarm (false_alarm),
    .det_dropped (1'b0),
    .out_valid   (fe_valid),
    .out_beat    (fe_beat),
    .energy_wake (energy_wake),
    .power_step  (power_step),
    .rf_gain     (),
    .settle_stamp(settle_stamp),
    .fe_status   ()
  );

  ks_sync #(
    .CFG(CFG_NOBUF)
  ) u_sync (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_mode   (1'b0),
    .rx_enable   (1'b1),
    .static_set  (static_set),
    .sync_set    (sync_set),
    .sync_ref    (sync_ref),
    .chan_len    (CHAN_LEN_W'(1)),
    .in_valid    (fe_valid),
    .in_beat     (fe_beat),
    .energy_wake (energy_wake),
    .power_step  (power_step),
    .settle_stamp(settle_stamp),
    .det_valid   (det_valid),
    .det         (det),
    .false_alarm (false_alarm),
    .search      (searching),
    .corr_active (corr_active)
  );

  ks_derot_framer #(
    .CFG(CFG_NOBUF)
  ) u_framer (
    .clk         (clk),
    .clk_core    (clk),
    .rst_n       (rst_n),
    .test_mode   (1'b0),
    .corr_active (corr_active),
    .static_set  (static_set),
    .in_valid    (fe_valid),
    .in_beat     (fe_beat),
    .start       (start),
    .start_ctx   (start_ctx),
    .start_det   (start_det),
    .start_two_fp(start_two_fp),
    .stop        (1'b0),
    .nsym_valid  (nsym_valid),
    .nsym        (nsym),
    .framing     (framing),
    .out_valid   (out_valid),
    .out_beat    (out_beat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Sequencer stand-in
  // ---------------------------------------------------------------------------
  // A detection starts framing two cycles later, and the data-symbol count
  // follows the end of the header window.
  bit     packet_two_fp;
  int     packet_nsym;
  int     detections;
  int     errors;
  longint det_start;
  longint det_cfo;

  always @(posedge clk) begin
    if (rst_n && det_valid) begin
      detections++;
      det_start <= longint'(det.start);
      det_cfo   <= longint'(det.cfo);
      fork
        begin
          sync_det_t d;
          d = det;
          repeat (SEQUENCER_DELAY) @(posedge clk);
          start        <= 1'b1;
          start_ctx    <= CTX_W'(detections % 2);
          start_det    <= d;
          start_two_fp <= packet_two_fp;
          @(posedge clk);
          start <= 1'b0;
        end
      join_none
    end
    nsym_valid <= 1'b0;
    if (rst_n && out_valid && out_beat.eop && out_beat.desc.kind == SYM_HEADER) begin
      nsym_valid <= 1'b1;
      nsym       <= NSYM_W'(packet_nsym);
    end
  end

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  // Windows are the model's derotated windows from the detected start and
  // CFO. The full-pilot window is also compared with the transmitted body,
  // half against half, to measure the residual CFO after derotation.
  int     sample_i       [longint];
  int     sample_q       [longint];
  longint beat_cycle     [longint];
  longint cycle;
  int     worst_latency;
  real    body_re        [];
  real    body_im        [];
  int     windows;
  int     beat_index;
  int     window_k;
  real    worst_error;
  real    worst_residual;

  typedef struct {
    real re;
    real im;
  } complex_sum_t;

  complex_sum_t halves[2];

  always @(posedge clk) begin
    longint first;
    longint turns;
    int     n;
    int     period;
    real    angle;
    real    re;
    real    im;
    real    error;
    cycle++;
    if (rst_n && fe_valid) begin
      beat_cycle[longint'(fe_beat.time_stamp)] = cycle;
      for (int l = 0; l < LANES; l++) begin
        sample_i[longint'(fe_beat.time_stamp)+l] = fe_beat.lane[l].i;
        sample_q[longint'(fe_beat.time_stamp)+l] = fe_beat.lane[l].q;
      end
    end
    if (rst_n && out_valid) begin
      n      = 1 << static_set.log2n;
      period = n + (static_set.cp_quarter ? n / 4 : n / 8);
      if (out_beat.sop) begin
        beat_index = 0;
        if (out_beat.desc.kind == SYM_FULL_PILOT && out_beat.desc.index == 0) window_k = 0;
        else window_k++;
        halves[0] = '{0.0, 0.0};
        halves[1] = '{0.0, 0.0};
      end
      first = det_start - static_set.backoff + longint'(window_k) * period;
      for (int l = 0; l < LANES; l++) begin
        int m;
        m     = 4 * beat_index + l;
        turns = (det_cfo * (longint'(window_k) * period + m)) & 64'hffff_ffff;
        angle = -2.0 * PI * real'(turns) / 4294967296.0;
        re    = sample_i[first+m] * $cos(angle) - sample_q[first+m] * $sin(angle);
        im    = sample_i[first+m] * $sin(angle) + sample_q[first+m] * $cos(angle);
        error = re - out_beat.lane[l].i;
        if (error < 0.0) error = -error;
        if (im - out_beat.lane[l].q > error) error = im - out_beat.lane[l].q;
        if (out_beat.lane[l].q - im > error) error = out_beat.lane[l].q - im;
        if (error > worst_error) worst_error = error;
        if (error > TOLERANCE) begin
          $error("sample side: window %0d sample %0d gave (%0d, %0d), want (%.1f, %.1f)", window_k,
                 m, out_beat.lane[l].i, out_beat.lane[l].q, re, im);
          errors++;
        end
        // Correlation with the transmitted body, sample m + b of the body
        if (window_k == 0 && m + static_set.backoff < n && m >= static_set.backoff) begin
          int h;
          int source;
          source = m - static_set.backoff;
          h      = source < n / 2 ? 0 : 1;
          halves[h].re += out_beat.lane[l].i * body_re[source] + out_beat.lane[l].q * body_im[source];
          halves[h].im += out_beat.lane[l].q * body_re[source] - out_beat.lane[l].i * body_im[source];
        end
      end
      beat_index++;
      if (out_beat.eop) begin
        longint last;
        last = first + n - 1;
        last = last - (last % LANES);
        if (cycle - beat_cycle[last] > worst_latency)
          worst_latency = int'(cycle - beat_cycle[last]);
        windows++;
        if (window_k == 0) begin
          real advance;
          real residual;
          advance = $atan2(
            halves[1].im * halves[0].re - halves[1].re * halves[0].im,
            halves[1].re * halves[0].re + halves[1].im * halves[0].im
          );
          residual = advance / (2.0 * PI * (n / 2)) * SAMPLE_RATE;
          if (residual < 0.0) residual = -residual;
          if (residual > worst_residual) worst_residual = residual;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic play(stream_model stream);
    for (int i = 0; i < stream.adc_i.size(); i += LANES) begin
      @(negedge clk);
      in_valid = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        in_data[l*2*ADC_W+:ADC_W]       = ADC_W'(stream.adc_i[i+l]);
        in_data[l*2*ADC_W+ADC_W+:ADC_W] = ADC_W'(stream.adc_q[i+l]);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  typedef struct {
    int  n;
    int  prefix;
    int  backoff;
    bit  two_fp;
    int  nsym;
    real cfo_hz;
  } case_t;

  case_t cases            [$];
  int    expected_windows;

  initial begin
    stream_model   stream;
    packet_model   packet;
    automatic int  delays [] = '{0};
    automatic real gains  [] = '{1.0};

    errors                 = 0;
    mismatches             = 0;
    closed_cycles          = 0;
    detections             = 0;
    windows                = 0;
    worst_error            = 0.0;
    worst_residual         = 0.0;
    window_k               = 0;
    in_valid               = 1'b0;
    in_data                = '0;
    start                  = 1'b0;
    start_ctx              = '0;
    start_det              = '0;
    start_two_fp           = 1'b0;
    nsym_valid             = 1'b0;
    nsym                   = '0;
    fe_set                 = '0;
    fe_set.iq_gain         = 16'd16384;
    static_set             = '0;
    sync_ref               = '0;
    sync_set               = '0;
    sync_set.energy_thresh = 16'd600;
    sync_set.step_thresh   = 16'd1024;
    sync_set.auto_thresh   = 16'd16384;
    sync_set.xcorr_thresh  = 16'd10486;
    sync_set.search_window = 12'd2048;
    rst_n                  = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // The largest back-off that the detection latency leaves is checked at
    // each size
    cases = '{
      '{64, 16, 8, 1'b0, 2, 3.0e6},
      '{128, 32, 24, 1'b1, 1, -4.5e6},
      '{256, 64, 48, 1'b0, 3, 1.2e6},
      '{512, 64, 60, 1'b1, 1, -2.7e6},
      '{512, 128, 64, 1'b0, 2, 4.8e6}
    };
    // The second pass listens under the energy gate, with long idle stretches
    expected_windows = 0;
    for (int pass = 0; pass < 2; pass++) begin
      foreach (cases[k]) begin
        sync_set.energy_gate = pass == 1;
        static_set.log2n = 4'($clog2(cases[k].n));
        static_set.cp_quarter = cases[k].prefix == cases[k].n / 4;
        static_set.backoff = BACKOFF_W'(cases[k].backoff);
        packet_two_fp = cases[k].two_fp;
        packet_nsym = cases[k].nsym;
        stream = new(NOISE_RMS);
        packet = new(cases[k].n, cases[k].prefix, cases[k].two_fp, cases[k].nsym + 2);
        packet.build();
        body_re = new[cases[k].n];
        body_im = new[cases[k].n];
        for (int i = 0; i < cases[k].n; i++) begin
          body_re[i] = packet.re[packet.fp_body+i];
          body_im[i] = packet.im[packet.fp_body+i];
        end
        for (int i = 0; i < REF_LEN; i++) sync_ref[i] = packet.sync_ref[i];
        stream.silence(pass == 1 ? 8000 : 600);
        stream.place(packet, 30.0, cases[k].cfo_hz, delays, gains);
        stream.silence(2048);
        stream.digitize();
        play(stream);
        repeat (100) @(negedge clk);
        expected_windows += (cases[k].two_fp ? 2 : 1) + 1 + cases[k].nsym;
        if (framing) begin
          $error("sample side: still framing after packet %0d", k);
          errors++;
        end
      end
    end

    if (detections != 2 * cases.size() || windows != expected_windows) begin
      $error("sample side: %0d detections and %0d windows, want %0d and %0d", detections, windows,
             2 * cases.size(), expected_windows);
      errors++;
    end
    // Residual CFO after derotation, from the phase advance between the
    // halves of the full-pilot window at 30 dB
    if (worst_residual > 40.0e3) begin
      $error("sample side: residual CFO %.0f Hz after derotation", worst_residual);
      errors++;
    end
    $display("sample side: %0d windows, worst error %.2f LSB, worst residual CFO %.0f Hz", windows,
             worst_error, worst_residual);
    $display("sample side: last window sample to eop, at most %0d cycles", worst_latency);
    $display("sample side: delay-line clock closed in %0d cycles, %0d cycles differ",
             closed_cycles, mismatches);
    if (mismatches != 0) errors++;
    if (closed_cycles < 5 * 1500) begin
      $error("sample side: delay-line clock closed in only %0d cycles", closed_cycles);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Gated against open delay-line clock
  // ---------------------------------------------------------------------------
  // The second framer and its monitor come after the stimulus, so that the
  // cases draw the same random numbers as before they were added
  ks_derot_framer #(
    .CFG(CFG_NOBUF)
  ) u_framer_open (
    .clk         (clk),
    .clk_core    (clk),
    .rst_n       (rst_n),
    .test_mode   (1'b1),
    .corr_active (corr_active),
    .static_set  (static_set),
    .in_valid    (fe_valid),
    .in_beat     (fe_beat),
    .start       (start),
    .start_ctx   (start_ctx),
    .start_det   (start_det),
    .start_two_fp(start_two_fp),
    .stop        (1'b0),
    .nsym_valid  (nsym_valid),
    .nsym        (nsym),
    .framing     (open_framing),
    .out_valid   (open_out_valid),
    .out_beat    (open_out_beat)
  );

  // Outputs compared in every cycle
  always @(posedge clk) begin
    if (rst_n && {framing, out_valid, out_beat} !== {open_framing, open_out_valid, open_out_beat}) begin
      if (mismatches < 10) $error("sample side: gated and open framers differ at cycle %0d", cycle);
      mismatches++;
    end
    if (rst_n && !u_framer.line_enable) closed_cycles++;
  end

endmodule
