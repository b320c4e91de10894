// =============================================================================
// tb_ofdm_pkg.sv
// Packet transmitter and channel models for sample-side tests
// =============================================================================
package tb_ofdm_pkg;

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE = 384.0e6;
  localparam int TRAINING_PERIOD = 16;
  localparam int TRAINING_REPEATS = 64;
  localparam int TRAINING_LEN = TRAINING_PERIOD * TRAINING_REPEATS;
  localparam int REF_LEN = ks_pkg::SYNC_REF_LEN;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  function automatic real uniform_range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  // ---------------------------------------------------------------------------
  // Inverse DFT, x_n = (1/sqrt(N)) sum_k X_k exp(j 2 pi k n / N)
  // ---------------------------------------------------------------------------
  function automatic void inverse_dft(input real re_in[], input real im_in[], output real re_out[],
                                      output real im_out[]);
    int  n;
    int  stages;
    int  j;
    real wr;
    real wi;
    real tr;
    real ti;
    real scale;

    n      = re_in.size();
    re_out = new[n];
    im_out = new[n];
    stages = $clog2(n);
    for (int i = 0; i < n; i++) begin
      j = 0;
      for (int b = 0; b < stages; b++) if (i[b]) j |= 1 << (stages - 1 - b);
      re_out[j] = re_in[i];
      im_out[j] = im_in[i];
    end
    for (int size = 2; size <= n; size *= 2) begin
      for (int start = 0; start < n; start += size) begin
        for (int k = 0; k < size / 2; k++) begin
          wr                     = $cos(2.0 * PI * k / size);
          wi                     = $sin(2.0 * PI * k / size);
          tr                     = wr * re_out[start+k+size/2] - wi * im_out[start+k+size/2];
          ti                     = wr * im_out[start+k+size/2] + wi * re_out[start+k+size/2];
          re_out[start+k+size/2] = re_out[start+k] - tr;
          im_out[start+k+size/2] = im_out[start+k] - ti;
          re_out[start+k]        = re_out[start+k] + tr;
          im_out[start+k]        = im_out[start+k] + ti;
        end
      end
    end
    scale = 1.0 / $sqrt(real'(n));
    for (int i = 0; i < n; i++) begin
      re_out[i] *= scale;
      im_out[i] *= scale;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Packet, doc/interface.rst Section 4
  // ---------------------------------------------------------------------------
  // Training, one or two full-pilot symbols, a header and data symbols. The
  // header and data symbols carry random QPSK on every subcarrier, which is
  // all that the sample side sees of them.
  class packet_model;
    int         n;
    int         prefix;
    bit         two_fp;
    int         nsym;
    int         training_len;
    real        re           [      $];
    real        im           [      $];
    logic [1:0] sync_ref     [REF_LEN];
    int         fp_body;

    function new(int n, int prefix, bit two_fp, int nsym, int training_len = TRAINING_LEN);
      this.n            = n;
      this.prefix       = prefix;
      this.two_fp       = two_fp;
      this.nsym         = nsym;
      this.training_len = training_len;
    endfunction

    // One OFDM symbol of random QPSK with its cyclic prefix
    function automatic void add_symbol(bit keep_reference);
      real bin_re [];
      real bin_im [];
      real body_re[];
      real body_im[];
      logic [31:0] tail = 32'h9e3779b9;
      bin_re = new[n];
      bin_im = new[n];
      for (int k = 0; k < n; k++) begin
        bin_re[k] = ($urandom_range(1) ? 1.0 : -1.0) / $sqrt(2.0);
        bin_im[k] = ($urandom_range(1) ? 1.0 : -1.0) / $sqrt(2.0);
      end
      inverse_dft(bin_re, bin_im, body_re, body_im);
      for (int i = n - prefix; i < n; i++) begin
        re.push_back(body_re[i]);
        im.push_back(body_im[i]);
      end
      // Reference entries from N on are random, as the design ignores them.
      // They come from a generator of their own, seeded by the body, so that
      // the stimulus is the same at every reference length.
      if (keep_reference) begin
        fp_body = re.size();
        for (int k = 0; k < n; k++) tail = tail * 32'd1664525 + 32'd1013904223 + (bin_re[k] > 0.0);
        for (int i = 0; i < REF_LEN; i++) begin
          if (i < n) begin
            sync_ref[i] = {body_im[i] < 0.0, body_re[i] < 0.0};
          end else begin
            tail        = tail * 32'd1664525 + 32'd1013904223;
            sync_ref[i] = tail[31:30];
          end
        end
      end
      for (int i = 0; i < n; i++) begin
        re.push_back(body_re[i]);
        im.push_back(body_im[i]);
      end
    endfunction

    // The full-pilot table is random QPSK, drawn once, so two full-pilot
    // symbols are the same symbol
    function automatic void build();
      int fp_start;
      int fp_len;
      re.delete();
      im.delete();
      for (int i = 0; i < training_len; i++) begin
        int m;
        m = i % TRAINING_PERIOD;
        re.push_back($cos(-PI * m * m / 16.0));
        im.push_back($sin(-PI * m * m / 16.0));
      end
      fp_start = re.size();
      add_symbol(1'b1);
      fp_len = re.size() - fp_start;
      if (two_fp) begin
        for (int i = 0; i < fp_len; i++) begin
          re.push_back(re[fp_start+i]);
          im.push_back(im[fp_start+i]);
        end
      end
      for (int s = 0; s <= nsym; s++) add_symbol(1'b0);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scenario stream
  // ---------------------------------------------------------------------------
  typedef struct {
    int  first;
    int  fp_body;
    real cfo_hz;
    real snr_db;
    int  n;
    int  prefix;
    bit  two_fp;
    int  length;
    int  span;
    bit  real_packet;
  } placed_t;

  // Clean signal, noise and ADC samples of a test run. The noise floor is
  // fixed, and each placed burst gets its power from its SNR.
  class stream_model;
    real     signal_re [$];
    real     signal_im [$];
    real     noise_rms;
    placed_t placed    [$];
    int      adc_i     [$];
    int      adc_q     [$];
    int      clipped;

    function new(real noise_rms);
      this.noise_rms = noise_rms;
      clipped        = 0;
    endfunction

    function automatic void silence(int samples);
      repeat (samples) begin
        signal_re.push_back(0.0);
        signal_im.push_back(0.0);
      end
    endfunction

    // Multipath taps given as delays and amplitudes, each with a random phase
    function automatic void place(packet_model packet, real snr_db, real cfo_hz, int delays[],
                                  real gains[], bit real_packet = 1'b1);
      real tap_re[];
      real tap_im[];
      real phase;

      tap_re = new[delays.size()];
      tap_im = new[delays.size()];
      foreach (delays[t]) begin
        phase     = uniform_range(0.0, 2.0 * PI);
        tap_re[t] = gains[t] * $cos(phase);
        tap_im[t] = gains[t] * $sin(phase);
      end
      place_taps(packet, snr_db, cfo_hz, delays, tap_re, tap_im, real_packet);
    endfunction

    // Multipath taps given as complex amplitudes, normalized to unit power.
    // The CFO is applied against the absolute sample index, so the CFO word
    // of the burst is cfo_hz / fs * 2^32.
    function automatic void place_taps(packet_model packet, real snr_db, real cfo_hz, int delays[],
                                       real tap_re[], real tap_im[], bit real_packet = 1'b1);
      real     power;
      real     amplitude;
      real     phase;
      real     y_re;
      real     y_im;
      int      first;
      int      span;
      placed_t p;

      power = 0.0;
      foreach (delays[t]) power += tap_re[t] * tap_re[t] + tap_im[t] * tap_im[t];
      amplitude = noise_rms * $pow(10.0, snr_db / 20.0) / $sqrt(power);
      span      = 0;
      foreach (delays[t]) if (delays[t] > span) span = delays[t];

      first = signal_re.size();
      silence(packet.re.size() + span);
      for (int i = 0; i < packet.re.size(); i++) begin
        foreach (delays[t]) begin
          y_re = packet.re[i] * tap_re[t] - packet.im[i] * tap_im[t];
          y_im = packet.re[i] * tap_im[t] + packet.im[i] * tap_re[t];
          signal_re[first+i+delays[t]] += amplitude * y_re;
          signal_im[first+i+delays[t]] += amplitude * y_im;
        end
      end
      for (int i = first; i < signal_re.size(); i++) begin
        phase        = 2.0 * PI * cfo_hz / SAMPLE_RATE * real'(i);
        y_re         = signal_re[i] * $cos(phase) - signal_im[i] * $sin(phase);
        y_im         = signal_re[i] * $sin(phase) + signal_im[i] * $cos(phase);
        signal_re[i] = y_re;
        signal_im[i] = y_im;
      end

      p.first       = first;
      p.fp_body     = first + packet.fp_body;
      p.cfo_hz      = cfo_hz;
      p.snr_db      = snr_db;
      p.n           = packet.n;
      p.prefix      = packet.prefix;
      p.two_fp      = packet.two_fp;
      p.length      = packet.re.size();
      p.span        = span + 1;
      p.real_packet = real_packet;
      placed.push_back(p);
    endfunction

    // Noise burst of the given power over the floor
    function automatic void burst(int samples, real snr_db);
      real amplitude;
      amplitude = noise_rms * $pow(10.0, snr_db / 20.0) / $sqrt(2.0);
      repeat (samples) begin
        signal_re.push_back(amplitude * gaussian());
        signal_im.push_back(amplitude * gaussian());
      end
    endfunction

    // A burst that repeats one random 16-sample pattern of unit power, at the
    // given power over the floor and with its own CFO
    function automatic void pattern(int samples, real snr_db, real cfo_hz = 0.0);
      real amplitude;
      real phase;
      real x_re;
      real x_im;
      real unit_re[TRAINING_PERIOD];
      real unit_im[TRAINING_PERIOD];
      amplitude = noise_rms * $pow(10.0, snr_db / 20.0) / $sqrt(2.0);
      for (int i = 0; i < TRAINING_PERIOD; i++) begin
        unit_re[i] = gaussian();
        unit_im[i] = gaussian();
      end
      for (int i = 0; i < samples; i++) begin
        phase = 2.0 * PI * cfo_hz / SAMPLE_RATE * real'(i);
        x_re  = unit_re[i%TRAINING_PERIOD];
        x_im  = unit_im[i%TRAINING_PERIOD];
        signal_re.push_back(amplitude * (x_re * $cos(phase) - x_im * $sin(phase)));
        signal_im.push_back(amplitude * (x_re * $sin(phase) + x_im * $cos(phase)));
      end
    endfunction

    // A DC offset at the given power over the floor, which then falls to
    // zero over fade samples
    function automatic void offset(int samples, real snr_db, int fade);
      real amplitude;
      real angle;
      real level;
      amplitude = noise_rms * $pow(10.0, snr_db / 20.0);
      angle     = uniform_range(0.0, 2.0 * PI);
      for (int i = 0; i < samples + fade; i++) begin
        level = i < samples ? 1.0 : real'(samples + fade - i) / real'(fade);
        signal_re.push_back(amplitude * level * $cos(angle));
        signal_im.push_back(amplitude * level * $sin(angle));
      end
    endfunction

    function automatic int to_adc(real value);
      int code;
      code = int'(value);
      if (code > 2047) begin
        code = 2047;
        clipped++;
      end
      if (code < -2048) begin
        code = -2048;
        clipped++;
      end
      return code;
    endfunction

    function automatic void digitize();
      real sigma;
      sigma = noise_rms / $sqrt(2.0);
      while (signal_re.size() % 4 != 0) silence(1);
      adc_i.delete();
      adc_q.delete();
      foreach (signal_re[i]) begin
        adc_i.push_back(to_adc(signal_re[i] + sigma * gaussian()));
        adc_q.push_back(to_adc(signal_im[i] + sigma * gaussian()));
      end
    endfunction
  endclass

  // CFO word of a frequency, 2^32 per cycle per sample
  function automatic longint cfo_word(real cfo_hz);
    return longint'(cfo_hz / SAMPLE_RATE * 4294967296.0);
  endfunction

  function automatic real word_to_hz(longint word);
    return real'(word) / 4294967296.0 * SAMPLE_RATE;
  endfunction

endpackage
