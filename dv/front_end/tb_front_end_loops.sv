// =============================================================================
// tb_front_end_loops.sv
// Front-end loops against an RF front-end model
// =============================================================================
module tb_front_end_loops;
  import ks_pkg::*;

  localparam int BLOCK_BEATS = 64;
  localparam real PI = 3.14159265358979;
  localparam int TARGET = 228;

  logic                            clk;
  logic                            rst_n;
  logic                            in_valid;
  logic        [LANES*2*ADC_W-1:0] in_data;
  fe_set_t                         fe_set;
  sync_set_t                       sync_set;
  static_set_t                     static_set;
  logic                            two_fp;
  logic                            locked;
  logic                            framing;
  logic                            det_valid;
  logic        [       TIME_W-1:0] det_start;
  logic                            searching;
  logic                            det_dropped;
  logic                            false_alarm;
  logic                            out_valid;
  fe_beat_t                        out_beat;
  logic                            energy_wake;
  logic                            power_step;
  logic        [       GAIN_W-1:0] rf_gain;
  logic        [       TIME_W-1:0] settle_stamp;
  fe_status_t                      fe_status;
  longint                          compared_cycles;
  longint                          stopped_cycles;
  int                              gate_errors;

  ks_front_end #(
    .CFG(CFG_NOBUF)
  ) u_dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_mode   (1'b0),
    .in_valid    (in_valid),
    .in_data     (in_data),
    .fe_set      (fe_set),
    .sync_set    (sync_set),
    .static_set  (static_set),
    .two_fp      (two_fp),
    .locked      (locked),
    .framing     (framing),
    .det_valid   (det_valid),
    .det_start   (det_start),
    .searching   (searching),
    .false_alarm (false_alarm),
    .det_dropped (det_dropped),
    .out_valid   (out_valid),
    .out_beat    (out_beat),
    .energy_wake (energy_wake),
    .power_step  (power_step),
    .rf_gain     (rf_gain),
    .settle_stamp(settle_stamp),
    .fe_status   (fe_status)
  );

  // The synchronizer sees the front end as in the receiver, for the coarse
  // CFO window. Its search level drives the front end only when use_sync is set.
  logic      sync_valid;
  sync_det_t sync_det;
  logic      sync_false_alarm;
  logic      sync_search;
  logic      use_sync;
  logic      searching_tb;

  ks_sync #(
    .CFG(CFG_NOBUF)
  ) u_sync (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_mode   (1'b0),
    .rx_enable   (1'b1),
    .static_set  (static_set),
    .sync_set    (sync_set),
    .sync_ref    ('0),
    .chan_len    (CHAN_LEN_W'(1)),
    .in_valid    (out_valid),
    .in_beat     (out_beat),
    .energy_wake (energy_wake),
    .power_step  (power_step),
    .settle_stamp(settle_stamp),
    .det_valid   (sync_valid),
    .det         (sync_det),
    .false_alarm (sync_false_alarm),
    .search      (sync_search),
    .corr_active ()
  );

  assign searching = use_sync ? sync_search : searching_tb;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("front-end loops: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // RF front-end model
  // ---------------------------------------------------------------------------
  typedef enum int {
    SOURCE_NONE,
    SOURCE_CHIRP,
    SOURCE_GAUSS,
    SOURCE_PILOT
  } source_e;

  source_e source;
  real     amplitude;
  real     noise_sigma;
  real     imbalance_gain;
  real     imbalance_phase;
  int      true_dc_i;
  int      true_dc_q;
  int      settle_delay;
  int      gain_now;
  int      gain_pending;
  longint  pending_from;
  int      gain_seen;
  longint  stamp;
  int      chirp_index;
  real     pilot_i         [576];
  real     pilot_q         [576];
  int      pilot_index;
  longint  beat_count;
  int      clipped;

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  function automatic int adc(real value);
    int rounded;
    rounded = value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    if (rounded > 2047) begin
      clipped++;
      return 2047;
    end
    if (rounded < -2048) begin
      clipped++;
      return -2048;
    end
    return rounded;
  endfunction

  // One sample at the ADC: signal and noise, then gain, imbalance and offset
  task automatic sample (output int i_out, output int q_out);
    real x_i;
    real x_q;
    real scale;
    real angle;
    x_i = 0.0;
    x_q = 0.0;
    case (source)
      SOURCE_CHIRP: begin
        angle = -PI * real'(chirp_index * chirp_index) / 16.0;
        x_i = amplitude * $cos(angle);
        x_q = amplitude * $sin(angle);
        chirp_index = (chirp_index + 1) % 16;
      end
      SOURCE_GAUSS: begin
        x_i = amplitude * gauss() / $sqrt(2.0);
        x_q = amplitude * gauss() / $sqrt(2.0);
      end
      SOURCE_PILOT: begin
        x_i = amplitude * pilot_i[pilot_index];
        x_q = amplitude * pilot_q[pilot_index];
        pilot_index = (pilot_index + 1) % 576;
      end
      default: ;
    endcase
    x_i += noise_sigma * gauss();
    x_q += noise_sigma * gauss();
    if (stamp >= pending_from) gain_now = gain_pending;
    scale = 10.0 ** (real'(gain_now) / 20.0);
    x_i *= scale;
    x_q *= scale;
    i_out = adc(x_i + real'(true_dc_i));
    q_out = adc(
      imbalance_gain * (x_q * $cos(
        imbalance_phase
      ) + x_i * $sin(
        imbalance_phase)) + real'(true_dc_q)
    );
    stamp++;
  endtask

  // A new word takes effect settle_delay samples after the first sample
  // accepted in the cycle in which it is seen
  task automatic beat();
    int i_value;
    int q_value;
    @(negedge clk);
    if (int'(rf_gain) != gain_seen) begin
      gain_seen    = int'(rf_gain);
      gain_pending = gain_seen;
      pending_from = stamp + settle_delay;
    end
    for (int l = 0; l < LANES; l++) begin
      sample (i_value, q_value);
      in_data[24*l+:12]    = 12'(i_value);
      in_data[24*l+12+:12] = 12'(q_value);
    end
    in_valid = 1'b1;
    beat_count++;
  endtask

  task automatic run(int beats);
    for (int n = 0; n < beats; n++) beat();
  endtask

  // ---------------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------------
  int     gain_changes;
  longint last_change_beat;
  longint step_pulses;
  real    power_sum;
  longint power_samples;
  bit     power_on;
  int     previous_gain;
  int     packet_changes;
  longint packet_beats     [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(rf_gain) != previous_gain) begin
        gain_changes++;
        last_change_beat = beat_count;
        packet_changes++;
      end
      previous_gain = int'(rf_gain);
      if (power_step) step_pulses++;
      if (out_valid && power_on) begin
        for (int l = 0; l < LANES; l++) begin
          power_sum += real'(out_beat.lane[l].i) ** 2 + real'(out_beat.lane[l].q) ** 2;
          power_samples++;
        end
      end
    end
  end

  function automatic real measured_db();
    return 10.0 * $log10(power_sum / real'(power_samples));
  endfunction

  // Image to signal ratio of the corrected output for the model's imbalance
  function automatic real image_db();
    real a;
    real b;
    real big_a;
    real big_b;
    a = real'(fe_status.iq_gain) / 16384.0;
    b = real'(fe_status.iq_phase) / 32768.0;
    big_a = a * imbalance_gain * $cos(imbalance_phase);
    big_b = a * imbalance_gain * $sin(imbalance_phase) + b;
    return 10.0 * $log10(((1.0 - big_a) ** 2 + big_b ** 2) / ((1.0 + big_a) ** 2 + big_b ** 2));
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    @(negedge clk);
    rst_n                  = 1'b0;
    in_valid               = 1'b0;
    in_data                = '0;
    fe_set                 = '0;
    fe_set.iq_gain         = 16'sd16384;
    fe_set.dc_shift        = 3'd3;
    fe_set.iq_window       = 4'd6;
    fe_set.agc_target      = 9'(TARGET);
    fe_set.agc_coarse_max  = 6'd63;
    fe_set.agc_fine_max    = 6'd4;
    fe_set.agc_clip_step   = 6'd24;
    fe_set.agc_settle      = 8'd8;
    sync_set               = '0;
    sync_set.energy_thresh = 16'd600;
    sync_set.step_thresh   = 16'd1024;
    sync_set.auto_thresh   = 16'd16384;
    sync_set.xcorr_thresh  = 16'd10486;
    sync_set.search_window = 12'd2048;
    use_sync               = 1'b0;
    static_set             = '0;
    static_set.log2n       = 4'd6;
    two_fp                 = 1'b0;
    locked                 = 1'b0;
    framing                = 1'b0;
    det_valid              = 1'b0;
    det_start              = '0;
    searching_tb           = 1'b0;
    false_alarm            = 1'b0;
    det_dropped            = 1'b0;
    source                 = SOURCE_NONE;
    amplitude              = 0.0;
    noise_sigma            = 0.0;
    imbalance_gain         = 1.0;
    imbalance_phase        = 0.0;
    true_dc_i              = 0;
    true_dc_q              = 0;
    settle_delay           = 0;
    gain_now               = 0;
    gain_pending           = 0;
    pending_from           = 0;
    gain_seen              = 0;
    stamp                  = 0;
    chirp_index            = 0;
    pilot_index            = 0;
    beat_count             = 0;
    clipped                = 0;
    gain_changes           = 0;
    packet_changes         = 0;
    step_pulses            = 0;
    power_on               = 1'b0;
    previous_gain          = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic pulse_false_alarm();
    false_alarm = 1'b1;
    beat();
    false_alarm = 1'b0;
  endtask

  task automatic start_power();
    power_sum     = 0.0;
    power_samples = 0;
    power_on      = 1'b1;
  endtask

  task automatic stop_power();
    power_on = 1'b0;
  endtask

  // Beats until the AGC freezes, or -1
  task automatic beats_to_freeze(int limit, output int beats);
    beats = -1;
    for (int n = 0; n < limit; n++) begin
      if (fe_status.agc_state == AGC_FROZEN) begin
        beats = n;
        return;
      end
      beat();
    end
  endtask

  // ---------------------------------------------------------------------------
  // DC-offset loop
  // ---------------------------------------------------------------------------
  function automatic real dc_bound(int shift, int blocks, real start);
    real g;
    real z;
    g = 1.0 / real'(2 ** (shift + 1));
    z = g >= 0.25 ? 0.5 : (1.0 + $sqrt(1.0 - 4.0 * g)) / 2.0;
    return start * real'(blocks + 2) * z ** real'(blocks);
  endfunction

  task automatic test_dc();
    real worst_ratio;
    int error_i;
    int error_q;
    int held_i;
    int held_q;
    int shifts[2] = '{1, 3};

    foreach (shifts[k]) begin
      int shift;
      shift = shifts[k];
      reset_all();
      noise_sigma            = 20.0;
      true_dc_i              = 300;
      true_dc_q              = -250;
      sync_set.energy_thresh = 16'd5000;
      fe_set.dc_shift        = 3'(shift);
      run(BLOCK_BEATS - 3);
      fe_set.dc_en = 1'b1;
      worst_ratio  = 0.0;
      for (int b = 0; b < 220; b++) begin
        run(BLOCK_BEATS);
        error_i = int'(fe_status.dc_i) - true_dc_i;
        error_q = int'(fe_status.dc_q) - true_dc_q;
        check(magnitude(real'(error_i)) <= dc_bound(shift, b, 300.0) + 2.0 && magnitude(
              real'(error_q)) <= dc_bound(shift, b, 250.0) + 2.0, $sformatf(
              "dc shift %0d block %0d error %0d %0d over the bound", shift, b, error_i, error_q));
      end
      check(magnitude(real'(error_i)) <= 1.0 && magnitude(real'(error_q)) <= 1.0, $sformatf(
            "dc shift %0d final error %0d %0d", shift, error_i, error_q));
      $display("dc shift %0d: final error %0d %0d", shift, error_i, error_q);
    end

    // Software freeze
    fe_set.dc_freeze = 1'b1;
    held_i           = int'(fe_status.dc_i);
    held_q           = int'(fe_status.dc_q);
    true_dc_i        = 400;
    run(40 * BLOCK_BEATS);
    check(int'(fe_status.dc_i) == held_i && int'(fe_status.dc_q) == held_q,
          "dc moved while frozen");
    fe_set.dc_freeze = 1'b0;
    run(150 * BLOCK_BEATS);
    check(magnitude(real'(int'(fe_status.dc_i) - 400)) <= 1.0,
          "dc did not resume after the freeze");

    // Packet freeze, with training tracking on so that only the freeze holds it
    fe_set.dc_train = 1'b1;
    framing         = 1'b1;
    det_valid       = 1'b1;
    beat();
    det_valid = 1'b0;
    held_i    = int'(fe_status.dc_i);
    true_dc_i = 420;
    run(40 * BLOCK_BEATS);
    check(int'(fe_status.dc_i) == held_i, "dc moved inside a packet");
    framing = 1'b0;
    run(150 * BLOCK_BEATS);
    check(magnitude(real'(int'(fe_status.dc_i) - 420)) <= 1.0,
          "dc did not resume at the packet end");

    // False alarm and power step end the packet freeze too
    det_valid = 1'b1;
    beat();
    det_valid = 1'b0;
    held_i    = int'(fe_status.dc_i);
    true_dc_i = 400;
    run(20 * BLOCK_BEATS);
    check(int'(fe_status.dc_i) == held_i, "dc moved after a confirmation");
    pulse_false_alarm();
    run(150 * BLOCK_BEATS);
    check(magnitude(real'(int'(fe_status.dc_i) - 400)) <= 1.0,
          "dc did not resume at a false alarm");

    // A dropped detection ends the freeze too
    det_valid = 1'b1;
    beat();
    det_valid = 1'b0;
    held_i    = int'(fe_status.dc_i);
    true_dc_i = 420;
    run(20 * BLOCK_BEATS);
    check(int'(fe_status.dc_i) == held_i, "dc moved after a confirmation");
    det_dropped = 1'b1;
    beat();
    det_dropped = 1'b0;
    run(150 * BLOCK_BEATS);
    check(magnitude(real'(int'(fe_status.dc_i) - 420)) <= 1.0, "dc did not resume at a drop");
    fe_set.dc_train = 1'b0;

    // A strong training does not move the estimate while training tracking is
    // off. The synchronizer triggers 100 samples into it.
    run(7 * BLOCK_BEATS + 20);
    source    = SOURCE_CHIRP;
    amplitude = 1000.0;
    held_i    = int'(fe_status.dc_i);
    held_q    = int'(fe_status.dc_q);
    run(25);
    searching_tb = 1'b1;
    for (int b = 0; b < 16; b++) begin
      run(BLOCK_BEATS);
      check(magnitude(real'(int'(fe_status.dc_i) - held_i)) <= 1.0 && magnitude(
            real'(int'(fe_status.dc_q) - held_q)) <= 1.0, "dc followed the training");
    end
    source = SOURCE_NONE;
    run(30);
    searching_tb = 1'b0;
    run(8 * BLOCK_BEATS);
    check(magnitude(real'(int'(fe_status.dc_i) - held_i)) <= 1.0 && magnitude(
          real'(int'(fe_status.dc_q) - held_q)) <= 1.0, "dc moved after the training");

    // Override: disabled, the register value applies at once
    fe_set.dc_en = 1'b0;
    fe_set.dc_i  = 12'sd77;
    fe_set.dc_q  = -12'sd1234;
    beat();
    beat();
    check(fe_status.dc_i == 12'sd77 && fe_status.dc_q == -12'sd1234, "dc override not applied");
    fe_set.dc_en = 1'b1;
    beat();
    check(fe_status.dc_i == 12'sd77, "dc loop did not start from the register value");
  endtask

  // ---------------------------------------------------------------------------
  // Blind IQ estimate
  // ---------------------------------------------------------------------------
  task automatic test_iq_convergence();
    real image;
    real previous;
    int windows;
    logic signed [15:0] gain_before;

    reset_all();
    source                 = SOURCE_GAUSS;
    amplitude              = 150.0;
    noise_sigma            = 5.0;
    imbalance_gain         = 10.0 ** (1.0 / 20.0);
    imbalance_phase        = 5.0 * PI / 180.0;
    sync_set.energy_thresh = 16'hFFFF;
    fe_set.iq_window       = 4'd2;
    fe_set.iq_en           = 1'b1;
    previous               = image_db();
    $display("iq: image %.1f dB at the start", previous);
    windows = 0;
    for (int n = 0; n < 16 * 1200; n++) begin
      gain_before = fe_status.iq_gain;
      beat();
      if (fe_status.iq_gain != gain_before) begin
        windows++;
        image = image_db();
        $display("iq: window %0d image %.1f dB", windows, image);
        if (windows == 1) check(image < previous - 6.0, "iq image fell by less than 6 dB");
        if (windows >= 3) check(image < -35.0, "iq image over -35 dB after two windows");
        previous = image;
      end
    end
    check(windows >= 10, $sformatf("iq applied only %0d windows", windows));
    check(image_db() < -35.0, $sformatf("iq image %.1f dB after convergence", image_db()));

    // Freeze holds the values, disable applies the register values
    fe_set.iq_freeze = 1'b1;
    gain_before      = fe_status.iq_gain;
    imbalance_gain   = 1.0;
    run(6 * 1200);
    check(fe_status.iq_gain == gain_before, "iq moved while frozen");
    fe_set.iq_freeze = 1'b0;
    fe_set.iq_en     = 1'b0;
    fe_set.iq_gain   = 16'sd17000;
    fe_set.iq_phase  = -16'sd300;
    beat();
    beat();
    check(fe_status.iq_gain == 16'sd17000 && fe_status.iq_phase == -16'sd300,
          "iq override not applied");
  endtask

  // Packets through a balanced front end: the training and full-pilot symbols
  // must stay out of the statistics, and the correction must hold inside
  logic signed [15:0] packet_gain;
  logic signed [15:0] packet_phase;

  task automatic packet(real level, int data_samples, bit repeated_data = 1'b0);
    longint fp_start;
    source      = SOURCE_CHIRP;
    amplitude   = level;
    chirp_index = 0;
    run(25);
    searching_tb = 1'b1;
    run(15);
    packet_gain  = fe_status.iq_gain;
    packet_phase = fe_status.iq_phase;
    run(256 - 40);
    source      = SOURCE_PILOT;
    pilot_index = 0;
    fp_start    = stamp;
    run(16 + 48);
    searching_tb = 1'b0;
    det_valid = 1'b1;
    det_start = 32'(fp_start + 64);
    beat();
    det_valid = 1'b0;
    locked    = 1'b1;
    framing   = 1'b1;
    run(144 - 16 - 48 - 1);
    source      = repeated_data ? SOURCE_PILOT : SOURCE_GAUSS;
    amplitude   = level * 0.6;
    pilot_index = 0;
    run(data_samples / 4);
    locked = 1'b0;
    source = SOURCE_NONE;
    run(60);
    framing = 1'b0;
    check(fe_status.iq_gain == packet_gain && fe_status.iq_phase == packet_phase,
          "iq correction changed inside a packet");
  endtask

  int data_commits;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_control.iq_commit && (locked || framing)) data_commits++;
  end

  task automatic test_iq_packets();
    int applies;
    logic signed [15:0] gain_before;

    reset_all();
    noise_sigma            = 60.0;
    sync_set.energy_thresh = 16'd12000;
    fe_set.iq_window       = 4'd4;
    fe_set.iq_en           = 1'b1;
    applies                = 0;
    data_commits           = 0;
    static_set.log2n       = 4'd9;
    for (int p = 0; p < 24; p++) begin
      packet(1400.0, 2048);
      for (int n = 0; n < 768; n++) begin
        gain_before = fe_status.iq_gain;
        beat();
        if (fe_status.iq_gain != gain_before) applies++;
      end
    end
    $display("iq with packets: %0d updates, image %.1f dB, gain %0d phase %0d", applies,
             image_db(), fe_status.iq_gain, fe_status.iq_phase);
    check(applies >= 2, "iq never updated between packets");
    check(data_commits >= 24, $sformatf("%0d data blocks committed in 24 packets", data_commits));
    check(image_db() < -38.0, $sformatf("iq with packets reads an image of %.1f dB", image_db()));
  endtask

  // Packets 39 dB over the idle noise whose data repeat the same improper
  // pattern in every packet. Weighted by power, the packets alone would set
  // the estimate, near an image of -27 dB.
  task automatic test_iq_loud_packets();
    reset_all();
    noise_sigma            = 15.0;
    sync_set.energy_thresh = 16'd12000;
    fe_set.iq_window       = 4'd4;
    fe_set.iq_en           = 1'b1;
    static_set.log2n       = 4'd9;
    for (int p = 0; p < 24; p++) begin
      packet(1400.0, 512, 1'b1);
      run(768);
    end
    $display("iq with loud packets: image %.1f dB, gain %0d phase %0d", image_db(),
             fe_status.iq_gain, fe_status.iq_phase);
    check(image_db() < -38.0, $sformatf("iq with loud packets reads an image of %.1f dB", image_db()
          ));
  endtask

  // An offset eight times the wake level that the synchronizer keeps
  // searching on. The offset path runs down to about an eighth of the noise
  // power, so it must leave less than a quarter, and the quiet path ends the
  // work after the search.
  task automatic test_dc_search();
    int error_i;
    int error_q;
    int wakes;

    reset_all();
    noise_sigma            = 10.0;
    true_dc_i              = 40;
    true_dc_q              = -40;
    sync_set.energy_thresh = 16'd600;
    fe_set.dc_shift        = 3'd3;
    searching_tb           = 1'b1;
    run(BLOCK_BEATS);
    fe_set.dc_en = 1'b1;
    wakes        = 0;
    for (int n = 0; n < 120 * BLOCK_BEATS; n++) begin
      beat();
      if (energy_wake) wakes++;
    end
    error_i = int'(fe_status.dc_i) - true_dc_i;
    error_q = int'(fe_status.dc_q) - true_dc_q;
    $display("dc during a search: error %0d %0d, %0d wake beats", error_i, error_q, wakes);
    check(wakes == 0, $sformatf("offset gave %0d wake beats", wakes));
    check(error_i * error_i + error_q * error_q <= 50, $sformatf(
          "dc during a search: error %0d %0d over a quarter of the noise power", error_i, error_q));
    searching_tb = 1'b0;
    run(150 * BLOCK_BEATS);
    error_i = int'(fe_status.dc_i) - true_dc_i;
    error_q = int'(fe_status.dc_q) - true_dc_q;
    check(magnitude(real'(error_i)) <= 1.0 && magnitude(real'(error_q)) <= 1.0, $sformatf(
          "dc after the search: error %0d %0d", error_i, error_q));
  endtask

  // ---------------------------------------------------------------------------
  // AGC
  // ---------------------------------------------------------------------------
  task automatic agc_setup(int settle, int start_gain);
    reset_all();
    noise_sigma       = 0.01;
    settle_delay      = 4 * settle;
    fe_set.agc_settle = 8'(settle);
    fe_set.gain       = 6'(start_gain);
    run(8);
    fe_set.agc_en = 1'b1;
    run(80);
  endtask

  task automatic check_level(string what);
    run(settle_delay / 4 + 24);
    start_power();
    run(128);
    stop_power();
    check(magnitude(measured_db() - real'(TARGET) / 4.0) <= 0.7, $sformatf(
          "%s: level %.2f dB against %.2f", what, measured_db(), real'(TARGET) / 4.0));
    $display("agc %s: gain %0d level %.2f dB, %0d changes", what, rf_gain, measured_db(),
             packet_changes);
  endtask

  task automatic test_agc_steps();
    int beats;
    int settles[4] = '{0, 1, 8, 13};
    foreach (settles[k]) begin
      int settle;
      settle = settles[k];

      // Weak packet while listening and settled
      agc_setup(settle, 40);
      source         = SOURCE_CHIRP;
      amplitude      = 1.0;
      packet_changes = 0;
      beats_to_freeze(400, beats);
      check(beats >= 0 && beats <= settle + 72, $sformatf(
            "settle %0d weak packet froze after %0d beats", settle, beats));
      check(packet_changes <= 2, "more than a coarse and a fine step");
      check_level($sformatf("settle %0d weak", settle));

      // Clipping packet
      agc_setup(settle, 40);
      source         = SOURCE_CHIRP;
      amplitude      = 40.0;
      packet_changes = 0;
      clipped        = 0;
      beats_to_freeze(400, beats);
      check(clipped > 0, "the clipping packet did not clip");
      check(beats >= 0 && beats <= 2 * settle + 58, $sformatf(
            "settle %0d clipping packet froze after %0d beats", settle, beats));
      check_level($sformatf("settle %0d clipping", settle));
    end
  endtask

  // Worst cases, each from the packet's first beat. The last change must
  // settle by sample 436 of the training for a settle of 11 beats or less.
  typedef enum int {
    WEAK_RELEASE,
    CLIP_RELEASE,
    CLIP_FROZEN
  } worst_e;

  longint first_beat;

  // Leaves the AGC frozen on a first packet, then starts the second
  task automatic worst_start(int settle, worst_e kind);
    case (kind)
      WEAK_RELEASE: agc_setup(settle, 20);
      CLIP_RELEASE: agc_setup(settle, 50);
      default:      agc_setup(settle, 40);
    endcase
    source       = SOURCE_CHIRP;
    amplitude    = kind == WEAK_RELEASE ? 10.0 : kind == CLIP_RELEASE ? 0.1 : 1.0;
    searching_tb = 1'b1;
    run(250);
    check(fe_status.agc_state == AGC_FROZEN, "first packet not acquired");
  endtask

  task automatic worst_packet(worst_e kind);
    if (kind == WEAK_RELEASE) fe_set.gain = 6'd40;
    if (kind == CLIP_RELEASE) fe_set.gain = 6'd35;
    amplitude      = kind == WEAK_RELEASE ? 1.0 : kind == CLIP_RELEASE ? 700.0 : 100.0;
    chirp_index    = 0;
    packet_changes = 0;
    clipped        = 0;
    first_beat     = beat_count + 1;
    if (kind == CLIP_FROZEN) beat();
    else pulse_false_alarm();
  endtask

  task automatic test_agc_worst(int settle);
    int beats;
    longint settled_sample;
    int bound;
    worst_e kinds[3] = '{WEAK_RELEASE, CLIP_RELEASE, CLIP_FROZEN};
    string names[3] = '{
      "weak packet in a release",
      "clipping packet in a release",
      "clipping packet over a frozen word"
    };
    foreach (kinds[k]) begin
      worst_start(settle, kinds[k]);
      worst_packet(kinds[k]);
      for (int n = 0; n < 20 && fe_status.agc_state == AGC_FROZEN; n++) beat();
      beats_to_freeze(600, beats);
      settled_sample = 4 * (last_change_beat - first_beat + settle);
      bound = kinds[k] == WEAK_RELEASE ? 12 * settle + 280 :
              kinds[k] == CLIP_RELEASE ? 16 * settle + 240 : 16 * settle + 248;
      $display("agc worst, %s, settle %0d: %0d changes, frozen after %0d beats, settled from %0d",
               names[k], settle, packet_changes, beats, settled_sample);
      check(kinds[k] == WEAK_RELEASE || clipped > 0, "the second packet did not clip");
      check(beats >= 0 && settled_sample <= bound + 8, $sformatf(
            "%s settled from sample %0d against %0d", names[k], settled_sample, bound));
      if (settle <= 11) check(settled_sample <= 436, "training budget missed");
      check_level($sformatf("worst, %s, settle %0d", names[k], settle));
      searching_tb = 1'b0;
    end
  endtask

  task automatic test_agc_release();
    int beats;
    int frozen_gain;

    // Release at the packet end, only after a confirmation during the freeze
    agc_setup(8, 40);
    source       = SOURCE_CHIRP;
    amplitude    = 1.0;
    searching_tb = 1'b1;
    beats_to_freeze(400, beats);
    frozen_gain = int'(rf_gain);
    framing     = 1'b1;
    run(4);
    framing = 1'b0;
    run(4);
    check(fe_status.agc_state == AGC_FROZEN && int'(rf_gain) == frozen_gain,
          "released by the end of a packet it did not hold");
    det_valid = 1'b1;
    framing   = 1'b1;
    beat();
    det_valid = 1'b0;
    run(20);
    check(fe_status.agc_state == AGC_FROZEN, "released by a confirmation");
    framing = 1'b0;
    run(2);
    check(fe_status.agc_state != AGC_FROZEN && rf_gain == 6'd40, "not released at the packet end");

    // A step while the header is pending releases with the word kept, and the
    // late fall of the old packet's framing does not release the new freeze
    beats_to_freeze(400, beats);
    run(120);
    det_valid = 1'b1;
    framing   = 1'b1;
    beat();
    det_valid = 1'b0;
    locked    = 1'b1;
    run(40);
    frozen_gain = int'(rf_gain);
    step_pulses = 0;
    amplitude   = 2.24;
    for (int n = 0; n < 100 && fe_status.agc_state == AGC_FROZEN; n++) beat();
    check(step_pulses > 0 && int'(rf_gain) == frozen_gain && fe_status.agc_state != AGC_FROZEN,
          "a step while locked did not release with the word kept");
    locked = 1'b0;
    beats_to_freeze(400, beats);
    check(beats >= 0 && int'(rf_gain) == frozen_gain - 7, $sformatf(
          "acquired %0d after the step from %0d", rf_gain, frozen_gain));
    frozen_gain = int'(rf_gain);
    run(100);
    framing = 1'b0;
    run(4);
    check(fe_status.agc_state == AGC_FROZEN && int'(rf_gain) == frozen_gain,
          "the old packet's framing released the new freeze");

    // A step while unlocked is ignored by a frozen word
    step_pulses = 0;
    amplitude   = 5.0;
    run(100);
    check(step_pulses > 0 && fe_status.agc_state == AGC_FROZEN && int'(rf_gain) == frozen_gain,
          "an unlocked step released the frozen word");

    // Clipping in four of eight beats releases with a clip step
    amplitude = 16.0;
    for (int n = 0; n < 40 && int'(rf_gain) == frozen_gain; n++) beat();
    check(int'(rf_gain) == frozen_gain - 24 && fe_status.agc_state != AGC_FROZEN, $sformatf(
          "clipping did not release the frozen word %0d, now %0d in %s",
          frozen_gain,
          rf_gain,
          fe_status.agc_state.name()
          ));
    beats_to_freeze(400, beats);
    check_level("after clipping over a frozen word");

    // False alarm, and no release while frozen by software
    fe_set.agc_freeze = 1'b1;
    pulse_false_alarm();
    run(2);
    check(fe_status.agc_state == AGC_FROZEN, "released while frozen by software");
    fe_set.agc_freeze = 1'b0;
    pulse_false_alarm();
    run(2);
    check(fe_status.agc_state != AGC_FROZEN && rf_gain == 6'd40, "not released at a false alarm");

    // Loss of the wake level, within 168 samples of the last sample
    amplitude = 1.0;
    beats_to_freeze(400, beats);
    run(50);
    source = SOURCE_NONE;
    for (beats = 0; beats < 100 && fe_status.agc_state == AGC_FROZEN; beats++) beat();
    $display("agc: released %0d beats after the signal ended", beats);
    check(beats <= 42 && rf_gain == 6'd40, $sformatf("released %0d beats after the signal", beats));
    searching_tb = 1'b0;

    // Readback and override
    check(int'(fe_status.gain) == int'(rf_gain) && fe_status.agc_level != '0, "agc readback");
    fe_set.agc_en = 1'b0;
    fe_set.gain   = 6'd11;
    beat();
    beat();
    check(rf_gain == 6'd11 && fe_status.agc_state == AGC_OFF, "agc override not applied");
  endtask

  // Freezes that no packet ends
  task automatic test_agc_lone();
    int beats;
    int released;

    // One clipped beat gives no clip step. Its power wakes the AGC, which
    // then measures the noise after it.
    agc_setup(8, 40);
    source    = SOURCE_GAUSS;
    amplitude = 1000.0;
    clipped   = 0;
    beat();
    source = SOURCE_NONE;
    run(8);
    check(clipped > 0 && rf_gain == 6'd40, "an impulse gave a clip step");

    // A burst that no trigger follows is released 288 beats after the wake
    agc_setup(8, 40);
    source    = SOURCE_GAUSS;
    amplitude = 0.5;
    released  = -1;
    for (int n = 0; n < 500 && released < 0; n++) begin
      beat();
      if (n > 20 && fe_status.agc_state == AGC_LISTEN && rf_gain == 6'd40) released = n;
    end
    $display("agc: burst without a trigger released after %0d beats", released);
    check(released >= 288 && released <= 310, $sformatf(
          "burst without a trigger released after %0d beats", released));

    // A packet over a noise floor above the wake level is released when the
    // window falls 12 dB under the first window of the freeze
    agc_setup(8, 40);
    noise_sigma  = 0.1;
    source       = SOURCE_CHIRP;
    amplitude    = 1.0;
    searching_tb = 1'b1;
    beats_to_freeze(400, beats);
    run(100);
    check(energy_wake, "noise floor not above the wake level");
    source = SOURCE_NONE;
    for (beats = 0; beats < 100 && fe_status.agc_state == AGC_FROZEN; beats++) beat();
    check(beats <= 42 && rf_gain == 6'd40, $sformatf(
          "released %0d beats after a packet over a raised noise floor", beats));
    searching_tb = 1'b0;
  endtask

  // A packet near the wake level at FE_GAIN 62. The training wakes the AGC
  // 0.3 dB over the wake level, the word stops at 63, and the body lies 1 dB
  // under the wake level there and 2 dB over the noise.
  localparam real NEAR_NOISE = 0.0094;
  localparam real NEAR_TRAINING = 0.0151;
  localparam real NEAR_BODY = 0.0079;

  task automatic near_wake_freeze(string what);
    int beats;
    source       = SOURCE_CHIRP;
    amplitude    = NEAR_TRAINING;
    chirp_index  = 0;
    searching_tb = 1'b1;
    beats_to_freeze(400, beats);
    check(beats >= 0 && rf_gain == 6'd63, $sformatf(
          "%s: frozen at %0d after %0d beats", what, rf_gain, beats));
    run(100);
    source       = SOURCE_GAUSS;
    amplitude    = NEAR_BODY;
    searching_tb = 1'b0;
  endtask

  // The same packet confirmed, framed and locked
  task automatic confirm_near_wake(string what);
    near_wake_freeze(what);
    det_valid = 1'b1;
    beat();
    det_valid = 1'b0;
    framing   = 1'b1;
    beat();
    locked = 1'b1;
  endtask

  task automatic test_agc_wake_hold();
    int beats;
    int changes;
    int low_beats;

    // No release while the confirmed packet is locked or framed, then one at
    // the fall of framing
    agc_setup(8, 62);
    noise_sigma = NEAR_NOISE;
    run(400);
    check(fe_status.agc_state == AGC_LISTEN && rf_gain == 6'd62, "noise woke the AGC");
    confirm_near_wake("confirmed packet");
    changes   = gain_changes;
    low_beats = 0;
    for (int n = 0; n < 800; n++) begin
      if (n == 300) locked = 1'b0;
      if (n == 700) source = SOURCE_NONE;
      beat();
      if (!energy_wake) low_beats++;
    end
    $display("agc near the wake level: %0d of 800 beats under it, %0d changes, word %0d",
             low_beats, gain_changes - changes, rf_gain);
    check(low_beats > 400, "the body did not fall under the wake level");
    check(gain_changes == changes && fe_status.agc_state == AGC_FROZEN && rf_gain == 6'd63,
          "released inside a confirmed packet near the wake level");
    framing = 1'b0;
    run(2);
    check(fe_status.agc_state == AGC_LISTEN && rf_gain == 6'd62,
          "not released at the fall of framing");

    // A missed detection opens no framing, so the wake loss still ends the
    // freeze
    run(200);
    near_wake_freeze("missed detection");
    det_valid = 1'b1;
    beat();
    det_valid = 1'b0;
    for (beats = 0; beats < 100 && fe_status.agc_state == AGC_FROZEN; beats++) beat();
    $display("agc near the wake level: missed detection released after %0d beats", beats);
    check(beats >= 16 && beats <= 40 && rf_gain == 6'd62, $sformatf(
          "missed detection released after %0d beats", beats));
    source = SOURCE_NONE;
  endtask

  // A false alarm of a later search inside a confirmed packet keeps the
  // packet's gain word and DC freeze
  task automatic test_agc_false_alarm_hold();
    int changes;

    agc_setup(8, 62);
    noise_sigma = NEAR_NOISE;
    run(400);
    confirm_near_wake("false alarm in a packet");
    changes = gain_changes;
    run(100);
    pulse_false_alarm();
    run(100);
    check(gain_changes == changes && fe_status.agc_state == AGC_FROZEN && rf_gain == 6'd63,
          "a false alarm released the gain inside a confirmed packet");
    check(u_dut.packet_frozen, "a false alarm ended the DC freeze inside a framed packet");
    locked = 1'b0;
    run(50);
    pulse_false_alarm();
    run(50);
    check(gain_changes == changes && fe_status.agc_state == AGC_FROZEN,
          "a false alarm released the gain while the packet was framed");
    framing = 1'b0;
    run(2);
    check(fe_status.agc_state == AGC_LISTEN && rf_gain == 6'd62,
          "not released at the fall of framing");
    source = SOURCE_NONE;
  endtask

  // The DC loop runs while software holds the AGC
  task automatic test_dc_agc_held();
    int beats;
    agc_setup(8, 40);
    source       = SOURCE_CHIRP;
    amplitude    = 1.0;
    searching_tb = 1'b1;
    beats_to_freeze(400, beats);
    fe_set.agc_freeze = 1'b1;
    searching_tb      = 1'b0;
    source            = SOURCE_NONE;
    true_dc_i         = 60;
    fe_set.dc_shift   = 3'd1;
    fe_set.dc_en      = 1'b1;
    run(40 * BLOCK_BEATS);
    check(fe_status.agc_state == AGC_FROZEN, "AGC left its held state");
    check(magnitude(real'(int'(fe_status.dc_i) - 60)) <= 1.0, $sformatf(
          "dc %0d with the AGC held", fe_status.dc_i));
  endtask

  // The eight blocks of the coarse CFO sum must follow the last gain change
  // that the RF model applied and end inside the training. A block's
  // products reach 76 samples before the stamp of its newest beat, which is
  // registered four cycles before the block.
  localparam int ACCUMULATE = 2;

  longint sync_stamp       [4];
  longint summed_stamps    [$];
  longint last_rf_change;
  int     unsettled_blocks;
  int     blocks_at_done;
  bit     done_seen;
  bit     start_seen;
  longint packet_start;

  always @(posedge clk) begin
    if (rst_n) begin
      sync_stamp[3] <= sync_stamp[2];
      sync_stamp[2] <= sync_stamp[1];
      sync_stamp[1] <= sync_stamp[0];
      sync_stamp[0] <= longint'(u_sync.stamp_q);
      if (use_sync && int'(u_sync.u_coarse.state_q) == ACCUMULATE && !u_sync.u_coarse.start
          && !u_sync.u_coarse.cut && u_sync.u_coarse.block_valid) begin
        if (!u_sync.u_coarse.settled) summed_stamps.delete();
        else summed_stamps.push_back(sync_stamp[3]);
      end
      if (use_sync && u_sync.u_coarse.start) begin
        summed_stamps.delete();
        start_seen <= 1'b1;
      end
      if (use_sync && start_seen && u_sync.u_coarse.angle_valid && !u_sync.u_coarse.angle_track && !done_seen) begin
        done_seen      <= 1'b1;
        blocks_at_done <= summed_stamps.size();
        foreach (summed_stamps[b]) begin
          if (summed_stamps[b] - 76 < last_rf_change) unsettled_blocks++;
          if (summed_stamps[b] + 3 > packet_start + 1023) unsettled_blocks++;
        end
      end
    end
  end

  task automatic coarse_window(int settle, worst_e kind);
    worst_start(settle, kind);

    // Data at the same power end the search and keep the word frozen
    source = SOURCE_GAUSS;
    run(200);
    check(fe_status.agc_state == AGC_FROZEN && u_sync.state_q.name() == "ARMED",
          "not frozen and armed before the packet");
    static_set.log2n = 4'd9;
    use_sync         = 1'b1;
    done_seen        = 1'b0;
    start_seen       = 1'b0;
    unsettled_blocks = 0;
    summed_stamps.delete();
    last_rf_change = 0;
    source         = SOURCE_CHIRP;
    packet_start   = stamp;
    worst_packet(kind);
    for (int n = 0; n < 255 + 400; n++) begin
      if (n == 255) source = SOURCE_NONE;
      beat();
      if (n < 255 && pending_from <= stamp && pending_from > last_rf_change) begin
        last_rf_change = pending_from;
      end
    end
    check(
      done_seen && blocks_at_done == 8, $sformatf(
      "settle %0d, kind %0d: coarse sum done with %0d settled blocks", settle, kind, blocks_at_done
      ));
    check(unsettled_blocks == 0, $sformatf(
          "%0d blocks summed outside the settled training", unsettled_blocks));
    $display("coarse window, settle %0d, kind %0d: %0d blocks, last gain change at sample %0d",
             settle, kind, blocks_at_done, last_rf_change - packet_start);
    use_sync = 1'b0;
  endtask

  // Edges of the loop clock, with both instances compared in every cycle:
  // start values written while each loop is stopped and while it is frozen,
  // the IQ freeze and enable dropped for one beat in each update step, the DC
  // loop enabled in the beat after a block end, and AGC measurements killed by
  // clipping at several offsets. Every test starts with a reset in mid-block.
  task automatic wait_iq_step(int target, int limit);
    int waited;
    waited = 0;
    while (int'(u_dut.u_iq.step_q) != target && waited < limit) begin
      beat();
      waited++;
    end
    check(int'(u_dut.u_iq.step_q) == target, $sformatf("iq update step %0d not reached", target));
  endtask

  task automatic test_gate_edges();
    int killed;
    int waited;

    reset_all();
    source                 = SOURCE_GAUSS;
    amplitude              = 150.0;
    noise_sigma            = 5.0;
    imbalance_gain         = 10.0 ** (0.5 / 20.0);
    imbalance_phase        = 3.0 * PI / 180.0;
    true_dc_i              = 30;
    true_dc_q              = -20;
    sync_set.energy_thresh = 16'hFFFF;
    fe_set.iq_window       = 4'd0;
    run(300);
    fe_set.dc_i     = 12'sd37;
    fe_set.dc_q     = -12'sd21;
    fe_set.iq_gain  = 16'sd16000;
    fe_set.iq_phase = 16'sd300;
    run(100);
    check(fe_status.dc_i == 12'sd37 && fe_status.iq_gain == 16'sd16000,
          "start values written while stopped not applied");

    // DC enabled in the beat after a block end
    waited = 0;
    while (!u_dut.u_control.block_end && waited < 200) begin
      beat();
      waited++;
    end
    beat();
    fe_set.dc_en = 1'b1;
    fe_set.iq_en = 1'b1;
    run(64 * 12);

    // Start values written while frozen
    fe_set.dc_freeze = 1'b1;
    fe_set.iq_freeze = 1'b1;
    run(40);
    fe_set.dc_i    = 12'sd5;
    fe_set.iq_gain = 16'sd17000;
    run(200);
    fe_set.dc_freeze = 1'b0;
    fe_set.iq_freeze = 1'b0;

    // Freeze, then enable, dropped for one beat in each update step
    for (int drop = 0; drop < 2; drop++) begin
      for (int target = 0; target < 6; target++) begin
        if (target == 0) begin
          waited = 0;
          while (!u_dut.u_iq.take && waited < 64 * 40) begin
            beat();
            waited++;
          end
          check(u_dut.u_iq.take, "iq take not reached");
        end else begin
          wait_iq_step(target, 64 * 40);
        end
        if (drop == 0) fe_set.iq_freeze = 1'b1;
        else fe_set.iq_en = 1'b0;
        beat();
        fe_set.iq_freeze = 1'b0;
        fe_set.iq_en     = 1'b1;
        run(3);
      end
    end
    run(64 * 4);

    // AGC measurements killed by clipping at several offsets
    killed = 0;
    for (int offset = 0; offset < 8; offset++) begin
      agc_setup(8, 20);
      source      = SOURCE_GAUSS;
      amplitude   = 100.0;
      noise_sigma = 20.0;
      waited      = 0;
      while (!((u_dut.u_agc.state_q == AGC_COARSE || u_dut.u_agc.state_q == AGC_FINE)
               && u_dut.u_agc.fresh_count_q == 5'd10) && waited < 4000) begin
        beat();
        waited++;
      end
      check(waited < 4000, "AGC measurement not reached");
      run(offset);
      amplitude = 20000.0;
      for (int n = 0; n < 8; n++) begin
        beat();
        if (u_dut.u_agc.kill && (u_dut.u_agc.exponent_valid_q || u_dut.u_agc.level_valid_q)) begin
          killed++;
        end
      end
      amplitude = 100.0;
      run(200);
    end
    check(killed != 0, "no AGC measurement was killed by a clip step");
    $display("gate edges: %0d AGC measurements killed by clipping", killed);
  endtask

  // No step from the AGC's own change, a step from a real rise
  task automatic test_step_mask();
    reset_all();
    noise_sigma            = 4.0;
    sync_set.energy_thresh = 16'd1;
    fe_set.gain            = 6'd10;
    run(400);
    step_pulses = 0;
    fe_set.gain = 6'd30;
    run(600);
    check(step_pulses == 0, $sformatf("%0d power steps from a gain change", step_pulses));
    source    = SOURCE_GAUSS;
    amplitude = 20.0;
    run(64);
    check(step_pulses == 1, $sformatf("%0d power steps from a rise of 11 dB", step_pulses));

    // A rise 100 samples after a change, once the settled window is the
    // reference, still gives a step
    source      = SOURCE_NONE;
    fe_set.gain = 6'd10;
    run(600);
    step_pulses = 0;
    fe_set.gain = 6'd30;
    run(25);
    source = SOURCE_GAUSS;
    run(64);
    check(step_pulses == 1, $sformatf(
          "%0d power steps from a rise 100 samples after a gain change", step_pulses));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n           = 1'b0;
    in_valid        = 1'b0;
    fe_set          = '0;
    errors          = 0;
    compared_cycles = 0;
    stopped_cycles  = 0;
    gate_errors     = 0;
    for (int n = 0; n < 576; n++) begin
      pilot_i[n] = ($urandom % 2 == 0 ? 1.0 : -1.0) / $sqrt(2.0);
      pilot_q[n] = ($urandom % 2 == 0 ? 1.0 : -1.0) / $sqrt(2.0);
    end

    test_dc();
    test_iq_convergence();
    test_iq_packets();
    test_iq_loud_packets();
    test_dc_search();
    test_agc_steps();
    test_agc_worst(8);
    test_agc_worst(11);
    test_agc_release();
    test_agc_lone();
    test_agc_wake_hold();
    test_agc_false_alarm_hold();
    test_dc_agc_held();
    coarse_window(8, WEAK_RELEASE);
    coarse_window(8, CLIP_RELEASE);
    coarse_window(8, CLIP_FROZEN);
    coarse_window(11, WEAK_RELEASE);
    coarse_window(11, CLIP_RELEASE);
    coarse_window(11, CLIP_FROZEN);
    test_step_mask();
    test_gate_edges();

    check(stopped_cycles != 0, "the loop clock never stopped");
    $display(
      "front-end loops: loop clock stopped in %0d of %0d cycles, %0d differences from the open gate",
      stopped_cycles, compared_cycles, gate_errors);
    errors += gate_errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Same unit with its clock gate held open
  // ---------------------------------------------------------------------------
  logic                    open_out_valid;
  fe_beat_t                open_out_beat;
  logic                    open_energy_wake;
  logic                    open_power_step;
  logic       [GAIN_W-1:0] open_rf_gain;
  logic       [TIME_W-1:0] open_settle_stamp;
  fe_status_t              open_fe_status;

  ks_front_end #(
    .CFG(CFG_NOBUF)
  ) u_open (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_mode   (1'b1),
    .in_valid    (in_valid),
    .in_data     (in_data),
    .fe_set      (fe_set),
    .sync_set    (sync_set),
    .static_set  (static_set),
    .two_fp      (two_fp),
    .locked      (locked),
    .framing     (framing),
    .det_valid   (det_valid),
    .det_start   (det_start),
    .searching   (searching),
    .false_alarm (false_alarm),
    .det_dropped (det_dropped),
    .out_valid   (open_out_valid),
    .out_beat    (open_out_beat),
    .energy_wake (open_energy_wake),
    .power_step  (open_power_step),
    .rf_gain     (open_rf_gain),
    .settle_stamp(open_settle_stamp),
    .fe_status   (open_fe_status)
  );

  // Every output must equal that of the unit whose gate is held open. The
  // beat is compared while valid only, since the pipeline is not reset.
  always @(negedge clk) begin
    compared_cycles <= compared_cycles + 1;
    if (!u_dut.loop_en) stopped_cycles <= stopped_cycles + 1;
    if ({out_valid, energy_wake, power_step, rf_gain, settle_stamp, fe_status}
        !== {open_out_valid, open_energy_wake, open_power_step, open_rf_gain, open_settle_stamp,
             open_fe_status} || (out_valid && out_beat !== open_out_beat)) begin
      $error("front end: outputs differ from the unit with its clock gate open");
      gate_errors++;
    end
  end

endmodule
