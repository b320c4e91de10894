// =============================================================================
// ks_joint_est_engine.sv
// Sixteen-lane 32- or 64-point inverse transform
// =============================================================================
module ks_joint_est_engine
  import ks_joint_est_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
  input  logic       [2:0] wlog,
  input  logic             in_valid,
  input  job_tag_t         in_tag,
  input  in_lanes_t        in_data,
  output logic             out_valid,
  output job_tag_t         out_tag,
  output out_lanes_t       out_data
);

  localparam int L = ENGINE_LANES;
  localparam int SIZE_LOG_MAX = 6;
  localparam int W1 = IN_W + 1;
  localparam int W2 = IN_W + 2;
  localparam int W3 = IN_W + 3;
  localparam int W4 = IN_W + 4;
  localparam int W5 = LANE_W;
  localparam int S1_W = W5 + 1;
  localparam int S2_W = W5 + 2;
  localparam int ROOT_W = 18;
  localparam int ROOT_FRAC = 16;
  localparam int ROOT_ROUND = 1 << (ROOT_FRAC - 1);

  // round(2^16 / sqrt(2)), round(2^16 cos(pi/8)), round(2^16 sin(pi/8))
  localparam logic signed [ROOT_W-1:0] ROOT_HALF = 18'sd46341;
  localparam logic signed [ROOT_W-1:0] COS_EIGHTH = 18'sd60547;
  localparam logic signed [ROOT_W-1:0] SIN_EIGHTH = 18'sd25080;

  // A 128-tap window runs as two 64-point jobs per class, the second with
  // steps 4 to 7, and the transform reads only the low step bits
  logic [2:0] size_log;

  assign size_log = wlog > 3'(SIZE_LOG_MAX) ? 3'(SIZE_LOG_MAX) : wlog;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                   in_valid_q;
  job_tag_t               in_tag_q;
  logic signed [IN_W-1:0] x_re       [L];
  logic signed [IN_W-1:0] x_im       [L];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    in_tag_q <= in_tag;
    for (int l = 0; l < L; l++) begin
      x_re[l] <= in_data[l].re;
      x_im[l] <= in_data[l].im;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane transform, stages 1 and 2
  // ---------------------------------------------------------------------------
  // Lane l holds point bitrev4(l) of the 16-point transform, so the four
  // stages are in decimation-in-time order and the result is in lane order.
  localparam int LANE_STAGES = 6;

  logic     [LANE_STAGES-1:0] lane_valid;
  job_tag_t                   lane_tag   [LANE_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_valid <= '0;
    else lane_valid <= {lane_valid[LANE_STAGES-2:0], in_valid_q};
  end

  always_ff @(posedge clk) begin
    lane_tag[0] <= in_tag_q;
    for (int s = 1; s < LANE_STAGES; s++) lane_tag[s] <= lane_tag[s-1];
  end

  logic signed [W1-1:0] a_re[L];
  logic signed [W1-1:0] a_im[L];
  logic signed [W2-1:0] b_re[L];
  logic signed [W2-1:0] b_im[L];

  // Stages 1 and 2 share a cycle
  always_comb begin
    for (int i = 0; i < L; i += 2) begin
      a_re[i]   = W1'(x_re[i]) + W1'(x_re[i+1]);
      a_im[i]   = W1'(x_im[i]) + W1'(x_im[i+1]);
      a_re[i+1] = W1'(x_re[i]) - W1'(x_re[i+1]);
      a_im[i+1] = W1'(x_im[i]) - W1'(x_im[i+1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < L; g += 4) begin
      b_re[g]   <= W2'(a_re[g]) + W2'(a_re[g+2]);
      b_im[g]   <= W2'(a_im[g]) + W2'(a_im[g+2]);
      b_re[g+2] <= W2'(a_re[g]) - W2'(a_re[g+2]);
      b_im[g+2] <= W2'(a_im[g]) - W2'(a_im[g+2]);
      b_re[g+1] <= W2'(a_re[g+1]) - W2'(a_im[g+3]);
      b_im[g+1] <= W2'(a_im[g+1]) + W2'(a_re[g+3]);
      b_re[g+3] <= W2'(a_re[g+1]) + W2'(a_im[g+3]);
      b_im[g+3] <= W2'(a_im[g+1]) - W2'(a_re[g+3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane transform, stage 3
  // ---------------------------------------------------------------------------
  // The upper half of each group of eight takes exp(+j pi k / 4), k = 0..3
  logic signed [       W3-1:0] c_re   [L];
  logic signed [       W3-1:0] c_im   [L];
  logic signed [       W3-1:0] d_re   [L];
  logic signed [       W3-1:0] d_im   [L];
  logic signed [W3+ROOT_W-1:0] root_re[L];
  logic signed [W3+ROOT_W-1:0] root_im[L];
  logic signed [       W3-1:0] t_re   [L];
  logic signed [       W3-1:0] t_im   [L];
  logic signed [       W4-1:0] e_re   [L];
  logic signed [       W4-1:0] e_im   [L];

  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      case (l % 8)
        5: begin
          c_re[l] <= W3'(b_re[l]) - W3'(b_im[l]);
          c_im[l] <= W3'(b_re[l]) + W3'(b_im[l]);
        end
        6: begin
          c_re[l] <= -W3'(b_im[l]);
          c_im[l] <= W3'(b_re[l]);
        end
        7: begin
          c_re[l] <= -W3'(b_re[l]) - W3'(b_im[l]);
          c_im[l] <= W3'(b_re[l]) - W3'(b_im[l]);
        end
        default: begin
          c_re[l] <= W3'(b_re[l]);
          c_im[l] <= W3'(b_im[l]);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    d_re <= c_re;
    d_im <= c_im;
    for (int l = 0; l < L; l++) begin
      if (l % 8 == 5 || l % 8 == 7) begin
        root_re[l] <= c_re[l] * ROOT_HALF;
        root_im[l] <= c_im[l] * ROOT_HALF;
      end
    end
  end

  // The products are rounded ahead of the butterfly in the same cycle
  always_comb begin
    for (int l = 0; l < L; l++) begin
      if (l % 8 == 5 || l % 8 == 7) begin
        t_re[l] = W3'((root_re[l] + (W3 + ROOT_W)'(ROOT_ROUND)) >>> ROOT_FRAC);
        t_im[l] = W3'((root_im[l] + (W3 + ROOT_W)'(ROOT_ROUND)) >>> ROOT_FRAC);
      end else begin
        t_re[l] = d_re[l];
        t_im[l] = d_im[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < L; g += 8) begin
      for (int i = 0; i < 4; i++) begin
        e_re[g+i]   <= W4'(t_re[g+i]) + W4'(t_re[g+i+4]);
        e_im[g+i]   <= W4'(t_im[g+i]) + W4'(t_im[g+i+4]);
        e_re[g+i+4] <= W4'(t_re[g+i]) - W4'(t_re[g+i+4]);
        e_im[g+i+4] <= W4'(t_im[g+i]) - W4'(t_im[g+i+4]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane transform, stage 4
  // ---------------------------------------------------------------------------
  // Lane 8 + k takes exp(+j pi k / 8). Lanes 9, 11, 13 and 15 need the
  // products by cos(pi/8) and sin(pi/8), lanes 10 and 14 by 1/sqrt(2).
  localparam int C8_W = W4 + ROOT_W;

  logic signed [W4-1:0] f_hold_re[L];
  logic signed [W4-1:0] f_hold_im[L];
  logic signed [C8_W-1:0] f_ac[L];
  logic signed [C8_W-1:0] f_as[L];
  logic signed [C8_W-1:0] f_bc[L];
  logic signed [C8_W-1:0] f_bs[L];
  logic signed [W4-1:0] g_re[L];
  logic signed [W4-1:0] g_im[L];
  logic signed [W5-1:0] h_re[L];
  logic signed [W5-1:0] h_im[L];

  // cos and sin of pi k / 8 for k = 1, 3, 5, 7 come from the two constants
  function automatic logic signed [ROOT_W-1:0] eighth_cos(input int k);
    case (k)
      1:       return COS_EIGHTH;
      2:       return ROOT_HALF;
      3:       return SIN_EIGHTH;
      5:       return -SIN_EIGHTH;
      6:       return -ROOT_HALF;
      7:       return -COS_EIGHTH;
      default: return '0;
    endcase
  endfunction

  function automatic logic signed [ROOT_W-1:0] eighth_sin(input int k);
    case (k)
      1, 7:    return SIN_EIGHTH;
      2, 6:    return ROOT_HALF;
      default: return COS_EIGHTH;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      f_hold_re[l] <= e_re[l];
      f_hold_im[l] <= e_im[l];
      if (l > 8 && l != 12) begin
        f_ac[l] <= e_re[l] * eighth_cos(l - 8);
        f_as[l] <= e_re[l] * eighth_sin(l - 8);
        f_bc[l] <= e_im[l] * eighth_cos(l - 8);
        f_bs[l] <= e_im[l] * eighth_sin(l - 8);
      end
    end
  end

  // (a + jb)(c + js) = (ac - bs) + j(as + bc), rounded back to Q.0 ahead of
  // the butterfly in the same cycle
  always_comb begin
    for (int l = 0; l < L; l++) begin
      if (l == 12) begin
        g_re[l] = -f_hold_im[l];
        g_im[l] = f_hold_re[l];
      end else if (l > 8) begin
        g_re[l] = W4'((f_ac[l] - f_bs[l] + C8_W'(ROOT_ROUND)) >>> ROOT_FRAC);
        g_im[l] = W4'((f_as[l] + f_bc[l] + C8_W'(ROOT_ROUND)) >>> ROOT_FRAC);
      end else begin
        g_re[l] = f_hold_re[l];
        g_im[l] = f_hold_im[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 8; i++) begin
      h_re[i]   <= W5'(g_re[i]) + W5'(g_re[i+8]);
      h_im[i]   <= W5'(g_im[i]) + W5'(g_im[i+8]);
      h_re[i+8] <= W5'(g_re[i]) - W5'(g_re[i+8]);
      h_im[i+8] <= W5'(g_im[i]) - W5'(g_im[i+8]);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane twiddles
  // ---------------------------------------------------------------------------
  // Lane t0 of element m1 = bitrev(step) takes exp(+j 2 pi m1 t0 / W)
  // The multiplier takes h and the table entry into its own input register
  // and rounds away the twiddle's fraction in its output sum
  localparam int SPIN_STAGES = CMUL_LATENCY;
  localparam int SPIN_W = W5 + TW_W + 1 - TW_FRAC;

  logic        [SPIN_STAGES-1:0] spin_valid;
  job_tag_t                      spin_tag    [ SPIN_STAGES];
  twiddle_t                      spin_factor [           L];
  logic        [            1:0] spin_point;
  logic signed [     SPIN_W-1:0] spin_prod_re[           L];
  logic signed [     SPIN_W-1:0] spin_prod_im[           L];
  logic signed [         W5-1:0] spin_hold_re[CMUL_LATENCY];
  logic signed [         W5-1:0] spin_hold_im[CMUL_LATENCY];
  logic signed [         W5-1:0] f_re        [           L];
  logic signed [         W5-1:0] f_im        [           L];

  assign spin_point = 2'(reverse_bits(
    9'(lane_tag[LANE_STAGES-1].step), 4'(size_log) - 4'(LANE_BITS)
  ));

  // Lane l takes one of at most 4 factors for each size, so each lane has a
  // small table of constants in place of the quarter-wave table
  localparam int SIZES = SIZE_LOG_MAX - WLOG_MIN + 1;
  localparam int POINTS = 1 << (SIZE_LOG_MAX - LANE_BITS);

  logic spin_size;

  assign spin_size = size_log != 3'(WLOG_MIN);

  twiddle_t [SIZES-1:0][POINTS-1:0] spin_table[L];

  always_comb begin
    for (int l = 0; l < L; l++) begin
      for (int size = 0; size < SIZES; size++) begin
        for (int point = 0; point < POINTS; point++) begin
          spin_table[l][size][point] = twiddle(9'((point * l) << (9 - WLOG_MIN - size)));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spin_valid <= '0;
    else spin_valid <= {spin_valid[SPIN_STAGES-2:0], lane_valid[LANE_STAGES-1]};
  end

  always_comb begin
    for (int l = 0; l < L; l++) spin_factor[l] = spin_table[l][spin_size][spin_point];
  end

  always_ff @(posedge clk) begin
    spin_tag[0] <= lane_tag[LANE_STAGES-1];
    for (int s = 1; s < SPIN_STAGES; s++) spin_tag[s] <= spin_tag[s-1];
    spin_hold_re[0] <= h_re[0];
    spin_hold_im[0] <= h_im[0];
    for (int s = 1; s < CMUL_LATENCY; s++) begin
      spin_hold_re[s] <= spin_hold_re[s-1];
      spin_hold_im[s] <= spin_hold_im[s-1];
    end
  end

  for (genvar l = 1; l < L; l++) begin : g_spin
    ks_joint_est_cmul #(
      .A_W (W5),
      .B_W (TW_W),
      .DROP(TW_FRAC)
    ) u_cmul (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lane_valid[LANE_STAGES-1]),
      .a_re (h_re[l]),
      .a_im (h_im[l]),
      .b_re (spin_factor[l].re),
      .b_im (spin_factor[l].im),
      .p_re (spin_prod_re[l]),
      .p_im (spin_prod_im[l])
    );
  end

  assign spin_prod_re[0] = '0;
  assign spin_prod_im[0] = '0;

  always_comb begin
    f_re[0] = spin_hold_re[CMUL_LATENCY-1];
    f_im[0] = spin_hold_im[CMUL_LATENCY-1];
    for (int l = 1; l < L; l++) begin
      f_re[l] = W5'(spin_prod_re[l]);
      f_im[l] = W5'(spin_prod_im[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Delay-feedback stage, span 1
  // ---------------------------------------------------------------------------
  logic                   s1_valid;
  job_tag_t               s1_tag;
  logic signed [S1_W-1:0] s1_re    [L];
  logic signed [S1_W-1:0] s1_im    [L];

  ks_joint_est_sdf #(
    .SPAN (1),
    .IN_DW(W5)
  ) u_span1 (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (spin_valid[SPIN_STAGES-1]),
    .in_tag   (spin_tag[SPIN_STAGES-1]),
    .in_re    (f_re),
    .in_im    (f_im),
    .out_valid(s1_valid),
    .out_tag  (s1_tag),
    .out_re   (s1_re),
    .out_im   (s1_im)
  );

  // ---------------------------------------------------------------------------
  // Delay-feedback stage, span 2
  // ---------------------------------------------------------------------------
  // Second-half elements with odd step take +j
  logic                   use2;
  logic                   r2_valid;
  job_tag_t               r2_tag;
  logic signed [S1_W-1:0] r2_re    [L];
  logic signed [S1_W-1:0] r2_im    [L];
  logic                   s2_valid;
  job_tag_t               s2_tag;
  logic signed [S2_W-1:0] s2_re    [L];
  logic signed [S2_W-1:0] s2_im    [L];

  assign use2 = size_log == 3'(SIZE_LOG_MAX);

  assign r2_valid = s1_valid & use2;
  assign r2_tag = s1_tag;

  always_comb begin
    for (int l = 0; l < L; l++) begin
      if (s1_tag.step[1] && s1_tag.step[0]) begin
        r2_re[l] = -s1_im[l];
        r2_im[l] = s1_re[l];
      end else begin
        r2_re[l] = s1_re[l];
        r2_im[l] = s1_im[l];
      end
    end
  end

  ks_joint_est_sdf #(
    .SPAN (2),
    .IN_DW(S1_W)
  ) u_span2 (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (r2_valid),
    .in_tag   (r2_tag),
    .in_re    (r2_re),
    .in_im    (r2_im),
    .out_valid(s2_valid),
    .out_tag  (s2_tag),
    .out_re   (s2_re),
    .out_im   (s2_im)
  );

  // Stage 2 is bypassed below a 64-point transform
  logic                   x2_valid;
  job_tag_t               x2_tag;
  logic signed [S2_W-1:0] x2_re    [L];
  logic signed [S2_W-1:0] x2_im    [L];

  always_comb begin
    if (use2) begin
      x2_valid = s2_valid;
      x2_tag   = s2_tag;
      x2_re    = s2_re;
      x2_im    = s2_im;
    end else begin
      x2_valid = s1_valid;
      x2_tag   = s1_tag;
      for (int l = 0; l < L; l++) begin
        x2_re[l] = S2_W'(s1_re[l]);
        x2_im[l] = S2_W'(s1_im[l]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= x2_valid;
  end

  always_ff @(posedge clk) begin
    out_tag <= x2_tag;
    for (int l = 0; l < L; l++) begin
      out_data[l].re <= OUT_W'(x2_re[l]);
      out_data[l].im <= OUT_W'(x2_im[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_transform_size :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> wlog >= 3'(WLOG_MIN));

  a_size_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_q || out_valid |-> $stable(wlog));

  a_upper_half_wide :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_tag.step[2] |-> wlog > 3'(SIZE_LOG_MAX));
  // verilator lint_on SYNCASYNCNET

endmodule
