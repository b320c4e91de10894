// =============================================================================
// ks_joint_est.sv
// Joint channel and phase-noise estimator
// =============================================================================
module ks_joint_est
  import ks_pkg::*;
  import ks_joint_est_pkg::*;
#(
  parameter cfg_t CFG = CFG_NOBUF
) (
  input  logic         clk,
  input  logic         rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // Only N, the back-off and the pilot count of the static settings apply here
  input  static_set_t  static_set,
  // verilator lint_on UNUSEDSIGNAL
  input  ctx_array_t   ctx_state,
  input  fp_table_t    fp_table,
  input  occ_table_t   occ_table,
  input  pilot_table_t pilot_table,
  input  logic         frame_valid,
  input  frame_beat_t  frame_beat,
  input  logic         fft_valid,
  input  fft_beat_t    fft_beat,
  output logic         coef_valid,
  output coef_wr_t     coef_wr,
  output logic         inv_valid,
  output inv_wr_t      inv_wr,
  output logic         busy
);

  // The datapath is sized for the package's largest symbol and component count
  if (CFG.nmax != NMAX || CFG.qmax != QMAX) begin : g_size_check
    $error("ks_joint_est: built for N up to %0d and Q up to %0d", NMAX, QMAX);
  end

  typedef enum logic [3:0] {
    S_IDLE    = 4'd0,
    S_INPUT   = 4'd1,
    S_WINDOW  = 4'd2,
    S_GRAM    = 4'd3,
    S_SOLVE   = 4'd4,
    S_TAPS    = 4'd5,
    S_CHANNEL = 4'd6,
    S_COEF    = 4'd7,
    S_INVERSE = 4'd8
  } state_e;

  state_e state;

  // ---------------------------------------------------------------------------
  // Symbol selection
  // ---------------------------------------------------------------------------
  // The estimate runs on the context's last full-pilot symbol
  logic   start;
  logic   target_frame;

  assign target_frame = frame_valid && frame_beat.sop && frame_beat.desc.kind == SYM_FULL_PILOT
                        && frame_beat.desc.index == NSYM_W'(ctx_state[frame_beat.desc.ctx].set.two_fp);
  assign start = state == S_IDLE && target_frame;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  sym_desc_t             desc_q;
  logic      [      3:0] log2n_q;
  logic      [      1:0] qhalf_q;
  logic      [      2:0] wlog_q;
  logic      [TAP_W-1:0] taps_q;
  logic      [      5:0] pilots_q;
  logic      [      8:0] window;
  logic      [      2:0] window_log;
  logic      [      2:0] window_cap;
  // verilator lint_off UNUSEDSIGNAL
  // The modulation and LLR scale of the packet settings belong to the back end
  pkt_set_t              pkt;
  // verilator lint_on UNUSEDSIGNAL

  assign pkt    = ctx_state[frame_beat.desc.ctx].set;
  assign window = 9'(pkt.chan_len) + 9'(static_set.backoff);

  // The transform size is the window rounded up to a power of two, at least
  // 32 and N / 8 and at most N / 2 and 128. With W >= N / 8 every tap outside
  // the span is a turn of a multiple of pi/4 away from one inside it.
  always_comb begin
    window_cap = static_set.log2n > 4'd8 ? 3'd7 : 3'(static_set.log2n - 4'd1);
    window_log = static_set.log2n > 4'd8 ? 3'(static_set.log2n - 4'd3) : 3'(WLOG_MIN);
    for (int w = WLOG_MIN + 1; w <= WLOG_MAX; w++) begin
      if (window > 9'(1 << (w - 1))) window_log = 3'(w);
    end
    if (window_log > window_cap) window_log = window_cap;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q   <= '0;
      log2n_q  <= 4'd6;
      qhalf_q  <= '0;
      wlog_q   <= 3'(WLOG_MIN);
      taps_q   <= 8'd1;
      pilots_q <= '0;
    end else if (start) begin
      desc_q   <= frame_beat.desc;
      log2n_q  <= static_set.log2n;
      qhalf_q  <= pkt.q_half > 2'd2 ? 2'd2 : pkt.q_half;
      wlog_q   <= window_log;
      pilots_q <= static_set.pilot_count;
      if (window == '0) taps_q <= 8'd1;
      else if (window > 9'(1 << window_log)) taps_q <= 8'(1 << window_log);
      else taps_q <= 8'(window);
    end
  end

  // ---------------------------------------------------------------------------
  // Power profile
  // ---------------------------------------------------------------------------
  logic                 frame_active;
  logic                 frame_take;
  logic    [BEAT_W-1:0] frame_count;
  g_cplx_t [    LAGS:0] lag;
  logic                 power_idle;

  assign frame_take = frame_valid && (start || (frame_active && frame_beat.desc == desc_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active <= 1'b0;
      frame_count  <= '0;
    end else begin
      if (start) frame_active <= 1'b1;
      if (frame_take) begin
        frame_count <= frame_count + 1'b1;
        if (frame_beat.eop) frame_active <= 1'b0;
      end
      if (start) frame_count <= 7'd1;
    end
  end

  ks_joint_est_power u_power (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (start),
    .in_valid(frame_take),
    .in_lanes(frame_beat.lane),
    .in_beat (start ? '0 : frame_count),
    .log2n   (start ? static_set.log2n : log2n_q),
    .lag     (lag),
    .idle    (power_idle)
  );

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  logic             capture_active;
  logic             capture_take;
  logic             capture_first;
  logic [ BEAT_W:0] captured;
  logic [EXP_W-1:0] exponent_q;

  assign capture_take  = fft_valid && capture_active && fft_beat.desc == desc_q;
  assign capture_first = capture_take && fft_beat.sop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_active <= 1'b0;
      captured       <= '0;
      exponent_q     <= '0;
    end else begin
      if (start) begin
        capture_active <= 1'b1;
        captured       <= '0;
      end else if (capture_take) begin
        captured <= captured + 1'b1;
        if (fft_beat.eop) capture_active <= 1'b0;
      end
      if (capture_first) exponent_q <= fft_beat.exponent;
    end
  end

  // ---------------------------------------------------------------------------
  // Projection scale
  // ---------------------------------------------------------------------------
  // The projections are bounded by N g sqrt(G0), G0 the symbol's energy.
  // They are stored scaled by 2^-scale, which keeps that bound below 2^16.
  logic        [            5:0] energy_lead;
  logic                          energy_zero;
  logic                          scale_step;
  logic        [    SCALE_W-1:0] scale_q;
  logic signed [LAG_SHIFT_W-1:0] lag_shift_q;
  logic        [            2:0] fft_shift;
  logic signed [            7:0] growth;
  logic signed [            7:0] wanted;
  logic signed [            7:0] used;

  always_comb begin
    energy_lead = '0;
    for (int b = G_FRAC; b < G_W - 1; b++) begin
      if (lag[0].re[b]) energy_lead = 6'(b - G_FRAC);
    end
    energy_zero = lag[0].re < G_W'(1 << G_FRAC);
  end

  always_comb begin
    case (log2n_q)
      4'd6:    fft_shift = 3'd3;
      4'd7:    fft_shift = 3'd4;
      4'd8:    fft_shift = 3'd4;
      default: fft_shift = 3'd5;
    endcase
    growth = 8'(log2n_q) + 8'(exponent_q) - 8'(fft_shift);
    wanted = energy_zero ? 8'sd0 : growth + 8'((8'(energy_lead) + 8'd2) >> 1) - 8'sd16;
    used   = wanted < 0 ? 8'sd0 : wanted;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_step  <= 1'b0;
      scale_q     <= '0;
      lag_shift_q <= '0;
    end else begin
      scale_step <= capture_first;
      if (scale_step) begin
        scale_q     <= SCALE_W'(used);
        lag_shift_q <= LAG_SHIFT_W'(8'sd2 * (growth - used) - 8'(G_FRAC));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol energy floor
  // ---------------------------------------------------------------------------
  // G(0) is complete once the capture starts. The floor is SYMBOL_FLOOR per
  // sample, so the sum is compared with SYMBOL_FLOOR N.
  logic symbol_weak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) symbol_weak <= 1'b0;
    else if (scale_step) begin
      symbol_weak <= lag[0].re < (G_W'(SYMBOL_FLOOR) <<< (G_FRAC + 32'(log2n_q)));
    end
  end

  // ---------------------------------------------------------------------------
  // Workspaces
  // ---------------------------------------------------------------------------
  logic     [ENGINE_LANES-1:0]                h_wr_en;
  logic     [ENGINE_LANES-1:0][WS_BANK_W-1:0] h_wr_bank;
  logic     [ENGINE_LANES-1:0][WS_ADDR_W-1:0] h_wr_addr;
  h_cplx_t  [ENGINE_LANES-1:0]                h_wr_data;
  logic     [ENGINE_LANES-1:0]                h_rd_en;
  logic     [ENGINE_LANES-1:0][WS_BANK_W-1:0] h_rd_bank;
  logic     [ENGINE_LANES-1:0][WS_ADDR_W-1:0] h_rd_addr;
  h_cplx_t  [ENGINE_LANES-1:0]                h_rd_data;

  logic     [ENGINE_LANES-1:0]                v_wr_en;
  logic     [ENGINE_LANES-1:0][WS_BANK_W-1:0] v_wr_bank;
  logic     [ENGINE_LANES-1:0][WS_ADDR_W-1:0] v_wr_addr;
  v_lanes_t                                   v_wr_data;
  logic     [ENGINE_LANES-1:0]                v_rd_en;
  logic     [ENGINE_LANES-1:0][WS_BANK_W-1:0] v_rd_bank;
  logic     [ENGINE_LANES-1:0][WS_ADDR_W-1:0] v_rd_addr;
  v_lanes_t                                   v_rd_data;

  ks_joint_est_banks #(
    .WIDTH      ($bits(h_cplx_t)),
    .WRITE_TURNS(1'b1),
    .READ_TURNS (1'b0)
  ) u_bins (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (h_wr_en),
    .wr_bank(h_wr_bank),
    .wr_addr(h_wr_addr),
    .wr_data(h_wr_data),
    .rd_en  (h_rd_en),
    .rd_bank(h_rd_bank),
    .rd_addr(h_rd_addr),
    .rd_data(h_rd_data)
  );

  ks_joint_est_banks #(
    .WIDTH      ($bits(v_cplx_t)),
    .WRITE_TURNS(1'b0),
    .READ_TURNS (1'b1)
  ) u_projections (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (v_wr_en),
    .wr_bank(v_wr_bank),
    .wr_addr(v_wr_addr),
    .wr_data(v_wr_data),
    .rd_en  (v_rd_en),
    .rd_bank(v_rd_bank),
    .rd_addr(v_rd_addr),
    .rd_data(v_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Projection feed and engine
  // ---------------------------------------------------------------------------
  logic                                        feed_busy;
  logic      [ENGINE_LANES-1:0]                feed_rd_en;
  logic      [ENGINE_LANES-1:0][WS_BANK_W-1:0] feed_rd_bank;
  logic      [ENGINE_LANES-1:0][WS_ADDR_W-1:0] feed_rd_addr;
  logic                                        feed_valid;
  job_tag_t                                    feed_tag;
  in_lanes_t                                   feed_data;

  ks_joint_est_feed u_feed (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (capture_first),
    .log2n    (log2n_q),
    .wlog     (wlog_q),
    .qhalf    (qhalf_q),
    .fp_table (fp_table),
    .captured (captured),
    .busy     (feed_busy),
    .rd_en    (feed_rd_en),
    .rd_bank  (feed_rd_bank),
    .rd_addr  (feed_rd_addr),
    .rd_data  (h_rd_data),
    .out_valid(feed_valid),
    .out_tag  (feed_tag),
    .out_data (feed_data)
  );

  logic       channel_valid;
  job_tag_t   channel_tag;
  in_lanes_t  channel_data;
  logic       engine_in_valid;
  job_tag_t   engine_in_tag;
  in_lanes_t  engine_in_data;
  logic       engine_valid;
  job_tag_t   engine_tag;
  out_lanes_t engine_data;

  assign engine_in_valid = feed_valid | channel_valid;
  assign engine_in_tag   = channel_valid ? channel_tag : feed_tag;
  assign engine_in_data  = channel_valid ? channel_data : feed_data;

  ks_joint_est_engine u_engine (
    .clk      (clk),
    .rst_n    (rst_n),
    .wlog     (wlog_q),
    .in_valid (engine_in_valid),
    .in_tag   (engine_in_tag),
    .in_data  (engine_in_data),
    .out_valid(engine_valid),
    .out_tag  (engine_tag),
    .out_data (engine_data)
  );

  // ---------------------------------------------------------------------------
  // Combining and channel write-back
  // ---------------------------------------------------------------------------
  logic        [ENGINE_LANES-1:0]                combine_v_wr_en;
  logic        [ENGINE_LANES-1:0][WS_BANK_W-1:0] combine_v_wr_bank;
  logic        [ENGINE_LANES-1:0][WS_ADDR_W-1:0] combine_v_wr_addr;
  v_lanes_t                                      combine_v_wr_data;
  logic        [ENGINE_LANES-1:0]                combine_v_rd_en;
  logic        [ENGINE_LANES-1:0][WS_BANK_W-1:0] combine_v_rd_bank;
  logic        [ENGINE_LANES-1:0][WS_ADDR_W-1:0] combine_v_rd_addr;
  logic        [ENGINE_LANES-1:0]                combine_h_wr_en;
  logic        [ENGINE_LANES-1:0][WS_BANK_W-1:0] combine_h_wr_bank;
  logic        [ENGINE_LANES-1:0][WS_ADDR_W-1:0] combine_h_wr_addr;
  h_cplx_t     [ENGINE_LANES-1:0]                combine_h_wr_data;
  logic        [ENGINE_LANES-1:0]                coef_en;
  logic        [ENGINE_LANES-1:0][  PILOT_W-1:0] coef_pilot;
  logic                                          projection_done;
  logic                                          channel_done;
  logic                                          combine_busy;
  logic                                          edge_valid;
  job_tag_t                                      edge_tag;
  v_lanes_t                                      edge_data;

  logic                                          mul_valid;
  logic signed [     MUL_A_W-1:0]                mul_a_re          [ENGINE_LANES];
  logic signed [     MUL_A_W-1:0]                mul_a_im          [ENGINE_LANES];
  logic signed [     MUL_B_W-1:0]                mul_b_re          [ENGINE_LANES];
  logic signed [     MUL_B_W-1:0]                mul_b_im          [ENGINE_LANES];
  logic signed [     MUL_P_W-1:0]                mul_re            [ENGINE_LANES];
  logic signed [     MUL_P_W-1:0]                mul_im            [ENGINE_LANES];
  logic                                          mul_turn;
  logic                                          turn_valid;
  logic        [             8:0]                turn_angle        [ENGINE_LANES];

  ks_joint_est_combine u_combine (
    .clk            (clk),
    .rst_n          (rst_n),
    .ext_valid      (mul_valid),
    .ext_a_re       (mul_a_re),
    .ext_a_im       (mul_a_im),
    .ext_b_re       (mul_b_re),
    .ext_b_im       (mul_b_im),
    .ext_turn       (mul_turn),
    .ext_angle_valid(turn_valid),
    .ext_angle      (turn_angle),
    .mul_re         (mul_re),
    .mul_im         (mul_im),
    .log2n          (log2n_q),
    .wlog           (wlog_q),
    .scale          (scale_q),
    .occ_table      (occ_table),
    .in_valid       (engine_valid),
    .in_tag         (engine_tag),
    .in_data        (engine_data),
    .v_wr_en        (combine_v_wr_en),
    .v_wr_bank      (combine_v_wr_bank),
    .v_wr_addr      (combine_v_wr_addr),
    .v_wr_data      (combine_v_wr_data),
    .v_rd_en        (combine_v_rd_en),
    .v_rd_bank      (combine_v_rd_bank),
    .v_rd_addr      (combine_v_rd_addr),
    .v_rd_data      (v_rd_data),
    .h_wr_en        (combine_h_wr_en),
    .h_wr_bank      (combine_h_wr_bank),
    .h_wr_addr      (combine_h_wr_addr),
    .h_wr_data      (combine_h_wr_data),
    .coef_en        (coef_en),
    .coef_pilot     (coef_pilot),
    .edge_valid     (edge_valid),
    .edge_tag       (edge_tag),
    .edge_data      (edge_data),
    .projection_done(projection_done),
    .channel_done   (channel_done),
    .busy           (combine_busy)
  );

  // ---------------------------------------------------------------------------
  // Edge store
  // ---------------------------------------------------------------------------
  logic                    edge_rd_en;
  logic       [SLOT_W-1:0] edge_rd_slot;
  edge_side_e              edge_rd_side;
  v_lanes_t                edge_rd_data;

  ks_joint_est_edges u_edges (
    .clk     (clk),
    .rst_n   (rst_n),
    .log2n   (log2n_q),
    .wlog    (wlog_q),
    .in_valid(edge_valid),
    .in_tag  (edge_tag),
    .in_data (edge_data),
    .rd_en   (edge_rd_en),
    .rd_slot (edge_rd_slot),
    .rd_side (edge_rd_side),
    .rd_data (edge_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Gram sums, taps and channel transform feed
  // ---------------------------------------------------------------------------
  logic                                             start_span;
  logic                                             span_valid;
  logic                                             span_noise;
  logic signed [SPAN_INDEX_W-1:0]                   span_group;
  logic        [ENGINE_LANES-1:0][SPAN_POWER_W-1:0] span_power;
  logic signed [     START_W-1:0]                   window_start;
  logic                                             window_done;
  logic                                             start_gram;
  logic                                             start_taps;
  logic                                             start_channel;
  pbar_t       [      SLOT_W+1:0]                   pbar;
  logic        [ENGINE_LANES-1:0]                   gram_rd_en;
  logic        [ENGINE_LANES-1:0][   WS_BANK_W-1:0] gram_rd_bank;
  logic        [ENGINE_LANES-1:0][   WS_ADDR_W-1:0] gram_rd_addr;
  logic        [ENGINE_LANES-1:0]                   gram_wr_en;
  logic        [ENGINE_LANES-1:0][   WS_BANK_W-1:0] gram_wr_bank;
  logic        [ENGINE_LANES-1:0][   WS_ADDR_W-1:0] gram_wr_addr;
  v_lanes_t                                         gram_wr_data;
  t_cplx_t     [GRAM_ENTRIES-1:0]                   gram;
  logic        [         E_W-1:0]                   energy;
  logic                                             gram_done;
  logic                                             taps_done;
  logic                                             energy_done;
  logic                                             energy_ready;
  logic                                             gram_busy;

  // Pilot positions modulo 16, which give the classes that hold pilots
  logic        [            15:0]                   pilot_residues;

  always_comb begin
    pilot_residues = '0;
    for (int p = 0; p < PILOT_MAX; p++) begin
      if (6'(p) < pilots_q) pilot_residues[pilot_table[p].position[3:0]] = 1'b1;
    end
  end

  ks_joint_est_gram u_gram (
    .clk           (clk),
    .rst_n         (rst_n),
    .log2n         (log2n_q),
    .wlog          (wlog_q),
    .qhalf         (qhalf_q),
    .taps          (taps_q),
    .pilot_residues(pilot_residues),
    .start_span    (start_span),
    .start_gram    (start_gram),
    .start_taps    (start_taps),
    .start_channel (start_channel),
    .pbar          (pbar),
    .window_start  (window_start),
    .rd_en         (gram_rd_en),
    .rd_bank       (gram_rd_bank),
    .rd_addr       (gram_rd_addr),
    .rd_data       (v_rd_data),
    .wr_en         (gram_wr_en),
    .wr_bank       (gram_wr_bank),
    .wr_addr       (gram_wr_addr),
    .wr_data       (gram_wr_data),
    .edge_rd_en    (edge_rd_en),
    .edge_rd_slot  (edge_rd_slot),
    .edge_rd_side  (edge_rd_side),
    .edge_data     (edge_rd_data),
    .span_valid    (span_valid),
    .span_noise    (span_noise),
    .span_group    (span_group),
    .span_power    (span_power),
    .mul_valid     (mul_valid),
    .mul_a_re      (mul_a_re),
    .mul_a_im      (mul_a_im),
    .mul_b_re      (mul_b_re),
    .mul_b_im      (mul_b_im),
    .mul_turn      (mul_turn),
    .turn_valid    (turn_valid),
    .turn_angle    (turn_angle),
    .mul_re        (mul_re),
    .mul_im        (mul_im),
    .out_valid     (channel_valid),
    .out_tag       (channel_tag),
    .out_data      (channel_data),
    .gram          (gram),
    .energy        (energy),
    .gram_done     (gram_done),
    .taps_done     (taps_done),
    .energy_done   (energy_done),
    .busy          (gram_busy)
  );

  // ---------------------------------------------------------------------------
  // Window choice
  // ---------------------------------------------------------------------------
  ks_joint_est_window u_window (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (start),
    .log2n       (log2n_q),
    .taps        (taps_q),
    .span_valid  (span_valid),
    .span_noise  (span_noise),
    .span_group  (span_group),
    .span_power  (span_power),
    .window_start(window_start),
    .done        (window_done)
  );

  // ---------------------------------------------------------------------------
  // Solve
  // ---------------------------------------------------------------------------
  logic start_solve;
  logic solve_done;
  logic solve_fallback;
  logic solve_busy;
  logic fallback_q;

  ks_joint_est_solve u_solve (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start_solve),
    .qhalf    (qhalf_q),
    .gram     (gram),
    .lag      (lag),
    .lag_shift(lag_shift_q),
    .pbar     (pbar),
    .done     (solve_done),
    .fallback (solve_fallback),
    .busy     (solve_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fallback_q <= 1'b0;
    else if (start) fallback_q <= 1'b0;
    else if (solve_done) fallback_q <= solve_fallback;
  end

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------
  logic                                start_inverse;
  logic                                writer_hold;
  logic                                coef_done;
  logic                                inverse_done;
  logic                                writer_busy;
  logic [ENGINE_LANES-1:0]             writer_rd_en;
  logic [ENGINE_LANES-1:0][BANK_W-1:0] writer_rd_bank;
  logic [ENGINE_LANES-1:0][       5:0] writer_rd_addr;

  ks_joint_est_writer u_writer (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (start),
    .ctx          (desc_q.ctx),
    .log2n        (log2n_q),
    .scale        (scale_q),
    .pilot_count  (pilots_q),
    .occ_table    (occ_table),
    .pilot_table  (pilot_table),
    .coef_en      (coef_en),
    .coef_pilot   (coef_pilot),
    .channel_done (channel_done),
    .energy_valid (energy_done),
    .energy       (energy),
    .symbol_weak  (symbol_weak),
    .fallback     (fallback_q),
    .start_inverse(start_inverse),
    .read_hold    (writer_hold),
    .rd_en        (writer_rd_en),
    .rd_bank      (writer_rd_bank),
    .rd_addr      (writer_rd_addr),
    .rd_data      (h_rd_data),
    .coef_valid   (coef_valid),
    .coef_wr      (coef_wr),
    .inv_valid    (inv_valid),
    .inv_wr       (inv_wr),
    .coef_done    (coef_done),
    .inverse_done (inverse_done),
    .busy         (writer_busy)
  );

  // ---------------------------------------------------------------------------
  // Workspace ports
  // ---------------------------------------------------------------------------
  // Each port has one user per phase
  always_comb begin
    h_wr_en   = combine_h_wr_en;
    h_wr_bank = combine_h_wr_bank;
    h_wr_addr = combine_h_wr_addr;
    h_wr_data = combine_h_wr_data;
    if (capture_take) begin
      h_wr_en = '0;
      for (int l = 0; l < LANES; l++) begin
        h_wr_en[l]      = 1'b1;
        h_wr_bank[l]    = ws_bank_of({fft_beat.beat, 2'(l)});
        h_wr_addr[l]    = WS_ADDR_W'({fft_beat.beat, 2'(l)} >> LANE_BITS);
        h_wr_data[l].re = H_W'(fft_beat.lane[l].i);
        h_wr_data[l].im = H_W'(fft_beat.lane[l].q);
      end
    end
  end

  // The writer addresses a bin in the eight-bank form. It reads the channel
  // back for the coefficients and then for the reciprocals.
  logic [ENGINE_LANES-1:0][8:0] writer_bin;
  logic                         writer_reads;

  assign writer_reads = state == S_CHANNEL || state == S_COEF || state == S_INVERSE;

  // A bin workspace word holds one bin, and its group of four is bits 8 to 2
  // of the bin, recovered here from the bank and the word
  always_comb begin
    writer_hold = 1'b0;
    for (int l = 0; l < ENGINE_LANES; l++) begin
      logic [8:2] group;
      group[8:4] = combine_h_wr_addr[l][4:0];
      group[3:2] = combine_h_wr_bank[l][3:2] ^ group[7:6];
      if (combine_h_wr_en[l] && group == writer_bin[0][8:2]) writer_hold = 1'b1;
    end
  end

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++)
    writer_bin[l] = bin_of(writer_rd_bank[l], writer_rd_addr[l]);
  end

  always_comb begin
    h_rd_en   = feed_rd_en;
    h_rd_bank = feed_rd_bank;
    h_rd_addr = feed_rd_addr;
    if (writer_reads) begin
      h_rd_en = writer_rd_en;
      for (int l = 0; l < ENGINE_LANES; l++) begin
        h_rd_bank[l] = ws_bank_of(writer_bin[l]);
        h_rd_addr[l] = WS_ADDR_W'(writer_bin[l][8:LANE_BITS]);
      end
    end
  end

  assign v_wr_en   = state == S_INPUT ? combine_v_wr_en : gram_wr_en;
  assign v_wr_bank = state == S_INPUT ? combine_v_wr_bank : gram_wr_bank;
  assign v_wr_addr = state == S_INPUT ? combine_v_wr_addr : gram_wr_addr;
  assign v_wr_data = state == S_INPUT ? combine_v_wr_data : gram_wr_data;
  assign v_rd_en   = state == S_INPUT ? combine_v_rd_en : gram_rd_en;
  assign v_rd_bank = state == S_INPUT ? combine_v_rd_bank : gram_rd_bank;
  assign v_rd_addr = state == S_INPUT ? combine_v_rd_addr : gram_rd_addr;

  // ---------------------------------------------------------------------------
  // Phase sequence
  // ---------------------------------------------------------------------------
  // The tap energy is formed after the channel pass has taken its inputs, and
  // its reciprocal must be in the writer before the first CSI. The stream
  // waits until the reciprocal's latency has passed since the energy.
  localparam int ENERGY_WAIT = 8;

  logic [ENERGY_WAIT-1:0] energy_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_age   <= '0;
      energy_ready <= 1'b0;
    end else begin
      energy_age <= {energy_age[ENERGY_WAIT-2:0], energy_done};
      if (start) energy_ready <= 1'b0;
      else if (energy_age[ENERGY_WAIT-1]) energy_ready <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      start_span    <= 1'b0;
      start_gram    <= 1'b0;
      start_solve   <= 1'b0;
      start_taps    <= 1'b0;
      start_channel <= 1'b0;
      start_inverse <= 1'b0;
    end else begin
      start_span    <= 1'b0;
      start_gram    <= 1'b0;
      start_solve   <= 1'b0;
      start_taps    <= 1'b0;
      start_channel <= 1'b0;
      start_inverse <= 1'b0;
      case (state)
        S_IDLE:    if (start) state <= S_INPUT;
        S_INPUT: begin
          if (projection_done) begin
            start_span <= 1'b1;
            state      <= S_WINDOW;
          end
        end
        S_WINDOW: begin
          if (window_done) begin
            if (qhalf_q == '0) begin
              start_taps <= 1'b1;
              state      <= S_TAPS;
            end else begin
              start_gram <= 1'b1;
              state      <= S_GRAM;
            end
          end
        end
        S_GRAM: begin
          if (gram_done) begin
            start_solve <= 1'b1;
            state       <= S_SOLVE;
          end
        end
        S_SOLVE: begin
          if (solve_done) begin
            start_taps <= 1'b1;
            state      <= S_TAPS;
          end
        end
        S_TAPS: begin
          if (taps_done) begin
            start_channel <= 1'b1;
            state         <= S_CHANNEL;
          end
        end
        S_CHANNEL: if (channel_done) state <= S_COEF;
        S_COEF: begin
          if (coef_done && !coef_valid && energy_ready) begin
            start_inverse <= 1'b1;
            state         <= S_INVERSE;
          end
        end
        default:   if (inverse_done) state <= S_IDLE;
      endcase
    end
  end

  assign busy = state != S_IDLE;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_capture_after_power :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture_first |-> power_idle && !frame_active);

  a_capture_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture_take |-> 9'(fft_beat.beat) == 9'(captured));

  a_captured_range :
  assert property (@(posedge clk) disable iff (!rst_n) 9'(captured) <= 9'(1 << (log2n_q - 4'd2)));

  a_projection_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    projection_done |-> !capture_active && !feed_busy);

  a_ports_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_take && |combine_h_wr_en));

  a_stream_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(feed_valid && channel_valid));

  a_coef_before_inverse :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid |-> !coef_valid);

  a_writer_reads_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    |writer_rd_en |-> writer_reads && !(|feed_rd_en));

  a_units_idle_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == S_INVERSE && inverse_done |-> !combine_busy && !gram_busy && !solve_busy && !coef_valid);

  a_writer_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_IDLE |-> !writer_busy);

  a_window_after_span :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |-> state == S_WINDOW);

  a_writes_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) coef_valid || inv_valid |-> busy);
  // verilator lint_on SYNCASYNCNET

endmodule
