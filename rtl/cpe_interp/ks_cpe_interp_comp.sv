// =============================================================================
// ks_cpe_interp_comp.sv
// Spectral components of the phase trajectory
// =============================================================================
module ks_cpe_interp_comp
  import ks_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic        [        3:0] log2n,
  input  logic                      cp_quarter,
  input  logic                      job_valid,
  output logic                      job_ready,
  input  sym_desc_t                 job_desc,
  input  logic        [ANGLE_W-1:0] job_phase,
  input  logic signed [ANGLE_W-1:0] job_step_prev,
  input  logic signed [ANGLE_W-1:0] job_step_next,
  input  logic        [        1:0] job_q_half,
  output logic                      traj_valid,
  input  logic                      traj_ready,
  output traj_t                     traj,
  output logic                      busy
);

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam int DEPTH = 4;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int FACTORS = LOG2_NMAX - 1;
  localparam int TAP_W = $clog2(PN_TAPS);
  localparam int SCALE_W = 18;
  localparam int PROD_W = ANGLE_W + SCALE_W + 1;
  localparam int VALUE_W = 18;
  localparam int ROT_Z_W = 20;
  localparam int ROT_STAGES = 18;
  localparam int COS_DELAY = 3;
  localparam int TREE_DELAY = 3;

  // 1/(N+C) is N^-1 times 8/9 (C = N/8) or 4/5 (C = N/4), here in Q0.18
  localparam logic [SCALE_W-1:0] SCALE_EIGHTH = 18'd233017;
  localparam logic [SCALE_W-1:0] SCALE_QUARTER = 18'd209715;

  localparam logic signed [VALUE_W-1:0] UNIT = 18'sd65536;

  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic [31:0] phase_t;
  typedef logic signed [VALUE_W-1:0] value_t;

  typedef struct packed {
    sym_desc_t  desc;
    logic [1:0] q_half;
  } pending_t;

  typedef enum logic [1:0] {
    IDLE  = 2'd0,
    SLOPE = 2'd1,
    LINE  = 2'd2,
    TERM  = 2'd3
  } state_e;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  // A symbol is taken only when its result is sure of a place in the output
  // queue, because the rotator pipeline below cannot stall.
  state_e                 state;
  logic                   accept;
  logic                   pending_ready;
  logic                   pending_valid;
  logic                   pending_pop;
  pending_t               pending_head;
  logic     [COUNT_W-1:0] in_flight;
  logic     [COUNT_W-1:0] queued;
  logic                   out_push;
  logic                   out_ready;
  traj_t                  out_data;

  logic     [  COUNT_W:0] held;

  assign held      = {1'b0, in_flight} + {1'b0, queued};
  assign job_ready = state == IDLE && pending_ready && held < (COUNT_W + 1)'(DEPTH);
  assign accept    = job_valid && job_ready;

  ks_fifo #(
    .T    (pending_t),
    .DEPTH(DEPTH)
  ) u_pending (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (accept),
    .in_ready (pending_ready),
    .in_data  ('{desc: job_desc, q_half: job_q_half}),
    .out_valid(pending_valid),
    .out_ready(pending_pop),
    .out_data (pending_head),
    .count    (in_flight)
  );

  // ---------------------------------------------------------------------------
  // Slopes and segment lines
  // ---------------------------------------------------------------------------
  logic        [ANGLE_W-1:0] phase_q;
  logic signed [ANGLE_W-1:0] step_prev_q;
  logic signed [ANGLE_W-1:0] step_next_q;
  logic        [        3:0] log2n_q;
  logic                      cp_quarter_q;
  product_t                  prod_prev_q;
  product_t                  prod_next_q;
  phase_t                    slope_prev_q;
  phase_t                    slope_next_q;
  phase_t                    centre_prev_q;
  phase_t                    centre_next_q;
  logic        [        1:0] q_half_q;
  logic        [  TAP_W-1:0] tap_q;
  logic                      half_q;

  // Only the taps that Q keeps are computed, from tap 2 - Q/2 to 2 + Q/2
  function automatic logic [TAP_W-1:0] first_tap(logic [1:0] span);
    return span >= 2'd2 ? '0 : TAP_W'(2) - TAP_W'(span);
  endfunction

  function automatic logic [TAP_W-1:0] last_tap(logic [1:0] span);
    return span >= 2'd2 ? TAP_W'(PN_TAPS - 1) : TAP_W'(2) + TAP_W'(span);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= IDLE;
      tap_q  <= '0;
      half_q <= 1'b0;
    end else begin
      case (state)
        IDLE:  if (accept) state <= SLOPE;
        SLOPE: state <= LINE;
        LINE: begin
          state  <= TERM;
          tap_q  <= first_tap(q_half_q);
          half_q <= 1'b0;
        end
        default: begin
          half_q <= !half_q;
          if (half_q) tap_q <= tap_q + 1'b1;
          if (half_q && tap_q == last_tap(q_half_q)) state <= IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      q_half_q     <= job_q_half;
      phase_q      <= job_phase;
      step_prev_q  <= job_step_prev;
      step_next_q  <= job_step_next;
      log2n_q      <= log2n;
      cp_quarter_q <= cp_quarter;
    end
  end

  logic signed [SCALE_W:0] scale;

  assign scale = cp_quarter_q ? {1'b0, SCALE_QUARTER} : {1'b0, SCALE_EIGHTH};

  always_ff @(posedge clk) begin
    if (state == SLOPE) begin
      prod_prev_q <= step_prev_q * scale;
      prod_next_q <= step_next_q * scale;
    end
  end

  // Slope word in units of 2^-31 turn per sample, which is also the half
  // step that moves a line from sample N/4 to the centre N/4 - 1/2. The bits
  // above the word wrap with the angle.
  // verilator lint_off UNUSEDSIGNAL
  function automatic phase_t slope_word(product_t product, logic [3:0] size);
    product_t rounded;
    case (size)
      4'd6:    rounded = (product + product_t'(1 <<< 8)) >>> 9;
      4'd7:    rounded = (product + product_t'(1 <<< 9)) >>> 10;
      4'd8:    rounded = (product + product_t'(1 <<< 10)) >>> 11;
      default: rounded = (product + product_t'(1 <<< 11)) >>> 12;
    endcase
    return phase_t'(rounded);
  endfunction

  // A quarter symbol of slope, N/4 samples, in units of 2^-32 turn
  function automatic phase_t quarter_run(product_t product);
    product_t rounded;
    rounded = (product + product_t'(8)) >>> 4;
    return phase_t'(rounded);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  phase_t slope_prev;
  phase_t slope_next;
  phase_t phase_wide;

  assign slope_prev = slope_word(prod_prev_q, log2n_q);
  assign slope_next = slope_word(prod_next_q, log2n_q);
  assign phase_wide = {phase_q, 16'd0};

  always_ff @(posedge clk) begin
    if (state == LINE) begin
      slope_prev_q  <= slope_prev;
      slope_next_q  <= slope_next;
      centre_prev_q <= phase_wide - quarter_run(prod_prev_q) - slope_prev;
      centre_next_q <= phase_wide + quarter_run(prod_next_q) - slope_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Terms
  // ---------------------------------------------------------------------------
  // One term per cycle, component q = tap - 2 of the first or second half.
  // Each half contributes D(w) exp(j psi): w sets the factors, psi the phasor.
  logic signed [3:0] q_value;
  phase_t            bin_step;
  phase_t            centre_turns;
  phase_t            dirichlet_phase;
  phase_t            phasor_phase;

  assign q_value = 4'(signed'({1'b0, tap_q})) - 4'sd2;

  // 2 pi q / N and the q multiples of a quarter turn at the segment centres
  always_comb begin
    case (log2n_q)
      4'd6:    bin_step = phase_t'(32'(q_value) <<< 25);
      4'd7:    bin_step = phase_t'(32'(q_value) <<< 24);
      4'd8:    bin_step = phase_t'(32'(q_value) <<< 23);
      default: bin_step = phase_t'(32'(q_value) <<< 22);
    endcase
    centre_turns = half_q ? phase_t'(32'(3 * q_value) <<< 30) : phase_t'(32'(q_value) <<< 30);
  end

  assign dirichlet_phase = (half_q ? slope_next_q : slope_prev_q) - bin_step;
  assign phasor_phase    = (half_q ? centre_next_q : centre_prev_q) - centre_turns + bin_step;

  logic                 term_valid_q;
  phase_t               dirichlet_q;
  logic   [ROT_Z_W-1:0] phasor_q;
  logic   [        3:0] factors_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) term_valid_q <= 1'b0;
    else term_valid_q <= state == TERM;
  end

  always_ff @(posedge clk) begin
    dirichlet_q <= dirichlet_phase;
    phasor_q    <= ROT_Z_W'((phasor_phase + phase_t'(1 << (31 - ROT_Z_W))) >> (32 - ROT_Z_W));
    factors_q   <= log2n_q - 4'd1;
  end

  // ---------------------------------------------------------------------------
  // Dirichlet factors
  // ---------------------------------------------------------------------------
  // Factor l is cos(w 2^(l-1)). The word holds w/2, so each factor takes it
  // shifted left by l, which wraps exactly in a binary angle.
  value_t       factor   [  FACTORS];
  logic   [3:0] factors_d[COS_DELAY];

  for (genvar l = 0; l < FACTORS; l++) begin : g_factor
    logic [23:0] multiple;

    assign multiple = 24'((dirichlet_q << l) >> 8);

    ks_cpe_interp_cos u_cos (
      .clk  (clk),
      .phase(multiple),
      .value(factor[l])
    );
  end

  always_ff @(posedge clk) begin
    factors_d[0] <= factors_q;
    for (int i = 1; i < COS_DELAY; i++) factors_d[i] <= factors_d[i-1];
  end

  function automatic value_t times(value_t a, value_t b);
    logic signed [2*VALUE_W-1:0] product;
    product = a * b + (2 * VALUE_W)'(1 <<< 15);
    return value_t'(product >>> 16);
  endfunction

  value_t used   [FACTORS];
  value_t pair_q [FACTORS/2];
  value_t quad_q [FACTORS/4];
  value_t kernel_q;

  always_comb begin
    for (int l = 0; l < FACTORS; l++) begin
      used[l] = 4'(l) < factors_d[COS_DELAY-1] ? factor[l] : UNIT;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FACTORS / 2; i++) pair_q[i] <= times(used[2*i], used[2*i+1]);
    for (int i = 0; i < FACTORS / 4; i++) quad_q[i] <= times(pair_q[2*i], pair_q[2*i+1]);
    kernel_q <= times(quad_q[0], quad_q[1]);
  end

  // ---------------------------------------------------------------------------
  // Phasor rotation
  // ---------------------------------------------------------------------------
  localparam int PHASOR_DELAY = COS_DELAY + TREE_DELAY;

  logic [PHASOR_DELAY-1:0] valid_d;
  logic [     ROT_Z_W-1:0] phasor_d[PHASOR_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_d <= '0;
    else valid_d <= {valid_d[PHASOR_DELAY-2:0], term_valid_q};
  end

  always_ff @(posedge clk) begin
    phasor_d[0] <= phasor_q;
    for (int i = 1; i < PHASOR_DELAY; i++) phasor_d[i] <= phasor_d[i-1];
  end

  logic                 rot_valid;
  value_t               rot_x;
  value_t               rot_y;
  // The residual angle of the rotator is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic   [ROT_Z_W-1:0] rot_z;
  // verilator lint_on UNUSEDSIGNAL

  ks_cordic #(
    .XY_W     (VALUE_W),
    .Z_W      (ROT_Z_W),
    .STAGES   (ROT_STAGES),
    .VECTORING(1'b0)
  ) u_rotate (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (valid_d[PHASOR_DELAY-1]),
    .in_x     (kernel_q),
    .in_y     ('0),
    .in_z     (phasor_d[PHASOR_DELAY-1]),
    .out_valid(rot_valid),
    .out_x    (rot_x),
    .out_y    (rot_y),
    .out_z    (rot_z)
  );

  // ---------------------------------------------------------------------------
  // Halves into components
  // ---------------------------------------------------------------------------
  // The sum of the two halves in Q1.16 is twice the component, so three
  // shifts give Q1.14. The terms of a symbol leave in tap order from the
  // first tap that its Q keeps, and the pending entry gives that Q.
  logic   [  TAP_W-1:0] out_tap;
  logic                 out_half;
  logic                 out_started;
  logic   [  TAP_W-1:0] term_tap;
  value_t               first_x_q;
  value_t               first_y_q;
  bin_t   [PN_TAPS-1:0] comp_q;
  bin_t                 term_value;
  logic                 out_last;
  logic                 last_term;

  assign term_tap = out_started ? out_tap : first_tap(pending_head.q_half);
  assign out_last = out_half && out_tap == last_tap(pending_head.q_half);

  function automatic logic signed [BIN_W-1:0] to_component(value_t first, value_t second);
    logic signed [VALUE_W:0] sum;
    logic signed [VALUE_W:0] scaled;
    sum    = (VALUE_W + 1)'(first) + (VALUE_W + 1)'(second) + (VALUE_W + 1)'(4);
    scaled = sum >>> 3;
    if (scaled > (VALUE_W + 1)'(32767)) return 16'sh7fff;
    if (scaled < -(VALUE_W + 1)'(32768)) return 16'sh8000;
    return scaled[BIN_W-1:0];
  endfunction

  assign term_value.i = to_component(first_x_q, rot_x);
  assign term_value.q = to_component(first_y_q, rot_y);
  assign last_term    = rot_valid && out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tap     <= '0;
      out_half    <= 1'b0;
      out_started <= 1'b0;
    end else begin
      if (rot_valid) begin
        out_half <= !out_half;
        if (!out_half) begin
          out_tap     <= term_tap;
          out_started <= 1'b1;
        end else if (out_last) begin
          out_started <= 1'b0;
        end else begin
          out_tap <= out_tap + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rot_valid && !out_half) begin
      first_x_q <= rot_x;
      first_y_q <= rot_y;
    end
    if (rot_valid && out_half) comp_q[out_tap] <= term_value;
  end

  // The last component goes to the queue in the cycle of its second term.
  // Taps beyond Q/2 are sent as zero.
  always_comb begin
    bin_t value;
    out_data.desc = pending_head.desc;
    for (int t = 0; t < PN_TAPS; t++) begin
      value = last_term && out_tap == TAP_W'(t) ? term_value : comp_q[t];
      case (t)
        0, 4:    out_data.comp[t] = pending_head.q_half >= 2'd2 ? value : '0;
        1, 3:    out_data.comp[t] = pending_head.q_half >= 2'd1 ? value : '0;
        default: out_data.comp[t] = value;
      endcase
    end
  end

  assign out_push    = last_term;
  assign pending_pop = last_term;

  ks_fifo #(
    .T    (traj_t),
    .DEPTH(DEPTH)
  ) u_output (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (out_push),
    .in_ready (out_ready),
    .in_data  (out_data),
    .out_valid(traj_valid),
    .out_ready(traj_ready),
    .out_data (traj),
    .count    (queued)
  );

  assign busy = state != IDLE || in_flight != '0 || queued != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_job_stable : assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(job_desc) && $stable(job_phase));

  a_traj_stable : assert property (@(posedge clk) disable iff (!rst_n)
    traj_valid && !traj_ready |=> traj_valid && $stable(traj));

  a_output_room : assert property (@(posedge clk) disable iff (!rst_n)
    out_push |-> out_ready && pending_valid);

  a_credit : assert property (@(posedge clk) disable iff (!rst_n)
    held <= (COUNT_W + 1)'(DEPTH));

  a_terms_whole : assert property (@(posedge clk) disable iff (!rst_n)
    rot_valid && !out_half |=> rot_valid);

  a_terms_expected : assert property (@(posedge clk) disable iff (!rst_n)
    rot_valid |-> pending_valid);

  a_tap_range : assert property (@(posedge clk) disable iff (!rst_n)
    out_started |-> out_tap <= last_tap(pending_head.q_half));

  a_log2n_range : assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> log2n >= 4'd6 && log2n <= 4'd9);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
