// =============================================================================
// ks_joint_est_edges.sv
// Projection taps outside the workspace span
// =============================================================================
module ks_joint_est_edges
  import ks_joint_est_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input logic [3:0] log2n,
  input logic [2:0] wlog,

  // Class products of the combining, as they enter the running sums
  input logic     in_valid,
  // verilator lint_off UNUSEDSIGNAL
  // The pass and last-class flags of the tag do not apply here
  input job_tag_t in_tag,
  // verilator lint_on UNUSEDSIGNAL
  input v_lanes_t in_data,

  // Read port, data one cycle after the request
  input  logic                    rd_en,
  input  logic       [SLOT_W-1:0] rd_slot,
  input  edge_side_e              rd_side,
  output v_lanes_t                rd_data
);

  localparam int L = ENGINE_LANES;
  localparam int SLOTS = UNKNOWNS + 1;
  localparam int ROT_W = V_W + 1;
  localparam int CONST_W = 18;

  // round(2^16 / sqrt(2))
  localparam logic signed [CONST_W-1:0] ROOT_HALF = 18'sd46341;

  // ---------------------------------------------------------------------------
  // Targets of a class product
  // ---------------------------------------------------------------------------
  // The product of tap t gives tap t - W (last step) or t + W (step 0) after a
  // turn by exp(-+j 2 pi (c - q) W / N), a multiple of pi/4 because W >= N/8.
  // A 128-tap window feeds the left group from step 7 and the right group from
  // step 0, so each group takes one product per class and slot. The noise
  // groups of slot q = 0 are taps N/2 to N/2 + 31 (N/2 + 15 at N = 64), which
  // are the products of steps 0 and 1 times (-1)^c.
  logic [STEP_W-1:0] last_step;
  logic [       1:0] turn_shift;
  logic [       2:0] class_step;
  logic              is_left;
  logic              is_right;
  logic              is_noise;
  logic              noise_two;

  assign last_step = STEP_W'((1 << (4'(wlog) - 4'(LANE_BITS))) - 1);
  assign turn_shift = 2'(4'(wlog) + 4'd3 - log2n);
  assign class_step = 3'(in_tag.cls) - 3'(in_tag.slot) + 3'd2;
  assign is_left = in_tag.step == last_step;
  assign is_right = in_tag.step == '0;
  assign noise_two = two_noise_groups(log2n);
  assign is_noise   = in_tag.slot == SLOT_W'(TAP_SLOT)
                      && (in_tag.step == '0 || (noise_two && in_tag.step == STEP_W'(1)));

  // ---------------------------------------------------------------------------
  // Stage 1, the odd eighth of a turn
  // ---------------------------------------------------------------------------
  logic                  turn_valid_q;
  logic                  turn_left_q;
  logic     [SLOT_W-1:0] turn_slot_q;
  logic                  turn_first_q;
  logic     [       2:0] octant_q;
  v_lanes_t              turn_data_q;
  logic                  noise_valid_q;
  logic                  noise_high_q;
  logic                  noise_negate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid_q  <= 1'b0;
      noise_valid_q <= 1'b0;
    end else begin
      turn_valid_q  <= in_valid && (is_left || is_right);
      noise_valid_q <= in_valid && is_noise;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      turn_left_q    <= is_left;
      turn_slot_q    <= in_tag.slot;
      turn_first_q   <= in_tag.first;
      octant_q       <= is_left ? 3'(-(class_step << turn_shift)) : 3'(class_step << turn_shift);
      turn_data_q    <= in_data;
      noise_high_q   <= in_tag.step != '0;
      noise_negate_q <= in_tag.cls[0];
    end
  end

  // (a + jb) exp(j pi/4) = ((a - b) + j (a + b)) / sqrt(2)
  function automatic logic signed [ROT_W-1:0] root_half(input logic signed [ROT_W-1:0] value);
    logic signed [ROT_W+CONST_W-1:0] product;
    product = (ROT_W + CONST_W)'(value) * (ROT_W + CONST_W)'(ROOT_HALF);
    return ROT_W'((product + (ROT_W + CONST_W)'(1 << 15)) >>> 16);
  endfunction

  logic                     quarter_valid_q;
  logic                     quarter_left_q;
  logic        [SLOT_W-1:0] quarter_slot_q;
  logic                     quarter_first_q;
  logic        [       1:0] quarter_q;
  logic signed [ ROT_W-1:0] eighth_re_q     [L];
  logic signed [ ROT_W-1:0] eighth_im_q     [L];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quarter_valid_q <= 1'b0;
    else quarter_valid_q <= turn_valid_q;
  end

  always_ff @(posedge clk) begin
    if (turn_valid_q) begin
      quarter_left_q  <= turn_left_q;
      quarter_slot_q  <= turn_slot_q;
      quarter_first_q <= turn_first_q;
      quarter_q       <= octant_q[2:1];
      for (int l = 0; l < L; l++) begin
        logic signed [ROT_W-1:0] re;
        logic signed [ROT_W-1:0] im;
        re = ROT_W'(turn_data_q[l].re);
        im = ROT_W'(turn_data_q[l].im);
        eighth_re_q[l] <= octant_q[0] ? root_half(re - im) : re;
        eighth_im_q[l] <= octant_q[0] ? root_half(re + im) : im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, quarter turn and running sums
  // ---------------------------------------------------------------------------
  v_lanes_t left_sum[SLOTS];
  v_lanes_t right_sum[SLOTS];
  v_lanes_t noise_sum[2];

  // Slots past the last never occur. The clamp keeps every array read in
  // range for synthesis.
  function automatic logic [SLOT_W-1:0] in_slots(input logic [SLOT_W-1:0] value);
    return value > SLOT_W'(SLOTS - 1) ? SLOT_W'(SLOTS - 1) : value;
  endfunction

  v_lanes_t edge_old;
  v_lanes_t edge_new;
  v_lanes_t noise_new;

  always_comb begin
    for (int l = 0; l < L; l++) begin
      logic signed [ROT_W-1:0] re;
      logic signed [ROT_W-1:0] im;
      case (quarter_q)
        2'd0: begin
          re = eighth_re_q[l];
          im = eighth_im_q[l];
        end
        2'd1: begin
          re = -eighth_im_q[l];
          im = eighth_re_q[l];
        end
        2'd2: begin
          re = -eighth_re_q[l];
          im = -eighth_im_q[l];
        end
        default: begin
          re = eighth_im_q[l];
          im = -eighth_re_q[l];
        end
      endcase
      edge_old[l] = quarter_left_q ? left_sum[in_slots(quarter_slot_q)][l] :
        right_sum[in_slots(quarter_slot_q)][l];
      if (quarter_first_q) begin
        edge_new[l].re = clip_v(V_SUM_W'(re));
        edge_new[l].im = clip_v(V_SUM_W'(im));
      end else begin
        edge_new[l].re = clip_v(V_SUM_W'(re) + V_SUM_W'(edge_old[l].re));
        edge_new[l].im = clip_v(V_SUM_W'(im) + V_SUM_W'(edge_old[l].im));
      end
    end
  end

  // The noise groups need only a sign, so they are summed a stage earlier
  always_comb begin
    for (int l = 0; l < L; l++) begin
      logic signed [V_SUM_W-1:0] re;
      logic signed [V_SUM_W-1:0] im;
      re = noise_negate_q ? -V_SUM_W'(turn_data_q[l].re) : V_SUM_W'(turn_data_q[l].re);
      im = noise_negate_q ? -V_SUM_W'(turn_data_q[l].im) : V_SUM_W'(turn_data_q[l].im);
      if (turn_first_q) begin
        noise_new[l].re = clip_v(re);
        noise_new[l].im = clip_v(im);
      end else begin
        noise_new[l].re = clip_v(re + V_SUM_W'(noise_sum[noise_high_q][l].re));
        noise_new[l].im = clip_v(im + V_SUM_W'(noise_sum[noise_high_q][l].im));
      end
    end
  end

  // The first class loads each group, so the store needs no clearing
  always_ff @(posedge clk) begin
    if (quarter_valid_q) begin
      if (quarter_left_q) left_sum[in_slots(quarter_slot_q)] <= edge_new;
      else right_sum[in_slots(quarter_slot_q)] <= edge_new;
    end
    if (noise_valid_q) noise_sum[noise_high_q] <= noise_new;
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rd_en) begin
      case (rd_side)
        EDGE_LEFT:  rd_data <= left_sum[in_slots(rd_slot)];
        EDGE_RIGHT: rd_data <= right_sum[in_slots(rd_slot)];
        EDGE_NOISE: rd_data <= noise_sum[0];
        default:    rd_data <= noise_sum[1];
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_eighths_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> 4'(wlog) + 4'd3 >= log2n && 4'(wlog) <= log2n - 4'd1);

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_tag.slot <= SLOT_W'(SLOTS - 1));

  a_read_after_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> !in_valid && !turn_valid_q && !quarter_valid_q && !noise_valid_q);

  a_read_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_slot <= SLOT_W'(SLOTS - 1));
  // verilator lint_on SYNCASYNCNET

endmodule
