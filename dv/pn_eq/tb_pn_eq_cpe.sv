// =============================================================================
// tb_pn_eq_cpe.sv
// Equalizer and CPE unit together, end to end
// =============================================================================
module tb_pn_eq_cpe;
  import ks_pkg::*;

  parameter bit BUFFERED = 1'b0;

  localparam cfg_t CFG = BUFFERED ? CFG_BUF : CFG_NOBUF;
  localparam real PI = 3.14159265358979323846;
  localparam real UNIT = 4096.0;

  // Largest error vector of a delivered value, against the sent QPSK point.
  // The phase of each symbol is constant and steps by 0.05 rad, which the
  // interpolated trajectory follows only to within a part of a step.
  localparam real ERROR_LIMIT = 0.08;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  static_set_t                static_set;
  ctx_array_t                 ctx_state;
  occ_table_t                 occ_table;
  pilot_table_t               pilot_table;
  logic                       fft_valid;
  fft_beat_t                  fft_beat;
  logic                       coef_valid;
  coef_wr_t                   coef_wr;
  logic                       inv_valid;
  inv_wr_t                    inv_wr;
  logic                       avail_valid;
  logic                       avail_ready;
  sym_avail_t                 avail;
  logic                       pilot_req_valid;
  pilot_req_t                 pilot_req;
  logic                       pilot_rsp_valid;
  pilot_rsp_t                 pilot_rsp;
  logic                       release_valid;
  logic         [ENTRY_W-1:0] release_entry;
  logic                       traj_valid;
  logic                       traj_ready;
  traj_t                      traj;
  logic                       out_valid;
  logic                       out_ready;
  eq_beat_t                   out_beat;
  logic                       overflow_valid;
  logic         [  CTX_W-1:0] overflow_ctx;
  logic                       quality_valid;
  sym_desc_t                  quality_desc;
  quality_t                   quality;
  logic                       eq_busy;
  logic                       cpe_busy;

  ks_cpe_interp #(
    .CFG(CFG)
  ) u_cpe_interp (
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
    .busy           (cpe_busy)
  );

  ks_pn_eq #(
    .CFG(CFG)
  ) u_pn_eq (
    .clk            (clk),
    .rst_n          (rst_n),
    .static_set     (static_set),
    .ctx_state      (ctx_state),
    .occ_table      (occ_table),
    .pilot_table    (pilot_table),
    .fft_valid      (fft_valid),
    .fft_beat       (fft_beat),
    .coef_valid     (coef_valid),
    .coef_wr        (coef_wr),
    .inv_valid      (inv_valid),
    .inv_wr         (inv_wr),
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
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_beat       (out_beat),
    .overflow_valid (overflow_valid),
    .overflow_ctx   (overflow_ctx),
    .quality_valid  (quality_valid),
    .quality_desc   (quality_desc),
    .quality        (quality),
    .busy           (eq_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Packet
  // ---------------------------------------------------------------------------
  // Subcarrier k of symbol m is H_k x_k exp(j phi_m) in FFT units. The
  // estimator stand-in writes c_k = conj(H_k x_k) at the pilots and the exact
  // 1/H_k everywhere else.
  typedef struct {
    sym_desc_t desc;
    real       x_i[NMAX];
    real       x_q[NMAX];
  } sent_t;

  real    h_i         [NMAX];
  real    h_q         [NMAX];
  real    xp_i        [NMAX];
  real    xp_q        [NMAX];
  sent_t  sent_queue  [   $];
  int     errors;
  int     values;
  int     symbols_out;
  int     qualities;
  real    worst;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic real qpsk();
    return $urandom_range(1) ? $sqrt(0.5) : -$sqrt(0.5);
  endfunction

  function automatic logic signed [15:0] round16(real x);
    return 16'(longint'($floor(x + 0.5)));
  endfunction

  task automatic set_table(int log2n, int pilots);
    int size;
    int usable[$];
    size = 1 << log2n;
    occ_table = '0;
    for (int k = 1; k < size; k++) begin
      if (k < size / 2 - size / 8 || k > size / 2 + size / 8) usable.push_back(k);
    end
    foreach (usable[i]) occ_table[usable[i]].kind = SC_DATA;
    for (int p = 0; p < pilots; p++) begin
      int k;
      k = usable[(p*usable.size())/pilots+1];
      occ_table[k].kind = SC_PILOT;
      occ_table[k].pilot = PILOT_W'(p);
    end
    static_set             = '0;
    static_set.log2n       = 4'(log2n);
    static_set.pilot_count = 6'(pilots);
    for (int k = 0; k < NMAX; k++) begin
      real magnitude;
      real angle;
      magnitude = 600.0 + real'($urandom_range(1400));
      angle     = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
      h_i[k]    = magnitude * $cos(angle);
      h_q[k]    = magnitude * $sin(angle);
      xp_i[k]   = qpsk();
      xp_q[k]   = qpsk();
    end
    pilot_table = '0;
    for (int k = 0; k < size; k++) begin
      if (occ_table[k].kind == SC_PILOT) begin
        pilot_table[occ_table[k].pilot].position = SC_W'(k);
        pilot_table[occ_table[k].pilot].value    = {xp_q[k] < 0.0, xp_i[k] < 0.0};
      end
    end
  endtask

  // Coefficients and 1/H, as the estimator writes them
  task automatic write_channel(int ctx, int log2n);
    int size;
    size = 1 << log2n;
    for (int k = 0; k < size; k++) begin
      if (occ_table[k].kind == SC_PILOT) begin
        coef_valid    <= 1'b1;
        coef_wr.ctx   <= CTX_W'(ctx);
        coef_wr.pilot <= occ_table[k].pilot;
        coef_wr.coef.i <= round16(h_i[k] * xp_i[k] - h_q[k] * xp_q[k]);
        coef_wr.coef.q <= round16(-(h_i[k] * xp_q[k] + h_q[k] * xp_i[k]));
        coef_wr.last  <= 1'b0;
        @(posedge clk);
      end
    end
    coef_valid <= 1'b0;
    for (int j = 0; j < size / 4; j++) begin
      inv_valid   <= 1'b1;
      inv_wr.ctx  <= CTX_W'(ctx);
      inv_wr.beat <= BEAT_W'(j);
      inv_wr.last <= j == size / 4 - 1;
      for (int l = 0; l < LANES; l++) begin
        real power;
        int  k;
        k     = 4 * j + l;
        power = h_i[k] * h_i[k] + h_q[k] * h_q[k];
        inv_wr.entry[l] <= '0;
        if (occ_table[k].kind != SC_NULL) begin
          // 1/H = M 2^-(14+s) with s = 10 for channels of 600 to 2000
          inv_wr.entry[l].inv.mant.i <= round16(h_i[k] / power * 2.0 ** 24);
          inv_wr.entry[l].inv.mant.q <= round16(-h_q[k] / power * 2.0 ** 24);
          inv_wr.entry[l].inv.shift  <= 5'd10;
          inv_wr.entry[l].csi        <= 16'd4096;
        end
      end
      @(posedge clk);
    end
    inv_valid <= 1'b0;
  endtask

  task automatic send_symbol(int ctx, sym_kind_e kind, int index, int log2n, real phase);
    sent_t s;
    int    size;
    size           = 1 << log2n;
    s.desc.ctx     = CTX_W'(ctx);
    s.desc.kind    = kind;
    s.desc.index   = NSYM_W'(index);
    s.desc.backoff = '0;
    for (int k = 0; k < NMAX; k++) begin
      s.x_i[k] = occ_table[k].kind == SC_PILOT ? xp_i[k] : qpsk();
      s.x_q[k] = occ_table[k].kind == SC_PILOT ? xp_q[k] : qpsk();
    end
    if (kind != SYM_FULL_PILOT) sent_queue.push_back(s);
    for (int j = 0; j < size / 4; j++) begin
      fft_valid         <= 1'b1;
      fft_beat.beat     <= BEAT_W'(j);
      fft_beat.sop      <= j == 0;
      fft_beat.eop      <= j == size / 4 - 1;
      fft_beat.exponent <= '0;
      fft_beat.desc     <= s.desc;
      for (int l = 0; l < LANES; l++) begin
        int  k;
        real y_i;
        real y_q;
        k   = int'(bitrev(SC_W'(4 * j + l), 4'(log2n)));
        y_i = h_i[k] * s.x_i[k] - h_q[k] * s.x_q[k];
        y_q = h_i[k] * s.x_q[k] + h_q[k] * s.x_i[k];
        fft_beat.lane[l].i <= round16(y_i * $cos(phase) - y_q * $sin(phase));
        fft_beat.lane[l].q <= round16(y_i * $sin(phase) + y_q * $cos(phase));
      end
      @(posedge clk);
    end
    fft_valid <= 1'b0;
    repeat (size / 32) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      sent_t s;
      s = sent_queue[0];
      if (out_beat.desc != s.desc) begin
        $error("beat of index %0d, want %0d", out_beat.desc.index, s.desc.index);
        errors++;
      end
      for (int l = 0; l < LANES; l++) begin
        int  k;
        real e_i;
        real e_q;
        real e;
        k = 4 * int'(out_beat.beat) + l;
        if (occ_table[k].kind == SC_NULL) continue;
        e_i = real'(out_beat.lane[l].z.i) / UNIT - s.x_i[k];
        e_q = real'(out_beat.lane[l].z.q) / UNIT - s.x_q[k];
        e   = $sqrt(e_i * e_i + e_q * e_q);
        if (e > worst) worst = e;
        if (e > ERROR_LIMIT) begin
          $error("symbol %0d bin %0d: error vector %.3f", s.desc.index, k, e);
          errors++;
        end
        values++;
      end
      if (out_beat.eop) begin
        void'(sent_queue.pop_front());
        symbols_out++;
      end
    end
    if (rst_n && quality_valid) begin
      qualities++;
      if ($signed(quality.snr) < 16'sd25 * 16'sd256) begin
        $error("SNR estimate %0d of index %0d below 25 dB", $signed(quality.snr),
               quality_desc.index);
        errors++;
      end
    end
    if (rst_n && overflow_valid) begin
      $error("overflow");
      errors++;
    end
  end

  // Packet whose CPE walks away from that of the full-pilot symbol, its
  // header decoded at the end
  task automatic run_packet(int ctx, int log2n, int data_symbols, int q_half);
    real phase;
    set_table(log2n, 16);
    ctx_state[ctx]            <= '0;
    ctx_state[ctx].active     <= 1'b1;
    ctx_state[ctx].set.q_half <= 2'(q_half);
    @(posedge clk);
    send_symbol(ctx, SYM_FULL_PILOT, 0, log2n, 0.0);
    write_channel(ctx, log2n);
    ctx_state[ctx].coef_ready <= 1'b1;
    phase = 0.02;
    for (int m = 0; m <= data_symbols; m++) begin
      send_symbol(ctx, m == 0 ? SYM_HEADER : SYM_DATA, m, log2n, phase);
      phase = phase + (m % 3 == 2 ? -0.05 : 0.05);
    end
    ctx_state[ctx].hdr_done <= 1'b1;
    ctx_state[ctx].hdr_ok   <= 1'b1;
    ctx_state[ctx].nsym     <= NSYM_W'(data_symbols);
    while (sent_queue.size() != 0 || eq_busy || cpe_busy) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  initial begin
    rst_n            = 1'b0;
    static_set       = '0;
    ctx_state        = '0;
    occ_table        = '0;
    pilot_table      = '0;
    fft_valid        = 1'b0;
    fft_beat         = '0;
    coef_valid       = 1'b0;
    coef_wr          = '0;
    inv_valid        = 1'b0;
    inv_wr           = '0;
    out_ready        = 1'b1;
    errors           = 0;
    values           = 0;
    symbols_out      = 0;
    qualities        = 0;
    worst            = 0.0;
    cycle            = 0;
    static_set.log2n = 4'd6;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    run_packet(0, 6, 6, 2);
    run_packet(1, 9, 3, 1);
    run_packet(0, 7, 1, 0);

    if (qualities != symbols_out || symbols_out != 13) begin
      $error("%0d symbols out and %0d quality results, want 13 each", symbols_out, qualities);
      errors++;
    end
    $display("checked %0d values of %0d symbols, worst error vector %.4f", values, symbols_out,
             worst);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $error("timeout");
    $finish;
  end

endmodule
