// =============================================================================
// ks_joint_est_writer.sv
// Pilot coefficients, then reciprocals and CSI
// =============================================================================
module ks_joint_est_writer
  import ks_pkg::*;
  import ks_joint_est_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       clear,
  input logic         [  CTX_W-1:0] ctx,
  input logic         [        3:0] log2n,
  input logic         [SCALE_W-1:0] scale,
  input logic         [        5:0] pilot_count,
  input occ_table_t                 occ_table,
  input pilot_table_t               pilot_table,

  // Pilots whose channel the write-back has stored
  input logic [ENGINE_LANES-1:0]              coef_en,
  input logic [ENGINE_LANES-1:0][PILOT_W-1:0] coef_pilot,
  input logic                                 channel_done,

  // Tap energy
  input logic           energy_valid,
  input logic [E_W-1:0] energy,

  // Estimate checks made before the stream
  input logic symbol_weak,
  input logic fallback,

  // Channel workspace reads. A coefficient read waits while its group of
  // bins is being written.
  input  logic                                   start_inverse,
  input  logic                                   read_hold,
  output logic    [ENGINE_LANES-1:0]             rd_en,
  output logic    [ENGINE_LANES-1:0][BANK_W-1:0] rd_bank,
  output logic    [ENGINE_LANES-1:0][       5:0] rd_addr,
  input  h_cplx_t [ENGINE_LANES-1:0]             rd_data,

  output logic     coef_valid,
  output coef_wr_t coef_wr,
  output logic     inv_valid,
  output inv_wr_t  inv_wr,
  output logic     coef_done,
  output logic     inverse_done,
  output logic     busy
);

  localparam int SQUARE_W = 2 * H_W;
  localparam int POWER_W = SQUARE_W + 1;
  localparam int SUM_W = H_W + 1;
  localparam int ZPROD_W = SUM_W + 16;
  localparam int SCALED_W = 20;
  localparam int CSI_PROD_W = SCALED_W + 16;
  localparam int RECIP_LATENCY = 6;
  localparam int CSI_DELAY = RECIP_LATENCY + 1;


  // round(2^16 / sqrt(2))
  localparam logic [16:0] ROOT_HALF = 17'd46341;

  // ---------------------------------------------------------------------------
  // Coefficient drain
  // ---------------------------------------------------------------------------
  // A pilot is ready once the write-back has stored its channel, and the
  // drain reads H' back from the bin workspace. A pilot that the occupied
  // table does not name becomes ready when the channel pass ends and is sent
  // as zero, so the last flag always comes.
  localparam int DRAIN_STAGES = 2;

  logic [PILOT_MAX-1:0] coef_ready;
  logic [PILOT_MAX-1:0] coef_named;
  logic [PILOT_MAX-1:0] coef_sent;
  logic [PILOT_MAX-1:0] coef_pending;
  logic [PILOT_MAX-1:0] coef_in_use;
  logic [  PILOT_W-1:0] coef_next;
  logic [          5:0] coef_count;
  logic                 coef_any;
  logic                 coef_take;
  logic                 coef_finished;
  logic [     SC_W-1:0] coef_position;

  always_comb begin
    for (int p = 0; p < PILOT_MAX; p++) coef_in_use[p] = 6'(p) < pilot_count;
  end

  assign coef_pending  = coef_ready & ~coef_sent & coef_in_use;
  assign coef_any      = |coef_pending;
  assign coef_take     = coef_any && !read_hold;
  assign coef_position = pilot_table[coef_next].position;

  always_comb begin
    coef_next = '0;
    for (int p = PILOT_MAX - 1; p >= 0; p--) begin
      if (coef_pending[p]) coef_next = PILOT_W'(p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_ready    <= '0;
      coef_named    <= '0;
      coef_sent     <= '0;
      coef_count    <= '0;
      coef_finished <= 1'b0;
    end else if (clear) begin
      coef_ready    <= '0;
      coef_named    <= '0;
      coef_sent     <= '0;
      coef_count    <= '0;
      coef_finished <= 1'b0;
    end else begin
      for (int l = 0; l < ENGINE_LANES; l++) begin
        if (coef_en[l]) begin
          coef_ready[coef_pilot[l]] <= 1'b1;
          coef_named[coef_pilot[l]] <= 1'b1;
        end
      end
      if (channel_done) coef_ready <= '1;
      if (coef_take) begin
        coef_sent[coef_next] <= 1'b1;
        coef_count           <= coef_count + 1'b1;
        if (coef_count == pilot_count - 1'b1) coef_finished <= 1'b1;
      end
    end
  end

  // Read, lane select, then turn and round
  logic    [DRAIN_STAGES-1:0] drain_valid;
  logic    [     PILOT_W-1:0] drain_pilot [DRAIN_STAGES];
  logic    [DRAIN_STAGES-1:0] drain_named;
  logic    [DRAIN_STAGES-1:0] drain_last;
  logic    [             1:0] drain_code  [DRAIN_STAGES];
  logic    [             1:0] drain_lane;
  h_cplx_t                    drain_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_valid <= '0;
    else if (clear) drain_valid <= '0;
    else drain_valid <= {drain_valid[DRAIN_STAGES-2:0], coef_take};
  end

  always_ff @(posedge clk) begin
    if (coef_take) begin
      drain_pilot[0] <= coef_next;
      drain_named[0] <= coef_named[coef_next];
      drain_last[0]  <= coef_count == pilot_count - 1'b1;
      drain_code[0]  <= pilot_table[coef_next].value;
      drain_lane     <= coef_position[1:0];
    end
    drain_pilot[1] <= drain_pilot[0];
    drain_named[1] <= drain_named[0];
    drain_last[1]  <= drain_last[0];
    drain_code[1]  <= drain_code[0];
    drain_data     <= rd_data[drain_lane];
  end

  // conj(H x) = conj(H') e^(j pi/4) conj(x), and e^(j pi/4) conj(x) is 1, -j,
  // +j or -1 for codes 0 to 3
  logic signed [H_W:0] turned_re;
  logic signed [H_W:0] turned_im;

  always_comb begin
    case (drain_code[1])
      2'd0: begin
        turned_re = (H_W + 1)'(drain_data.re);
        turned_im = -(H_W + 1)'(drain_data.im);
      end
      2'd1: begin
        turned_re = -(H_W + 1)'(drain_data.im);
        turned_im = -(H_W + 1)'(drain_data.re);
      end
      2'd2: begin
        turned_re = (H_W + 1)'(drain_data.im);
        turned_im = (H_W + 1)'(drain_data.re);
      end
      default: begin
        turned_re = -(H_W + 1)'(drain_data.re);
        turned_im = (H_W + 1)'(drain_data.im);
      end
    endcase
  end

  function automatic logic signed [BIN_W-1:0] round_bin(input logic signed [H_W:0] value);
    logic signed [H_W:0] rounded;
    rounded = (value + (H_W + 1)'(1 << (H_FRAC - 1))) >>> H_FRAC;
    if (rounded > (H_W + 1)'((1 << (BIN_W - 1)) - 1)) return BIN_W'((1 << (BIN_W - 1)) - 1);
    if (rounded < -(H_W + 1)'(1 << (BIN_W - 1))) return BIN_W'(-(1 << (BIN_W - 1)));
    return BIN_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) coef_valid <= 1'b0;
    else coef_valid <= drain_valid[DRAIN_STAGES-1] & ~clear;
  end

  always_ff @(posedge clk) begin
    if (drain_valid[DRAIN_STAGES-1]) begin
      coef_wr.ctx    <= ctx;
      coef_wr.pilot  <= drain_pilot[1];
      coef_wr.last   <= drain_last[1];
      coef_wr.coef.i <= drain_named[1] ? round_bin(turned_re) : '0;
      coef_wr.coef.q <= drain_named[1] ? round_bin(turned_im) : '0;
    end
  end

  assign coef_done = coef_finished && !(|drain_valid);

  // ---------------------------------------------------------------------------
  // Energy reciprocal
  // ---------------------------------------------------------------------------
  logic               energy_recip_valid;
  logic        [15:0] energy_mant;
  logic        [ 5:0] energy_exp;
  logic        [15:0] energy_mant_q;
  logic signed [ 7:0] csi_shift_q;

  ks_recip #(
    .IN_W (E_W),
    .OUT_W(16)
  ) u_energy_recip (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (energy_valid),
    .in_value (energy),
    .out_valid(energy_recip_valid),
    .out_mant (energy_mant),
    .out_exp  (energy_exp)
  );

  // csi = |H'|^2 mant >> (3 + exp + 2 H_FRAC + 2 scale - 2 log2n)
  always_ff @(posedge clk) begin
    if (energy_recip_valid) begin
      energy_mant_q <= energy_mant;
      csi_shift_q   <= 8'sd3 + 8'(energy_exp) + 8'(2 * H_FRAC) + 8'({scale, 1'b0}) - 8'({log2n, 1'b0});
    end
  end

  // ---------------------------------------------------------------------------
  // Inverse stream reads
  // ---------------------------------------------------------------------------
  logic              reading;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] last_beat;
  logic [       8:0] bin       [LANES];

  assign last_beat = BEAT_W'((1 << (log2n - 4'd2)) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= 1'b0;
      beat    <= '0;
    end else if (start_inverse) begin
      reading <= 1'b1;
      beat    <= '0;
    end else if (reading) begin
      beat <= beat + 1'b1;
      if (beat == last_beat) reading <= 1'b0;
    end
  end

  // A coefficient reads the aligned group of four bins that holds its
  // pilot, as a stream beat does, because every access of the banks enables
  // lanes 0 to 2. The group must then not be written in the same cycle.
  logic [BEAT_W-1:0] read_beat;

  assign read_beat = reading ? beat : coef_position[SC_W-1:2];

  always_comb begin
    rd_en   = '0;
    rd_bank = '0;
    rd_addr = '0;
    for (int l = 0; l < LANES; l++) begin
      bin[l]     = {read_beat, 2'(l)};
      rd_en[l]   = reading || coef_take;
      rd_bank[l] = bank_of(bin[l]);
      rd_addr[l] = bin[l][8:3];
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitudes
  // ---------------------------------------------------------------------------
  localparam int STAGES = 14;

  logic [STAGES-1:0] stage_valid;
  logic [BEAT_W-1:0] stage_beat  [STAGES];
  logic [ LANES-1:0] stage_null  [STAGES];
  logic [STAGES-1:0] stage_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[STAGES-2:0], reading};
  end

  always_ff @(posedge clk) begin
    stage_beat[0] <= beat;
    stage_last[0] <= beat == last_beat;
    for (int l = 0; l < LANES; l++) stage_null[0][l] <= occ_table[bin[l]].kind == SC_NULL;
    for (int s = 1; s < STAGES; s++) begin
      stage_beat[s] <= stage_beat[s-1];
      stage_null[s] <= stage_null[s-1];
      stage_last[s] <= stage_last[s-1];
    end
  end

  logic signed [SQUARE_W-1:0] square_re [LANES];
  logic signed [SQUARE_W-1:0] square_im [LANES];
  logic signed [   SUM_W-1:0] cross_re  [LANES];
  logic signed [   SUM_W-1:0] cross_im  [LANES];
  logic        [ POWER_W-1:0] power     [LANES];

  // The workspace read lands late in the cycle, so it is registered before
  // the squares
  h_cplx_t     [   LANES-1:0] rd_data_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) rd_data_q[l] <= rd_data[l];
  end

  // Squares, and conj(H') (1 + j) for the numerator
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      square_re[l] <= rd_data_q[l].re * rd_data_q[l].re;
      square_im[l] <= rd_data_q[l].im * rd_data_q[l].im;
      cross_re[l]  <= SUM_W'(rd_data_q[l].re) + SUM_W'(rd_data_q[l].im);
      cross_im[l]  <= SUM_W'(rd_data_q[l].re) - SUM_W'(rd_data_q[l].im);
    end
  end

  // Power of H'
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      power[l] <= POWER_W'(square_re[l]) + POWER_W'(square_im[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Channel energy floor
  // ---------------------------------------------------------------------------
  // Every occupied subcarrier adds |H'|^2 less the floor, so the mean over
  // them is under the floor exactly when the sum is negative
  localparam int FLOOR_POWER = CHANNEL_FLOOR << (2 * H_FRAC);
  localparam int TERM_W = POWER_W + 1;
  localparam int MARGIN_W = TERM_W + LOG2_NMAX;

  logic signed [  TERM_W-1:0] margin_term  [LANES];
  logic signed [MARGIN_W-1:0] margin_sum;
  logic signed [MARGIN_W-1:0] margin;
  logic                       channel_weak;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      margin_term[l] <= stage_null[3][l] ? '0 : TERM_W'(power[l]) - TERM_W'(FLOOR_POWER);
    end
  end

  always_comb begin
    margin_sum = '0;
    for (int l = 0; l < LANES; l++) margin_sum += MARGIN_W'(margin_term[l]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) margin <= '0;
    else if (start_inverse) margin <= '0;
    else if (stage_valid[4]) margin <= margin + margin_sum;
  end

  assign channel_weak = margin < 0;

  // ---------------------------------------------------------------------------
  // Reciprocals
  // ---------------------------------------------------------------------------
  logic [15:0] mant[LANES];
  logic [5:0] exponent[LANES];
  logic [LANES-1:0] recip_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_recip
    ks_recip #(
      .IN_W (POWER_W),
      .OUT_W(16)
    ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[3]),
      .in_value (power[l]),
      .out_valid(recip_valid[l]),
      .out_mant (mant[l]),
      .out_exp  (exponent[l])
    );
  end

  // Numerator and power wait beside the reciprocal
  localparam int NUM_DELAY = RECIP_LATENCY + 2;

  logic signed [SUM_W-1:0] num_re[NUM_DELAY][LANES];
  logic signed [SUM_W-1:0] num_im[NUM_DELAY][LANES];

  always_ff @(posedge clk) begin
    num_re[0] <= cross_re;
    num_im[0] <= cross_im;
    for (int s = 1; s < NUM_DELAY; s++) begin
      num_re[s] <= num_re[s-1];
      num_im[s] <= num_im[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // CSI, beside the reciprocal
  // ---------------------------------------------------------------------------
  logic [  SCALED_W-1:0] csi_scaled[    LANES];
  logic [CSI_PROD_W-1:0] csi_prod  [    LANES];
  logic [     CSI_W-1:0] csi_value [    LANES];
  logic [     CSI_W-1:0] csi_hold  [CSI_DELAY] [LANES];
  logic [           5:0] csi_pre;
  logic [           4:0] csi_post;

  // The power is cut to 20 bits before the multiply, losing at most half an
  // LSB of the result, and a power above 20 bits saturates the weight anyway.
  always_comb begin
    if (csi_shift_q <= 8'sd0) begin
      csi_pre  = '0;
      csi_post = '0;
    end else if (csi_shift_q > 8'sd16) begin
      csi_pre  = 6'(csi_shift_q - 8'sd16);
      csi_post = 5'd16;
    end else begin
      csi_pre  = '0;
      csi_post = 5'(csi_shift_q);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic [POWER_W-1:0] cut;
      cut = power[l] >> csi_pre;
      csi_scaled[l] <= cut >= POWER_W'(1 << SCALED_W) ? '1 : SCALED_W'(cut);
      csi_prod[l] <= csi_scaled[l] * energy_mant_q;
      csi_value[l] <= (csi_prod[l] >> csi_post) > CSI_PROD_W'(16'hffff) ? 16'hffff
                      : CSI_W'(csi_prod[l] >> csi_post);
    end
    csi_hold[0] <= csi_value;
    for (int s = 1; s < CSI_DELAY; s++) csi_hold[s] <= csi_hold[s-1];
  end

  // ---------------------------------------------------------------------------
  // Mantissa and shift
  // ---------------------------------------------------------------------------
  // 1/H = conj(H') (1 + j) / (sqrt(2) |H'|^2) 2^H_FRAC. With |H'|^2 in
  // [2^e, 2^(e+1)) the shift is ceil(e/2) - H_FRAC, and M lands in
  // [2^13, 2^15).
  logic        [       15:0] mant_half[LANES];
  logic        [        5:0] exp_q    [    2] [LANES];
  logic signed [ZPROD_W-1:0] z_re_prod[LANES];
  logic signed [ZPROD_W-1:0] z_im_prod[LANES];
  logic signed [ZPROD_W-1:0] z_re     [LANES];
  logic signed [ZPROD_W-1:0] z_im     [LANES];
  logic signed [  BIN_W-1:0] m_re     [LANES];
  logic signed [  BIN_W-1:0] m_im     [LANES];
  logic        [SHIFT_W-1:0] m_shift  [LANES];

  // The placement shift runs from -(H_FRAC - 1) to 22 for exponents up to
  // 42, so the product is lifted by H_FRAC - 1 bits and shifted right only.
  localparam int LIFT = H_FRAC - 1;
  localparam int PLACE_W = ZPROD_W + LIFT + 1;
  localparam int RIGHT_MAX = (POWER_W + 1) / 2 + 1;

  function automatic logic signed [BIN_W-1:0] place(input logic signed [ZPROD_W-1:0] value,
                                                    input logic [4:0] amount);
    logic signed [PLACE_W-1:0] moved;
    moved = PLACE_W'(value) <<< LIFT;
    if (amount != '0) moved = moved + (PLACE_W'(1) <<< (amount - 5'd1));
    moved = moved >>> amount;
    if (moved > PLACE_W'((1 << (BIN_W - 1)) - 1)) return BIN_W'((1 << (BIN_W - 1)) - 1);
    if (moved < -PLACE_W'((1 << (BIN_W - 1)) - 1)) return BIN_W'(-((1 << (BIN_W - 1)) - 1));
    return BIN_W'(moved);
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic [32:0] rooted;
      rooted = mant[l] * ROOT_HALF;
      mant_half[l] <= 16'((rooted + 33'(1 << 15)) >> 16);
      exp_q[0][l]  <= exponent[l];
      exp_q[1][l]  <= exp_q[0][l];
      z_re_prod[l] <= num_re[NUM_DELAY-1][l] * $signed({1'b0, mant_half[l]});
      z_im_prod[l] <= num_im[NUM_DELAY-1][l] * $signed({1'b0, mant_half[l]});
      z_re[l]      <= z_re_prod[l];
      z_im[l]      <= z_im_prod[l];
    end
  end

  // Mantissa placement. The shifts are worked out a cycle ahead, beside the
  // product sums, so that the placement stage holds only the shifter.
  logic signed [6:0] shift_wanted[LANES];
  logic signed [6:0] shift_used  [LANES];
  logic signed [6:0] right       [LANES];
  logic signed [6:0] used_q      [LANES];
  logic        [4:0] right_q     [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      shift_wanted[l] = 7'((exp_q[1][l] + 6'd1) >> 1) - 7'(H_FRAC);
      shift_used[l]   = shift_wanted[l] < 0 ? '0 : shift_wanted[l];
      right[l]        = 7'sd1 + 7'(exp_q[1][l]) - 7'(H_FRAC) - shift_used[l];
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      used_q[l]  <= shift_used[l];
      right_q[l] <= 5'(right[l] + 7'(LIFT));
      m_re[l]    <= place(z_re[l], right_q[l]);
      m_im[l]    <= place(z_im[l], right_q[l]);
      m_shift[l] <= SHIFT_W'(used_q[l]);
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid    <= 1'b0;
      inverse_done <= 1'b0;
    end else begin
      inv_valid    <= stage_valid[STAGES-1];
      inverse_done <= stage_valid[STAGES-1] & stage_last[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    inv_wr.ctx  <= ctx;
    inv_wr.beat <= stage_beat[STAGES-1];
    inv_wr.last <= stage_last[STAGES-1];
    inv_wr.est  <= '0;
    if (stage_last[STAGES-1]) begin
      inv_wr.est.fallback <= fallback;
      inv_wr.est.failed   <= symbol_weak || channel_weak;
    end
    for (int l = 0; l < LANES; l++) begin
      if (stage_null[STAGES-1][l]) begin
        inv_wr.entry[l] <= '0;
      end else begin
        inv_wr.entry[l].inv.mant.i <= m_re[l];
        inv_wr.entry[l].inv.mant.q <= m_im[l];
        inv_wr.entry[l].inv.shift  <= SHIFT_W'(m_shift[l]);
        inv_wr.entry[l].csi        <= csi_hold[CSI_DELAY-1][l];
      end
    end
  end

  assign busy = coef_any | (|drain_valid) | coef_valid | reading | (|stage_valid) | inv_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_coef_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    coef_valid |-> coef_wr.pilot < PILOT_W'(pilot_count) || pilot_count == 6'd32);

  a_coef_before_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_inverse |-> coef_finished && !coef_any && !(|drain_valid));

  a_drain_not_streaming :
  assert property (@(posedge clk) disable iff (!rst_n) !(coef_any && reading));

  a_inverse_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_valid && !inv_wr.last |=> !inv_valid || inv_wr.beat == $past(
    inv_wr.beat
  ) + 1'b1);

  for (genvar l = 0; l < LANES; l++) begin : g_placement_check
    a_placement_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[STAGES-3] |-> right[l] >= -7'(LIFT) && right[l] <= 7'(RIGHT_MAX));
  end

  a_reciprocals_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    |recip_valid |-> &recip_valid && stage_valid[RECIP_LATENCY+3]);
  // verilator lint_on SYNCASYNCNET

endmodule
