// =============================================================================
// ks_sync_coarse.sv
// Coarse CFO from eight autocorrelation blocks
// =============================================================================
module ks_sync_coarse
  import ks_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      start,
  input  logic                      keep,
  input  logic                      cut,
  input  logic        [ TIME_W-1:0] event_stamp,
  input  logic                      block_valid,
  input  logic        [ TIME_W-1:0] block_stamp,
  input  logic                      settled,
  input  logic signed [       31:0] block_re,
  input  logic signed [       31:0] block_im,
  output logic                      busy,
  output logic                      summed,
  output logic                      angle_valid,
  output logic                      angle_late,
  output logic        [ TIME_W-1:0] angle_from,
  output logic signed [PHASE_W-1:0] cfo
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int BLOCKS = 8;
  localparam int SKIP_BLOCKS = 2;
  localparam int BLOCK_W = 32;
  localparam int SUM_W = BLOCK_W + $clog2(BLOCKS);
  localparam int XY_W = 16;
  localparam int TARGET_MSB = XY_W - 3;
  localparam int STAGES = 14;
  localparam int LAG_SHIFT = 12;
  localparam int COUNT_W = $clog2(BLOCKS + 1);
  localparam int SCALE_SHIFT_W = $clog2(SUM_W);
  localparam int START_REACH = 16;
  localparam int CUT_REACH = 12;
  localparam int BLOCK_APPLY = 96;
  localparam int CUT_APPLY = 100;
  localparam int DEPTH = BLOCKS + 2;
  localparam int DEPTH_W = $clog2(DEPTH + 1);
  localparam int BLOCK_LEN = 64;
  localparam int FALL_CLEAR = 76;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [XY_W-1:0] coord_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SCALE_SHIFT_W-1:0] shift_t;
  typedef logic [TIME_W-1:0] stamp_t;
  typedef logic signed [TIME_W-1:0] elapsed_t;

  typedef enum logic [2:0] {
    IDLE,
    SKIP,
    ACCUMULATE,
    SCALE,
    ROTATE,
    DONE
  } state_e;

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  // Two blocks after the trigger are skipped. The first can hold samples from
  // before the trigger. The trigger can come 24 samples into the training, so
  // the second can still pair a sample that holds a late path with one that
  // does not, which biases the angle on a channel with a strong late echo. A
  // cut (end of the plateau) drops the newest block, which can hold samples
  // past the short training. A block that reaches back before the settle of
  // the last gain change clears the sum, which starts again after it. A
  // restart keeps the last angle until a new one is taken, so a plateau cut
  // before its first block keeps the angle of the blocks before the restart.
  //
  // Blocks are chosen by their stamps, not by the cycle of the trigger or the
  // cut, because a block runs four cycles ahead of the metric of its beat and
  // a pause in the input changes how many blocks are in flight. A block counts
  // when its stamp is more than 16 samples past the trigger beat, and after a
  // cut when it lies at most 12 samples past the cut beat. The cut waits until
  // the block stage has passed that limit.
  state_e                    state_q;
  count_t                    blocks_q;
  sum_t                      sum_re_q;
  sum_t                      sum_im_q;
  sum_t                      previous_re_q;
  sum_t                      previous_im_q;
  logic                      use_previous_q;
  sum_t                      chosen_re;
  sum_t                      chosen_im;
  logic                      cfo_valid;
  logic signed [   XY_W-1:0] cordic_x;
  logic signed [   XY_W-1:0] cordic_y;
  logic        [   XY_W-1:0] cordic_z;
  logic                      cordic_valid;
  coord_t                    scaled_re_q;
  coord_t                    scaled_im_q;
  logic                      scaled_valid_q;
  stamp_t                    start_stamp_q;
  stamp_t                    limit_q;
  logic                      cutting_q;
  stamp_t                    decision_q;
  logic        [PHASE_W-1:0] angle;
  logic        [        1:0] late_first;
  logic                      late_ok;
  logic                      late_cut;
  logic                      late_q;
  logic                      late_pending_q;
  logic                      counted;
  logic                      passed;
  logic                      take_block;
  logic                      finish_cut;
  logic                      cut_now;
  logic                      cutting;
  stamp_t                    limit;

  assign cut_now    = cut && !cutting_q && (state_q == SKIP || state_q == ACCUMULATE);
  assign cutting    = cutting_q || cut_now;
  assign limit      = cutting_q ? limit_q : event_stamp + stamp_t'(CUT_REACH);
  assign counted    = elapsed_t'(block_stamp - start_stamp_q) > elapsed_t'(START_REACH)
                    && (!cutting || elapsed_t'(block_stamp - limit) <= 0);
  assign take_block = block_valid && counted;
  assign passed     = elapsed_t'(block_stamp - limit) >= 0;
  assign finish_cut = cutting && passed && !take_block;

  // ---------------------------------------------------------------------------
  // Blocks before the fall
  // ---------------------------------------------------------------------------
  // A restart can fall late in a training that joins the plateau of a burst,
  // and its own sum then holds too few blocks or none. So when a restarted
  // search is cut, the angle for det.cfo is taken again from the last eight
  // blocks that end at least 76 samples before the cut beat, which lie inside
  // the training for a burst of any length. The step is kept, because the
  // body is already being derotated when this angle is ready.
  logic signed [DEPTH-1:0][BLOCK_W-1:0] history_re_q;
  logic signed [DEPTH-1:0][BLOCK_W-1:0] history_im_q;
  logic        [DEPTH-1:0]              history_settled_q;
  logic        [DEPTH_W-1:0]            history_count_q;
  stamp_t                               newest_stamp_q;
  stamp_t                               trigger_stamp_q;
  logic                                 restarted_q;
  sum_t                                 late_re;
  sum_t                                 late_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_re_q      <= '0;
      history_im_q      <= '0;
      history_settled_q <= '0;
      history_count_q   <= '0;
      newest_stamp_q    <= '0;
      trigger_stamp_q   <= '0;
      restarted_q       <= 1'b0;
    end else if (start && !keep) begin
      history_count_q <= '0;
      trigger_stamp_q <= event_stamp;
      restarted_q     <= 1'b0;
    end else begin
      if (start) restarted_q <= 1'b1;
      if (block_valid && elapsed_t'(block_stamp - trigger_stamp_q) > elapsed_t'(START_REACH)) begin
        history_re_q      <= {history_re_q[DEPTH-2:0], block_re};
        history_im_q      <= {history_im_q[DEPTH-2:0], block_im};
        history_settled_q <= {history_settled_q[DEPTH-2:0], settled};
        newest_stamp_q    <= block_stamp;
        if (history_count_q != DEPTH_W'(DEPTH)) history_count_q <= history_count_q + 1'b1;
      end
    end
  end

  // Every block up to 4 samples before the cut beat is in the history at the
  // cut, so the choice depends on stamps only
  always_comb begin
    late_first = 2'd2;
    for (int j = 2; j >= 0; j--) begin
      if (elapsed_t'(event_stamp - newest_stamp_q + stamp_t'(j * BLOCK_LEN)) >= elapsed_t'(FALL_CLEAR)) begin
        late_first = 2'(j);
      end
    end
    late_ok = history_count_q >= DEPTH_W'(late_first) + DEPTH_W'(BLOCKS)
            && elapsed_t'(event_stamp - newest_stamp_q + stamp_t'(late_first) * stamp_t'(BLOCK_LEN))
               >= elapsed_t'(FALL_CLEAR);
    late_re = '0;
    late_im = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      late_ok = late_ok && history_settled_q[int'(late_first)+b];
      late_re = late_re + sum_t'($signed(history_re_q[int'(late_first)+b]));
      late_im = late_im + sum_t'($signed(history_im_q[int'(late_first)+b]));
    end
  end

  assign late_cut = cut && restarted_q && late_ok && !start && state_q != IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= IDLE;
      blocks_q       <= '0;
      sum_re_q       <= '0;
      sum_im_q       <= '0;
      previous_re_q  <= '0;
      previous_im_q  <= '0;
      use_previous_q <= 1'b0;
      late_q         <= 1'b0;
      late_pending_q <= 1'b0;
      start_stamp_q  <= '0;
      limit_q        <= '0;
      cutting_q      <= 1'b0;
      decision_q     <= '0;
    end else begin
      if (start) begin
        state_q        <= SKIP;
        blocks_q       <= '0;
        sum_re_q       <= '0;
        sum_im_q       <= '0;
        previous_re_q  <= '0;
        previous_im_q  <= '0;
        use_previous_q <= 1'b0;
        start_stamp_q  <= event_stamp;
        cutting_q      <= 1'b0;
        late_q         <= 1'b0;
        late_pending_q <= 1'b0;
      end else if (late_cut) begin
        // An angle already on its way still sets the step, and the late one
        // follows it
        sum_re_q       <= late_re;
        sum_im_q       <= late_im;
        use_previous_q <= 1'b0;
        cutting_q      <= 1'b0;
        if (state_q == SCALE || state_q == ROTATE) begin
          late_pending_q <= 1'b1;
          state_q        <= ROTATE;
        end else begin
          late_q  <= 1'b1;
          state_q <= SCALE;
        end
      end else begin
        if (cut_now) begin
          cutting_q <= 1'b1;
          limit_q   <= limit;
        end

        case (state_q)
          SKIP: begin
            if (finish_cut) begin
              cutting_q <= 1'b0;
              state_q   <= DONE;
            end else if (take_block) begin
              if (blocks_q == count_t'(SKIP_BLOCKS - 1)) begin
                blocks_q <= '0;
                state_q  <= ACCUMULATE;
              end else begin
                blocks_q <= blocks_q + 1'b1;
              end
            end
          end

          ACCUMULATE: begin
            if (finish_cut) begin
              cutting_q <= 1'b0;
              if (blocks_q == '0) begin
                state_q <= DONE;
              end else begin
                use_previous_q <= blocks_q != count_t'(1);
                decision_q     <= limit + stamp_t'(CUT_APPLY);
                state_q        <= SCALE;
              end
            end else if (take_block && !settled) begin
              previous_re_q <= '0;
              previous_im_q <= '0;
              sum_re_q      <= '0;
              sum_im_q      <= '0;
              blocks_q      <= '0;
            end else if (take_block) begin
              previous_re_q <= sum_re_q;
              previous_im_q <= sum_im_q;
              sum_re_q      <= sum_re_q + sum_t'(block_re);
              sum_im_q      <= sum_im_q + sum_t'(block_im);
              blocks_q      <= blocks_q + 1'b1;
              if (blocks_q == count_t'(BLOCKS - 1)) begin
                cutting_q  <= 1'b0;
                decision_q <= block_stamp + stamp_t'(BLOCK_APPLY);
                state_q    <= SCALE;
              end
            end
          end

          SCALE: state_q <= ROTATE;

          ROTATE: begin
            if (cfo_valid && late_pending_q) begin
              late_pending_q <= 1'b0;
              late_q         <= 1'b1;
              state_q        <= SCALE;
            end else if (cfo_valid) begin
              state_q <= DONE;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // The angle is ready 18 cycles after the block or cut that decides it. It
  // applies from the beat that would first have seen it with no pause, 96
  // samples after a deciding block and 100 after the last beat of a cut, which
  // no input can reach sooner.
  assign summed      = state_q == ACCUMULATE && !start && !finish_cut && take_block && settled;
  assign angle       = PHASE_W'(signed'(cordic_z)) << LAG_SHIFT;
  assign angle_valid = state_q == ROTATE && cfo_valid && !start;
  assign angle_late  = late_q;
  assign angle_from  = decision_q;
  assign busy = state_q == SCALE || state_q == ROTATE;
  assign cfo  = signed'(angle);

  // ---------------------------------------------------------------------------
  // Scaling into the CORDIC range
  // ---------------------------------------------------------------------------
  function automatic sum_t magnitude(sum_t value);
    return value < 0 ? -value : value;
  endfunction

  function automatic shift_t scale_shift(sum_t re, sum_t im);
    sum_t   bits;
    shift_t shift;
    bits  = magnitude(re) | magnitude(im);
    shift = '0;
    for (int b = TARGET_MSB; b < SUM_W; b++) begin
      if (bits[b]) shift = shift_t'(b - TARGET_MSB + 1);
    end
    return shift;
  endfunction

  assign chosen_re = use_previous_q ? previous_re_q : sum_re_q;
  assign chosen_im = use_previous_q ? previous_im_q : sum_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_re_q    <= '0;
      scaled_im_q    <= '0;
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= 1'b0;
      if (state_q == SCALE && !start) begin
        scaled_re_q    <= coord_t'(chosen_re >>> scale_shift(chosen_re, chosen_im));
        scaled_im_q    <= coord_t'(chosen_im >>> scale_shift(chosen_re, chosen_im));
        scaled_valid_q <= 1'b1;
      end
    end
  end

  assign cordic_valid = scaled_valid_q;
  assign cordic_x     = scaled_re_q;
  assign cordic_y     = scaled_im_q;

  // ---------------------------------------------------------------------------
  // Angle
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Only the angle of the vectoring result is used
  logic signed [XY_W-1:0] angle_x;
  logic signed [XY_W-1:0] angle_y;
  // verilator lint_on UNUSEDSIGNAL

  ks_cordic #(
    .XY_W     (XY_W),
    .Z_W      (XY_W),
    .STAGES   (STAGES),
    .VECTORING(1'b1)
  ) u_cordic (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cordic_valid),
    .in_x     (cordic_x),
    .in_y     (cordic_y),
    .in_z     ('0),
    .out_valid(cfo_valid),
    .out_x    (angle_x),
    .out_y    (angle_y),
    .out_z    (cordic_z)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_block_count : assert property (@(posedge clk) disable iff (!rst_n)
    blocks_q <= count_t'(BLOCKS));

  a_scaled_range : assert property (@(posedge clk) disable iff (!rst_n)
    scaled_valid_q |-> scaled_re_q < coord_t'(1 << TARGET_MSB) && scaled_re_q >= -coord_t'(1 << TARGET_MSB)
      && scaled_im_q < coord_t'(1 << TARGET_MSB) && scaled_im_q >= -coord_t'(1 << TARGET_MSB));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
