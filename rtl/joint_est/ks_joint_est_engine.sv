// =============================================================================
// ks_joint_est_engine.sv
// Eight-lane W-point inverse transform, bit-reversed input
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
  localparam int W1 = IN_W + 1;
  localparam int W2 = IN_W + 2;
  localparam int W3 = IN_W + 3;
  localparam int W4 = IN_W + 4;
  localparam int S1_W = W4 + 1;
  localparam int S2_W = W4 + 2;
  localparam int S3_W = W4 + 3;
  localparam int S4_W = W4 + 4;
  localparam int ROOT_W = 17;
  localparam int ROOT_FRAC = 16;
  localparam int TW_ROUND = 1 << (TW_FRAC - 1);
  localparam int ROOT_ROUND = 1 << (ROOT_FRAC - 1);

  // round(2^16 / sqrt(2))
  localparam logic signed [ROOT_W:0] ROOT_HALF = 18'sd46341;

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
  // Lane transform, stage 1
  // ---------------------------------------------------------------------------
  // Lane l holds point bitrev3(l) of the eight-point transform, so the three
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

  always_ff @(posedge clk) begin
    for (int i = 0; i < L; i += 2) begin
      a_re[i]   <= W1'(x_re[i]) + W1'(x_re[i+1]);
      a_im[i]   <= W1'(x_im[i]) + W1'(x_im[i+1]);
      a_re[i+1] <= W1'(x_re[i]) - W1'(x_re[i+1]);
      a_im[i+1] <= W1'(x_im[i]) - W1'(x_im[i+1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane transform, stage 2
  // ---------------------------------------------------------------------------
  logic signed [W2-1:0] b_re[L];
  logic signed [W2-1:0] b_im[L];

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
  // Lane transform, stage 3 twiddles
  // ---------------------------------------------------------------------------
  // Lanes 4 to 7 take exp(+j pi i / 4), i = 0..3, before the butterflies
  logic signed [W3-1:0] c_re[L];
  logic signed [W3-1:0] c_im[L];
  logic signed [W3+ROOT_W:0] root_re[2];
  logic signed [W3+ROOT_W:0] root_im[2];
  logic signed [W3-1:0] d_re[L];
  logic signed [W3-1:0] d_im[L];
  logic signed [W3-1:0] t_re[L];
  logic signed [W3-1:0] t_im[L];

  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      c_re[l] <= W3'(b_re[l]);
      c_im[l] <= W3'(b_im[l]);
    end
    c_re[5] <= W3'(b_re[5]) - W3'(b_im[5]);
    c_im[5] <= W3'(b_re[5]) + W3'(b_im[5]);
    c_re[6] <= -W3'(b_im[6]);
    c_im[6] <= W3'(b_re[6]);
    c_re[7] <= -W3'(b_re[7]) - W3'(b_im[7]);
    c_im[7] <= W3'(b_re[7]) - W3'(b_im[7]);
  end

  always_ff @(posedge clk) begin
    d_re <= c_re;
    d_im <= c_im;
    root_re[0] <= (W3 + ROOT_W + 1)'(c_re[5]) * (W3 + ROOT_W + 1)'(ROOT_HALF);
    root_im[0] <= (W3 + ROOT_W + 1)'(c_im[5]) * (W3 + ROOT_W + 1)'(ROOT_HALF);
    root_re[1] <= (W3 + ROOT_W + 1)'(c_re[7]) * (W3 + ROOT_W + 1)'(ROOT_HALF);
    root_im[1] <= (W3 + ROOT_W + 1)'(c_im[7]) * (W3 + ROOT_W + 1)'(ROOT_HALF);
  end

  always_ff @(posedge clk) begin
    t_re <= d_re;
    t_im <= d_im;
    t_re[5] <= W3'((root_re[0] + (W3 + ROOT_W + 1)'(ROOT_ROUND)) >>> ROOT_FRAC);
    t_im[5] <= W3'((root_im[0] + (W3 + ROOT_W + 1)'(ROOT_ROUND)) >>> ROOT_FRAC);
    t_re[7] <= W3'((root_re[1] + (W3 + ROOT_W + 1)'(ROOT_ROUND)) >>> ROOT_FRAC);
    t_im[7] <= W3'((root_im[1] + (W3 + ROOT_W + 1)'(ROOT_ROUND)) >>> ROOT_FRAC);
  end

  // ---------------------------------------------------------------------------
  // Lane transform, stage 3
  // ---------------------------------------------------------------------------
  logic signed [W4-1:0] e_re[L];
  logic signed [W4-1:0] e_im[L];

  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      e_re[i]   <= W4'(t_re[i]) + W4'(t_re[i+4]);
      e_im[i]   <= W4'(t_im[i]) + W4'(t_im[i+4]);
      e_re[i+4] <= W4'(t_re[i]) - W4'(t_re[i+4]);
      e_im[i+4] <= W4'(t_im[i]) - W4'(t_im[i+4]);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane twiddles
  // ---------------------------------------------------------------------------
  // Lane t0 of element m1 = bitrev(step) takes exp(+j 2 pi m1 t0 / W)
  localparam int SPIN_STAGES = CMUL_LATENCY + 2;

  logic        [SPIN_STAGES-1:0] spin_valid;
  job_tag_t                      spin_tag    [ SPIN_STAGES];
  logic signed [         W4-1:0] spin_re     [           L];
  logic signed [         W4-1:0] spin_im     [           L];
  twiddle_t                      spin_factor [           L];
  logic        [            8:0] spin_point;
  logic signed [      W4+TW_W:0] spin_prod_re[           L];
  logic signed [      W4+TW_W:0] spin_prod_im[           L];
  logic signed [         W4-1:0] spin_hold_re[CMUL_LATENCY];
  logic signed [         W4-1:0] spin_hold_im[CMUL_LATENCY];
  logic signed [         W4-1:0] f_re        [           L];
  logic signed [         W4-1:0] f_im        [           L];

  assign spin_point = reverse_bits(9'(lane_tag[LANE_STAGES-1].step), 4'(wlog) - 4'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spin_valid <= '0;
    else spin_valid <= {spin_valid[SPIN_STAGES-2:0], lane_valid[LANE_STAGES-1]};
  end

  always_ff @(posedge clk) begin
    spin_tag[0] <= lane_tag[LANE_STAGES-1];
    for (int s = 1; s < SPIN_STAGES; s++) spin_tag[s] <= spin_tag[s-1];
    spin_re <= e_re;
    spin_im <= e_im;
    for (int l = 0; l < L; l++) begin
      spin_factor[l] <= twiddle(9'((spin_point * 9'(l)) << (4'd9 - 4'(wlog))));
    end
    spin_hold_re[0] <= spin_re[0];
    spin_hold_im[0] <= spin_im[0];
    for (int s = 1; s < CMUL_LATENCY; s++) begin
      spin_hold_re[s] <= spin_hold_re[s-1];
      spin_hold_im[s] <= spin_hold_im[s-1];
    end
  end

  for (genvar l = 1; l < L; l++) begin : g_spin
    ks_joint_est_cmul #(
      .A_W(W4),
      .B_W(TW_W)
    ) u_cmul (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (spin_valid[0]),
      .a_re (spin_re[l]),
      .a_im (spin_im[l]),
      .b_re (spin_factor[l].re),
      .b_im (spin_factor[l].im),
      .p_re (spin_prod_re[l]),
      .p_im (spin_prod_im[l])
    );
  end

  assign spin_prod_re[0] = '0;
  assign spin_prod_im[0] = '0;

  always_ff @(posedge clk) begin
    f_re[0] <= spin_hold_re[CMUL_LATENCY-1];
    f_im[0] <= spin_hold_im[CMUL_LATENCY-1];
    for (int l = 1; l < L; l++) begin
      f_re[l] <= W4'((spin_prod_re[l] + (W4 + TW_W + 1)'(TW_ROUND)) >>> TW_FRAC);
      f_im[l] <= W4'((spin_prod_im[l] + (W4 + TW_W + 1)'(TW_ROUND)) >>> TW_FRAC);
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
    .IN_DW(W4)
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
  logic                   r2_valid;
  job_tag_t               r2_tag;
  logic signed [S1_W-1:0] r2_re    [L];
  logic signed [S1_W-1:0] r2_im    [L];
  logic                   s2_valid;
  job_tag_t               s2_tag;
  logic signed [S2_W-1:0] s2_re    [L];
  logic signed [S2_W-1:0] s2_im    [L];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r2_valid <= 1'b0;
    else r2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    r2_tag <= s1_tag;
    for (int l = 0; l < L; l++) begin
      if (s1_tag.step[1] && s1_tag.step[0]) begin
        r2_re[l] <= -s1_im[l];
        r2_im[l] <= s1_re[l];
      end else begin
        r2_re[l] <= s1_re[l];
        r2_im[l] <= s1_im[l];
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

  // ---------------------------------------------------------------------------
  // Delay-feedback stage, span 4
  // ---------------------------------------------------------------------------
  // Second-half elements take exp(+j pi (step mod 4) / 4)
  logic                          use4;
  logic        [            2:0] r4_valid;
  job_tag_t                      r4_tag    [3];
  logic        [            1:0] r4_kind   [2];
  logic signed [         S2_W:0] r4_a_re   [L];
  logic signed [         S2_W:0] r4_a_im   [L];
  logic signed [S2_W+ROOT_W+1:0] r4_prod_re[L];
  logic signed [S2_W+ROOT_W+1:0] r4_prod_im[L];
  logic signed [         S2_W:0] r4_b_re   [L];
  logic signed [         S2_W:0] r4_b_im   [L];
  logic signed [       S2_W-1:0] r4_re     [L];
  logic signed [       S2_W-1:0] r4_im     [L];
  logic                          s3_valid;
  job_tag_t                      s3_tag;
  logic signed [       S3_W-1:0] s3_re     [L];
  logic signed [       S3_W-1:0] s3_im     [L];

  assign use4 = wlog >= 3'd6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r4_valid <= '0;
    else r4_valid <= {r4_valid[1:0], s2_valid & use4};
  end

  always_ff @(posedge clk) begin
    r4_tag[0]  <= s2_tag;
    r4_tag[1]  <= r4_tag[0];
    r4_tag[2]  <= r4_tag[1];
    r4_kind[0] <= s2_tag.step[2] ? s2_tag.step[1:0] : 2'd0;
    r4_kind[1] <= r4_kind[0];
    for (int l = 0; l < L; l++) begin
      case (s2_tag.step[2] ? s2_tag.step[1:0] : 2'd0)
        2'd1: begin
          r4_a_re[l] <= (S2_W + 1)'(s2_re[l]) - (S2_W + 1)'(s2_im[l]);
          r4_a_im[l] <= (S2_W + 1)'(s2_re[l]) + (S2_W + 1)'(s2_im[l]);
        end
        2'd2: begin
          r4_a_re[l] <= -(S2_W + 1)'(s2_im[l]);
          r4_a_im[l] <= (S2_W + 1)'(s2_re[l]);
        end
        2'd3: begin
          r4_a_re[l] <= -(S2_W + 1)'(s2_re[l]) - (S2_W + 1)'(s2_im[l]);
          r4_a_im[l] <= (S2_W + 1)'(s2_re[l]) - (S2_W + 1)'(s2_im[l]);
        end
        default: begin
          r4_a_re[l] <= (S2_W + 1)'(s2_re[l]);
          r4_a_im[l] <= (S2_W + 1)'(s2_im[l]);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      r4_b_re[l]    <= r4_a_re[l];
      r4_b_im[l]    <= r4_a_im[l];
      r4_prod_re[l] <= (S2_W + ROOT_W + 2)'(r4_a_re[l]) * (S2_W + ROOT_W + 2)'(ROOT_HALF);
      r4_prod_im[l] <= (S2_W + ROOT_W + 2)'(r4_a_im[l]) * (S2_W + ROOT_W + 2)'(ROOT_HALF);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      if (r4_kind[1][0]) begin
        r4_re[l] <= S2_W'((r4_prod_re[l] + (S2_W + ROOT_W + 2)'(ROOT_ROUND)) >>> ROOT_FRAC);
        r4_im[l] <= S2_W'((r4_prod_im[l] + (S2_W + ROOT_W + 2)'(ROOT_ROUND)) >>> ROOT_FRAC);
      end else begin
        r4_re[l] <= S2_W'(r4_b_re[l]);
        r4_im[l] <= S2_W'(r4_b_im[l]);
      end
    end
  end

  ks_joint_est_sdf #(
    .SPAN (4),
    .IN_DW(S2_W)
  ) u_span4 (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (r4_valid[2]),
    .in_tag   (r4_tag[2]),
    .in_re    (r4_re),
    .in_im    (r4_im),
    .out_valid(s3_valid),
    .out_tag  (s3_tag),
    .out_re   (s3_re),
    .out_im   (s3_im)
  );

  // ---------------------------------------------------------------------------
  // Delay-feedback stage, span 8
  // ---------------------------------------------------------------------------
  // Second-half elements take exp(+j pi k / 8), k = step mod 8. The factors
  // are the constants cos(pi/8), sin(pi/8) and 1/sqrt(2) in Q.16, so the
  // products are constant multiplications.
  localparam logic signed [ROOT_W:0] COS_EIGHTH = 18'sd60547;
  localparam logic signed [ROOT_W:0] SIN_EIGHTH = 18'sd25080;
  localparam int C8_W = S3_W + ROOT_W + 1;

  logic                   use8;
  logic                   x3_valid;
  job_tag_t               x3_tag;
  logic signed [S3_W-1:0] x3_re    [L];
  logic signed [S3_W-1:0] x3_im    [L];
  logic        [     3:0] r8_valid;
  job_tag_t               r8_tag   [4];
  logic        [     2:0] r8_kind  [3];
  logic signed [S3_W-1:0] r8_a_re  [L];
  logic signed [S3_W-1:0] r8_a_im  [L];
  logic signed [C8_W-1:0] r8_ac    [L];
  logic signed [C8_W-1:0] r8_as    [L];
  logic signed [C8_W-1:0] r8_ar    [L];
  logic signed [C8_W-1:0] r8_a1    [L];
  logic signed [C8_W-1:0] r8_bc    [L];
  logic signed [C8_W-1:0] r8_bs    [L];
  logic signed [C8_W-1:0] r8_br    [L];
  logic signed [C8_W-1:0] r8_b1    [L];
  logic signed [  C8_W:0] r8_sum_re[L];
  logic signed [  C8_W:0] r8_sum_im[L];
  logic signed [S3_W-1:0] r8_re    [L];
  logic signed [S3_W-1:0] r8_im    [L];
  logic                   s4_valid;
  job_tag_t               s4_tag;
  logic signed [S4_W-1:0] s4_re    [L];
  logic signed [S4_W-1:0] s4_im    [L];

  assign use8 = wlog == 3'd7;

  // Stage 3 is bypassed below a 64-point transform
  always_comb begin
    if (use4) begin
      x3_valid = s3_valid;
      x3_tag   = s3_tag;
      x3_re    = s3_re;
      x3_im    = s3_im;
    end else begin
      x3_valid = s2_valid;
      x3_tag   = s2_tag;
      for (int l = 0; l < L; l++) begin
        x3_re[l] = S3_W'(s2_re[l]);
        x3_im[l] = S3_W'(s2_im[l]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r8_valid <= '0;
    else r8_valid <= {r8_valid[2:0], x3_valid & use8};
  end

  always_ff @(posedge clk) begin
    r8_tag[0]  <= x3_tag;
    r8_kind[0] <= x3_tag.step[3] ? x3_tag.step[2:0] : 3'd0;
    for (int s = 1; s < 4; s++) r8_tag[s] <= r8_tag[s-1];
    for (int s = 1; s < 3; s++) r8_kind[s] <= r8_kind[s-1];
    r8_a_re <= x3_re;
    r8_a_im <= x3_im;
  end

  // Constant products
  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      r8_ac[l] <= C8_W'(r8_a_re[l]) * C8_W'(COS_EIGHTH);
      r8_as[l] <= C8_W'(r8_a_re[l]) * C8_W'(SIN_EIGHTH);
      r8_ar[l] <= C8_W'(r8_a_re[l]) * C8_W'(ROOT_HALF);
      r8_a1[l] <= C8_W'(r8_a_re[l]) <<< ROOT_FRAC;
      r8_bc[l] <= C8_W'(r8_a_im[l]) * C8_W'(COS_EIGHTH);
      r8_bs[l] <= C8_W'(r8_a_im[l]) * C8_W'(SIN_EIGHTH);
      r8_br[l] <= C8_W'(r8_a_im[l]) * C8_W'(ROOT_HALF);
      r8_b1[l] <= C8_W'(r8_a_im[l]) <<< ROOT_FRAC;
    end
  end

  // Rotation by exp(+j pi k / 8) from the products of (a + jb)
  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      case (r8_kind[1])
        3'd1: begin
          r8_sum_re[l] <= (C8_W + 1)'(r8_ac[l]) - (C8_W + 1)'(r8_bs[l]);
          r8_sum_im[l] <= (C8_W + 1)'(r8_as[l]) + (C8_W + 1)'(r8_bc[l]);
        end
        3'd2: begin
          r8_sum_re[l] <= (C8_W + 1)'(r8_ar[l]) - (C8_W + 1)'(r8_br[l]);
          r8_sum_im[l] <= (C8_W + 1)'(r8_ar[l]) + (C8_W + 1)'(r8_br[l]);
        end
        3'd3: begin
          r8_sum_re[l] <= (C8_W + 1)'(r8_as[l]) - (C8_W + 1)'(r8_bc[l]);
          r8_sum_im[l] <= (C8_W + 1)'(r8_ac[l]) + (C8_W + 1)'(r8_bs[l]);
        end
        3'd4: begin
          r8_sum_re[l] <= -(C8_W + 1)'(r8_b1[l]);
          r8_sum_im[l] <= (C8_W + 1)'(r8_a1[l]);
        end
        3'd5: begin
          r8_sum_re[l] <= -(C8_W + 1)'(r8_as[l]) - (C8_W + 1)'(r8_bc[l]);
          r8_sum_im[l] <= (C8_W + 1)'(r8_ac[l]) - (C8_W + 1)'(r8_bs[l]);
        end
        3'd6: begin
          r8_sum_re[l] <= -(C8_W + 1)'(r8_ar[l]) - (C8_W + 1)'(r8_br[l]);
          r8_sum_im[l] <= (C8_W + 1)'(r8_ar[l]) - (C8_W + 1)'(r8_br[l]);
        end
        3'd7: begin
          r8_sum_re[l] <= -(C8_W + 1)'(r8_ac[l]) - (C8_W + 1)'(r8_bs[l]);
          r8_sum_im[l] <= (C8_W + 1)'(r8_as[l]) - (C8_W + 1)'(r8_bc[l]);
        end
        default: begin
          r8_sum_re[l] <= (C8_W + 1)'(r8_a1[l]);
          r8_sum_im[l] <= (C8_W + 1)'(r8_b1[l]);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < L; l++) begin
      r8_re[l] <= S3_W'((r8_sum_re[l] + (C8_W + 1)'(ROOT_ROUND)) >>> ROOT_FRAC);
      r8_im[l] <= S3_W'((r8_sum_im[l] + (C8_W + 1)'(ROOT_ROUND)) >>> ROOT_FRAC);
    end
  end

  ks_joint_est_sdf #(
    .SPAN (8),
    .IN_DW(S3_W)
  ) u_span8 (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (r8_valid[3]),
    .in_tag   (r8_tag[3]),
    .in_re    (r8_re),
    .in_im    (r8_im),
    .out_valid(s4_valid),
    .out_tag  (s4_tag),
    .out_re   (s4_re),
    .out_im   (s4_im)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= use8 ? s4_valid : x3_valid;
  end

  always_ff @(posedge clk) begin
    out_tag <= use8 ? s4_tag : x3_tag;
    for (int l = 0; l < L; l++) begin
      out_data[l].re <= use8 ? OUT_W'(s4_re[l]) : OUT_W'(x3_re[l]);
      out_data[l].im <= use8 ? OUT_W'(s4_im[l]) : OUT_W'(x3_im[l]);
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
  // verilator lint_on SYNCASYNCNET

endmodule
