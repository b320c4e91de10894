// =============================================================================
// tb_cpe_interp.sv
// CPE and interpolator testbench against a real-valued model
// =============================================================================
module tb_cpe_interp;
  import ks_pkg::*;

  parameter bit BUFFERED = 1'b0;

  localparam cfg_t CFG = BUFFERED ? CFG_BUF : CFG_NOBUF;
  localparam real PI = 3.14159265358979323846;
  localparam real COMP_SCALE = 16384.0;

  // Component tolerance in Q1.14 LSBs. The model takes the CPE rounded to the
  // 16-bit angle, and the design's vectoring may land one LSB away from it,
  // which moves a unit component by 1.6 LSBs. The rest is table, product and
  // rotator rounding.
  localparam real COMP_TOL = 5.0;

  // A flat trajectory from noise-free pilots: the pilots' own rounding moves
  // the CPE by about one angle LSB, 1.6 LSB of Q1.14.
  localparam real FLAT_TOL = 6.0;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                      clk;
  logic                      rst_n;
  static_set_t               static_set;
  ctx_array_t                ctx_state;
  logic                      avail_valid;
  logic                      avail_ready;
  sym_avail_t                avail;
  logic                      pilot_req_valid;
  pilot_req_t                pilot_req;
  logic                      pilot_rsp_valid;
  pilot_rsp_t                pilot_rsp;
  logic                      release_valid;
  logic        [ENTRY_W-1:0] release_entry;
  logic                      traj_valid;
  logic                      traj_ready;
  traj_t                     traj;
  logic                      busy;

  ks_cpe_interp #(
    .CFG(CFG)
  ) dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .static_set     (static_set),
    .ctx_state      (ctx_state),
    .avail_valid    (avail_valid),
    .avail_ready    (avail_ready),
    .avail          (avail),
    .pilot_req_valid(pilot_req_valid),
    .pilot_req      (pilot_req),
    .pilot_rsp_valid(pilot_rsp_valid),
    .pilot_rsp      (pilot_rsp),
    .release_valid  (release_valid),
    .release_entry  (release_entry),
    .traj_valid     (traj_valid),
    .traj_ready     (traj_ready),
    .traj           (traj),
    .busy           (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  typedef struct {
    sym_desc_t desc;
    int        entry;
    real       comp_i[PN_TAPS];
    real       comp_q[PN_TAPS];
    int        q_half;
    longint    offered;
  } expect_t;

  function automatic real wrap(real x);
    while (x >= PI) x -= 2.0 * PI;
    while (x < -PI) x += 2.0 * PI;
    return x;
  endfunction

  // Angle of sum r_k c_k over the pilots, rounded to the 16-bit binary angle
  function automatic real cpe_of(bin_t pilots[PILOT_MAX], bin_t coefs[PILOT_MAX], int count);
    real sum_i;
    real sum_q;
    real angle;
    longint word;
    sum_i = 0.0;
    sum_q = 0.0;
    for (int k = 0; k < count; k++) begin
      sum_i += real'(pilots[k].i) * real'(coefs[k].i) - real'(pilots[k].q) * real'(coefs[k].q);
      sum_q += real'(pilots[k].i) * real'(coefs[k].q) + real'(pilots[k].q) * real'(coefs[k].i);
    end
    angle = $atan2(sum_q, sum_i);
    word  = longint'($floor(angle / (2.0 * PI) * 65536.0 + 0.5));
    return wrap(2.0 * PI * real'(word) / 65536.0);
  endfunction

  // Trajectory of one window, from the CPEs at the previous, current and next
  // midpoints (unwrapped), with the weights of the interpolation
  function automatic real theta_at(int n, int size, int prefix, real phi_prev, real phi_cur,
                                   real phi_next, bit use_next);
    real period;
    real w_prev;
    real w_cur;
    real w_next;
    period = real'(size + prefix);
    w_prev = 0.0;
    w_next = 0.0;
    if (n < size / 2) w_prev = real'(size / 2 - n) / period;
    else if (use_next) w_next = real'(n - size / 2) / period;
    w_cur = 1.0 - w_prev - w_next;
    return w_prev * phi_prev + w_cur * phi_cur + w_next * phi_next;
  endfunction

  // Direct DFT of exp(j theta(n)) at bins -2..2
  function automatic void components(int size, int prefix, real phi_prev, real phi_cur,
                                     real phi_next, bit use_next, output real re[PN_TAPS],
                                     output real im[PN_TAPS]);
    real theta;
    real angle;
    for (int t = 0; t < PN_TAPS; t++) begin
      re[t] = 0.0;
      im[t] = 0.0;
      for (int n = 0; n < size; n++) begin
        theta = theta_at(n, size, prefix, phi_prev, phi_cur, phi_next, use_next);
        angle = theta - 2.0 * PI * real'(t - 2) * real'(n) / real'(size);
        re[t] += $cos(angle);
        im[t] += $sin(angle);
      end
      re[t] /= real'(size);
      im[t] /= real'(size);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pilot buffer stand-in
  // ---------------------------------------------------------------------------
  bin_t       pilot_store  [PILOT_SYMBOLS][PILOT_MAX];
  bin_t       coef_store   [     CONTEXTS][PILOT_MAX];
  pilot_req_t req_d1;
  pilot_req_t req_d2;
  logic       req_valid_d1;
  logic       req_valid_d2;

  always @(posedge clk) begin
    req_valid_d1 <= rst_n && pilot_req_valid;
    req_valid_d2 <= req_valid_d1;
    req_d1       <= pilot_req;
    req_d2       <= req_d1;
  end

  always_comb begin
    pilot_rsp_valid = req_valid_d2;
    pilot_rsp       = 'x;
    if (req_valid_d2) begin
      for (int l = 0; l < LANES; l++) begin
        pilot_rsp.pilot[l] = pilot_store[req_d2.entry][4*req_d2.group+l];
        pilot_rsp.coef[l]  = coef_store[req_d2.ctx][4*req_d2.group+l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus queues and checking
  // ---------------------------------------------------------------------------
  typedef struct {
    sym_avail_t avail;
    bin_t       pilots[PILOT_MAX];
  } offer_t;

  offer_t  offer_queue  [       $];
  expect_t expect_queue [       $];
  int      release_queue[       $];
  longint  cycle;
  int      errors;
  int      checked;
  real     worst;
  longint  hdr_cycle    [CONTEXTS];
  bit      hold_data    [CONTEXTS];
  int      next_entry;
  longint  accept_cycle [       $];
  longint  traj_cycle   [       $];
  int      int_sizes    [       2] = '{6, 9};
  real     flat_angle;

  always @(posedge clk) cycle <= cycle + 1;

  // Avail offers in order. A symbol's pilots go into its entry when it is
  // offered, because entries are reused around the ring.
  always @(posedge clk) begin
    if (!rst_n) begin
      avail_valid <= 1'b0;
    end else begin
      if (avail_valid && avail_ready) begin
        void'(offer_queue.pop_front());
        accept_cycle.push_back(cycle);
      end
      if (offer_queue.size() > 0) begin
        avail_valid <= 1'b1;
        avail       <= offer_queue[0].avail;
        for (int k = 0; k < PILOT_MAX; k++) begin
          pilot_store[offer_queue[0].avail.entry][k] <= offer_queue[0].pilots[k];
        end
      end else begin
        avail_valid <= 1'b0;
      end
    end
  end

  // Releases come back in avail order
  always @(posedge clk) begin
    if (rst_n && release_valid) begin
      if (release_queue.size() == 0) begin
        $error("release of entry %0d with none outstanding", release_entry);
        errors++;
      end else begin
        int want;
        want = release_queue.pop_front();
        if (int'(release_entry) != want) begin
          $error("release of entry %0d, want %0d", release_entry, want);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && traj_valid && traj_ready) begin
      expect_t e;
      real     err;
      traj_cycle.push_back(cycle);
      if (expect_queue.size() == 0) begin
        $error("trajectory with none expected");
        errors++;
      end else begin
        e = expect_queue.pop_front();
        if (traj.desc != e.desc) begin
          $error("trajectory of ctx %0d kind %0d index %0d, want ctx %0d kind %0d index %0d",
                 traj.desc.ctx, traj.desc.kind, traj.desc.index, e.desc.ctx, e.desc.kind,
                 e.desc.index);
          errors++;
        end
        if (BUFFERED && e.desc.kind == SYM_DATA && !hold_data[e.desc.ctx] &&
            cycle <= hdr_cycle[e.desc.ctx]) begin
          $error("data symbol %0d left before its header was decoded", e.desc.index);
          errors++;
        end
        for (int t = 0; t < PN_TAPS; t++) begin
          if (t - 2 > e.q_half || 2 - t > e.q_half) begin
            if (traj.comp[t] != '0) begin
              $error("unused tap %0d is (%0d, %0d)", t - 2, traj.comp[t].i, traj.comp[t].q);
              errors++;
            end
          end else begin
            err = real'(traj.comp[t].i) - COMP_SCALE * e.comp_i[t];
            if (err < 0.0) err = -err;
            if (err > worst) worst = err;
            if (err > COMP_TOL) begin
              $error("symbol %0d tap %0d: I %0d, want %.2f", e.desc.index, t - 2, traj.comp[t].i,
                     COMP_SCALE * e.comp_i[t]);
              errors++;
            end
            err = real'(traj.comp[t].q) - COMP_SCALE * e.comp_q[t];
            if (err < 0.0) err = -err;
            if (err > worst) worst = err;
            if (err > COMP_TOL) begin
              $error("symbol %0d tap %0d: Q %0d, want %.2f", e.desc.index, t - 2, traj.comp[t].q,
                     COMP_SCALE * e.comp_q[t]);
              errors++;
            end
          end
        end
        // The header ramps up from the reference angle 0, so only data symbols
        // are flat
        if (flat_angle > -4.0 && e.desc.kind == SYM_DATA) check_flat(traj.comp);
        checked++;
      end
    end
  end

  // Flat trajectory, checked without the DFT model: P_0 = exp(j phi)
  function automatic void check_flat(bin_t [PN_TAPS-1:0] comp);
    real want_i;
    real want_q;
    want_i = COMP_SCALE * $cos(flat_angle);
    want_q = COMP_SCALE * $sin(flat_angle);
    for (int t = 0; t < PN_TAPS; t++) begin
      real err_i;
      real err_q;
      err_i = real'(comp[t].i) - (t == 2 ? want_i : 0.0);
      err_q = real'(comp[t].q) - (t == 2 ? want_q : 0.0);
      if (err_i * err_i + err_q * err_q > FLAT_TOL * FLAT_TOL) begin
        $error("flat trajectory: tap %0d is (%0d, %0d)", t - 2, comp[t].i, comp[t].q);
        errors++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Packet builder
  // ---------------------------------------------------------------------------
  // A packet is a header and data symbols. Each gets pilots whose correlation
  // with the coefficients points at the wanted CPE, plus noise.
  typedef struct {
    int  ctx;
    int  data_symbols;
    int  q_half;
    int  framed_last;   // -1 while framing goes on
    bit  aborted;
    real noise;
    real cpe[$];
  } packet_t;

  function automatic bin_t to_bin(real i, real q);
    bin_t b;
    b.i = 16'(longint'($floor(i + 0.5)));
    b.q = 16'(longint'($floor(q + 0.5)));
    return b;
  endfunction

  task automatic load_coefs(int ctx);
    for (int k = 0; k < PILOT_MAX; k++) begin
      real magnitude;
      real angle;
      magnitude = 1000.0 + real'($urandom_range(7000));
      angle = 2.0 * PI * real'($urandom_range(65535)) / 65536.0;
      coef_store[ctx][k] = to_bin(magnitude * $cos(angle), magnitude * $sin(angle));
    end
  endtask

  // Expected components of every symbol of a packet, queued in order
  task automatic queue_packet(packet_t p);
    int size;
    int prefix;
    int count;
    real phi[$];
    real phi_prev;
    real re[PN_TAPS];
    real im[PN_TAPS];
    int symbols;

    size    = 1 << static_set.log2n;
    prefix  = static_set.cp_quarter ? size / 4 : size / 8;
    count   = int'(static_set.pilot_count);
    symbols = p.data_symbols + 1;

    // Pilots and their measured CPE
    for (int m = 0; m < symbols; m++) begin
      bin_t pilots[PILOT_MAX];
      real amplitude;
      amplitude = 2000.0 + real'($urandom_range(8000));
      for (int k = 0; k < PILOT_MAX; k++) begin
        real c_angle;
        real angle;
        real noise_i;
        real noise_q;
        c_angle = $atan2(real'(coef_store[p.ctx][k].q), real'(coef_store[p.ctx][k].i));
        angle = p.cpe[m] - c_angle;
        noise_i = p.noise * (real'($urandom_range(1000)) / 500.0 - 1.0);
        noise_q = p.noise * (real'($urandom_range(1000)) / 500.0 - 1.0);
        pilots[k] = to_bin(amplitude * $cos(angle) + noise_i, amplitude * $sin(angle) + noise_q);
      end
      // Unwrapped against the previous CPE of the packet
      phi_prev = m == 0 ? 0.0 : phi[m-1];
      phi.push_back(phi_prev + wrap(cpe_of(pilots, coef_store[p.ctx], count) - phi_prev));

      begin
        offer_t o;
        o.avail.desc.ctx     = CTX_W'(p.ctx);
        o.avail.desc.kind    = m == 0 ? SYM_HEADER : SYM_DATA;
        o.avail.desc.index   = NSYM_W'(m);
        o.avail.desc.backoff = '0;
        o.avail.entry        = ENTRY_W'(next_entry);
        o.avail.exponent     = '0;
        o.pilots             = pilots;
        offer_queue.push_back(o);
        release_queue.push_back(next_entry);
      end
      next_entry = (next_entry + 1) % PILOT_SYMBOLS;
    end

    // Second-half rule of each symbol
    for (int m = 0; m < symbols; m++) begin
      expect_t e;
      bit      use_next;
      real     phi_next;
      use_next = BUFFERED && !p.aborted && m < p.data_symbols &&
        !(p.framed_last >= 0 && m >= p.framed_last);
      phi_next = m + 1 < symbols ? phi[m+1] : phi[m];
      components(size, prefix, m == 0 ? 0.0 : phi[m-1], phi[m], phi_next, use_next, re, im);
      e.desc.ctx     = CTX_W'(p.ctx);
      e.desc.kind    = m == 0 ? SYM_HEADER : SYM_DATA;
      e.desc.index   = NSYM_W'(m);
      e.desc.backoff = '0;
      e.entry        = 0;
      e.q_half       = p.q_half;
      e.offered      = 0;
      for (int t = 0; t < PN_TAPS; t++) begin
        e.comp_i[t] = re[t];
        e.comp_q[t] = im[t];
      end
      expect_queue.push_back(e);
    end
  endtask

  // Context settings for one packet. The header result comes later.
  task automatic open_context(packet_t p);
    ctx_state[p.ctx]              <= '0;
    ctx_state[p.ctx].active       <= 1'b1;
    ctx_state[p.ctx].set.q_half   <= 2'(p.q_half);
    ctx_state[p.ctx].coef_ready   <= 1'b1;
    ctx_state[p.ctx].aborted      <= p.aborted;
    ctx_state[p.ctx].framing_done <= p.framed_last >= 0;
    ctx_state[p.ctx].last_framed  <= NSYM_W'(p.framed_last < 0 ? 0 : p.framed_last);
    hdr_cycle[p.ctx] = 64'h7fff_ffff_ffff_ffff;
    hold_data[p.ctx] = p.aborted;
  endtask

  task automatic decode_header(packet_t p, int nsym);
    ctx_state[p.ctx].hdr_done <= 1'b1;
    ctx_state[p.ctx].hdr_ok   <= 1'b1;
    ctx_state[p.ctx].nsym     <= NSYM_W'(nsym);
    hdr_cycle[p.ctx] = cycle;
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (offer_queue.size() == 0 && expect_queue.size() == 0 && !busy && !avail_valid) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic set_size(int log2n, bit quarter, int pilots);
    static_set.log2n       <= 4'(log2n);
    static_set.cp_quarter  <= quarter;
    static_set.pilot_count <= 6'(pilots);
    @(posedge clk);
  endtask

  function automatic packet_t make_packet(int ctx, int data_symbols, int q_half, real start,
                                          real step_range);
    packet_t p;
    real     angle;
    p.ctx          = ctx;
    p.data_symbols = data_symbols;
    p.q_half       = q_half;
    p.framed_last  = -1;
    p.aborted      = 1'b0;
    p.noise        = 50.0;
    angle          = start;
    for (int m = 0; m <= data_symbols; m++) begin
      p.cpe.push_back(wrap(angle));
      angle += step_range * (2.0 * real'($urandom_range(1000)) / 1000.0 - 1.0);
    end
    return p;
  endfunction

  // Runs one packet through with its header decoded after a delay
  task automatic run_packet(packet_t p, int header_delay);
    open_context(p);
    @(posedge clk);
    queue_packet(p);
    repeat (header_delay) @(posedge clk);
    decode_header(p, p.data_symbols);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // CPE steps across +-pi: each step is below pi, but the angles wrap
  task automatic scenario_unwrap();
    packet_t p;
    foreach (int_sizes[i]) begin
      set_size(int_sizes[i], 1'b0, 16);
      p = make_packet(0, 6, 2, 2.9, 0.0);
      p.cpe.delete();
      p.cpe.push_back(2.9);
      p.cpe.push_back(-3.0);
      p.cpe.push_back(2.8);
      p.cpe.push_back(-2.6);
      p.cpe.push_back(-0.5);
      p.cpe.push_back(2.2);
      p.cpe.push_back(-1.3);
      run_packet(p, 40);
    end
    $display("unwrap: done");
  endtask

  // Random trajectories at every size, prefix and Q
  task automatic scenario_random();
    packet_t p;
    for (int log2n = 6; log2n <= 9; log2n++) begin
      for (int quarter = 0; quarter < 2; quarter++) begin
        set_size(log2n, 1'(quarter), 4 + int'($urandom_range(28)));
        for (int q_half = 0; q_half <= 2; q_half++) begin
          p = make_packet(
            int'($urandom_range(
              1
            )),
            3,
            q_half,
            2.0 * PI * real'($urandom_range(
              1000
            )) / 1000.0 - PI,
            1.2
          );
          run_packet(p, 30);
        end
      end
    end
    $display("random: done");
  endtask

  // With equal CPEs the trajectory is flat: component 0 is exp(j phi) and
  // the others vanish, which shows that the weights sum to one and the
  // trajectory meets the CPE at the midpoint.
  task automatic scenario_flat();
    packet_t p;
    foreach (int_sizes[i]) begin
      set_size(int_sizes[i], 1'b1, 8);
      p = make_packet(1, 4, 2, 1.1, 0.0);
      p.noise = 0.0;
      flat_angle = 1.1;
      run_packet(p, 20);
      flat_angle = -10.0;
    end
    $display("flat: done");
  endtask

  // Buffered rules: packets of one and two data symbols with the next packet
  // close behind, a truncated packet, an aborted one and a late header
  task automatic scenario_rules();
    packet_t first;
    packet_t second;
    packet_t p;
    set_size(6, 1'b0, 16);

    for (int data = 1; data <= 2; data++) begin
      first  = make_packet(0, data, 2, 0.3, 1.0);
      second = make_packet(1, 3, 1, -2.0, 1.0);
      open_context(first);
      open_context(second);
      @(posedge clk);
      queue_packet(first);
      queue_packet(second);
      repeat (200) @(posedge clk);
      decode_header(first, data);
      repeat (50) @(posedge clk);
      decode_header(second, 3);
      wait_idle();
    end

    // Framing stopped after data symbol 2 of a longer packet
    p = make_packet(0, 2, 2, -1.0, 1.0);
    p.framed_last = 2;
    open_context(p);
    @(posedge clk);
    queue_packet(p);
    repeat (100) @(posedge clk);
    decode_header(p, 5);
    wait_idle();

    // Framing stopped right after the header
    p = make_packet(1, 0, 2, 2.5, 1.0);
    p.framed_last = 0;
    run_packet(p, 10);

    // Aborted context: no symbol waits
    p = make_packet(0, 3, 2, 0.7, 1.0);
    p.aborted = 1'b1;
    open_context(p);
    @(posedge clk);
    queue_packet(p);
    wait_idle();
    $display("rules: done");
  endtask

  // One symbol offered every 18 cycles at N = 64, C = 8 must keep pace, and
  // back-to-back offers show the margin
  task automatic scenario_throughput();
    packet_t p;
    longint  first_accept;
    longint  last_accept;
    int      symbols;
    set_size(6, 1'b0, 16);
    p = make_packet(0, 60, 2, 0.0, 0.8);
    open_context(p);
    @(posedge clk);
    decode_header(p, 60);
    accept_cycle.delete();
    traj_cycle.delete();
    queue_packet(p);
    wait_idle();
    symbols = p.data_symbols + 1;
    first_accept = accept_cycle[0];
    last_accept = accept_cycle[symbols-1];
    $display("throughput: %0d symbols accepted in %0d cycles, %.1f cycles per symbol", symbols,
             last_accept - first_accept, real'(last_accept - first_accept) / real'(symbols - 1));
    $display("throughput: trajectories every %.1f cycles",
             real'(traj_cycle[symbols-1] - traj_cycle[0]) / real'(symbols - 1));
    if (real'(traj_cycle[symbols-1] - traj_cycle[0]) / real'(symbols - 1) > 18.0) begin
      $error("trajectories slower than one per 18 cycles");
      errors++;
    end
  endtask

  // Latency from avail to trajectory of a lone symbol
  task automatic scenario_latency(int log2n, int pilots, int q_half, output longint cycles);
    packet_t p;
    set_size(log2n, 1'b0, pilots);
    p = make_packet(0, 0, q_half, 0.4, 0.0);
    p.framed_last = 0;
    accept_cycle.delete();
    traj_cycle.delete();
    open_context(p);
    @(posedge clk);
    queue_packet(p);
    wait_idle();
    cycles = traj_cycle[0] - accept_cycle[0];
    $display("latency: N=%0d, %0d pilots, Q=%0d: %0d cycles from avail to trajectory", 1 << log2n,
             pilots, 2 * q_half, cycles);
  endtask

  // The taps that Q leaves at zero are not computed, two cycles each, and
  // 16 pilots at Q = 4 take at most 70 cycles
  task automatic scenario_latencies();
    longint full;
    longint cycles;
    scenario_latency(9, 32, 2, cycles);
    for (int log2n = 6; log2n <= 9; log2n += 3) begin
      scenario_latency(log2n, 16, 2, full);
      if (full > 70) begin
        $error("%0d cycles from avail to trajectory at Q=4, want at most 70", full);
        errors++;
      end
      for (int q_half = 0; q_half < 2; q_half++) begin
        scenario_latency(log2n, 16, q_half, cycles);
        if (cycles != full - 4 * (2 - q_half)) begin
          $error("Q=%0d takes %0d cycles against %0d at Q=4", 2 * q_half, cycles, full);
          errors++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n       = 1'b0;
    avail_valid = 1'b0;
    traj_ready  = 1'b1;
    static_set  = '0;
    ctx_state   = '0;
    cycle       = 0;
    errors      = 0;
    checked     = 0;
    worst       = 0.0;
    next_entry  = 0;
    flat_angle  = -10.0;
    for (int c = 0; c < CONTEXTS; c++) begin
      hdr_cycle[c] = 0;
      hold_data[c] = 1'b0;
    end
    load_coefs(0);
    load_coefs(1);
    static_set.log2n       = 4'd6;
    static_set.pilot_count = 6'd16;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    scenario_latencies();
    scenario_unwrap();
    scenario_flat();
    scenario_random();
    scenario_rules();
    scenario_throughput();

    // Backpressure on the trajectory port
    fork
      begin
        packet_t p;
        set_size(7, 1'b1, 12);
        p = make_packet(0, 8, 2, 0.0, 1.5);
        run_packet(p, 60);
      end
      begin
        while (busy || offer_queue.size() != 0 || expect_queue.size() != 0) begin
          @(posedge clk);
          traj_ready <= $urandom_range(3) == 0;
        end
      end
    join
    traj_ready <= 1'b1;
    wait_idle();

    if (expect_queue.size() != 0 || release_queue.size() != 0) begin
      $error("%0d trajectories and %0d releases missing", expect_queue.size(),
             release_queue.size());
      errors++;
    end
    $display("checked %0d trajectories, worst component error %.2f LSB", checked, worst);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $error("timeout");
    $finish;
  end

endmodule
