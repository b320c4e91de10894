// =============================================================================
// ks_joint_est_feed.sv
// Projection jobs from the captured bins
// =============================================================================
module ks_joint_est_feed
  import ks_pkg::*;
  import ks_joint_est_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 start,
  input  logic      [     3:0] log2n,
  input  logic      [     2:0] wlog,
  input  logic      [     1:0] qhalf,
  input  fp_table_t            fp_table,
  input  logic      [BEAT_W:0] captured,
  output logic                 busy,

  // Bank reads
  output logic    [ENGINE_LANES-1:0]                rd_en,
  output logic    [ENGINE_LANES-1:0][WS_BANK_W-1:0] rd_bank,
  output logic    [ENGINE_LANES-1:0][WS_ADDR_W-1:0] rd_addr,
  input  h_cplx_t [ENGINE_LANES-1:0]                rd_data,

  // Engine input
  output logic      out_valid,
  output job_tag_t  out_tag,
  output in_lanes_t out_data
);

  // ---------------------------------------------------------------------------
  // Job counters
  // ---------------------------------------------------------------------------
  logic               running;
  logic [CLASS_W-1:0] block;
  logic [ SLOT_W-1:0] slot;
  logic [ STEP_W-1:0] step;
  logic [CLASS_W-1:0] last_block;
  logic [ SLOT_W-1:0] first_slot;
  logic [ SLOT_W-1:0] last_slot;
  logic [ STEP_W-1:0] last_step;
  logic [        3:0] class_bits;
  logic [        2:0] size_log;
  logic [ STEP_W-1:0] step_mask;
  logic [   BEAT_W:0] needed;
  logic               ready;
  logic               issue;
  logic               issue_q;

  // A 128-tap window takes 64-bin classes and reads each class twice, as
  // steps 0 to 3 and 4 to 7
  assign size_log = wlog > 3'd6 ? 3'd6 : wlog;
  assign step_mask = STEP_W'((1 << (4'(size_log) - 4'(LANE_BITS))) - 1);
  assign class_bits = log2n - 4'(size_log);
  assign last_block = CLASS_W'((1 << class_bits) - 1);
  assign first_slot = SLOT_W'(2) - SLOT_W'(qhalf);
  assign last_slot = SLOT_W'(2) + SLOT_W'(qhalf);
  assign last_step = STEP_W'((1 << (4'(wlog) - 4'(LANE_BITS))) - 1);

  // Block b is complete once (b + 1) W / 4 beats are written
  assign needed = (BEAT_W + 1)'((9'(block) + 9'd1) << (size_log - 3'd2));
  assign ready = captured >= needed;
  assign issue = running && (ready || step != '0 || slot != first_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      block   <= '0;
      slot    <= '0;
      step    <= '0;
    end else if (start) begin
      running <= 1'b1;
      block   <= '0;
      slot    <= first_slot;
      step    <= '0;
    end else if (issue) begin
      step <= step + 1'b1;
      if (step == last_step) begin
        step <= '0;
        slot <= slot + 1'b1;
        if (slot == last_slot) begin
          slot  <= first_slot;
          block <= block + 1'b1;
          if (block == last_block) running <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bin reads and pilot codes
  // ---------------------------------------------------------------------------
  // Sequence index 16 step + l of block b holds bin bitrev(index). The product
  // for component q at that bin uses the pilot of subcarrier bin - q.
  job_tag_t                            tag_q;
  logic        [ENGINE_LANES-1:0][1:0] code_q;
  logic        [     CLASS_W-1:0]      block_class;
  logic signed [             3:0]      component;
  logic        [             8:0]      index       [ENGINE_LANES];
  logic        [             8:0]      bin         [ENGINE_LANES];

  assign block_class = CLASS_W'(reverse_bits(9'(block), class_bits));
  assign component   = 4'(slot) - 4'sd2;

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      index[l]   = 9'((9'(block) << size_log) + {1'b0, step & step_mask, 4'(l)});
      bin[l]     = reverse_bits(index[l], log2n);
      rd_en[l]   = issue;
      rd_bank[l] = ws_bank_of(index[l]);
      rd_addr[l] = WS_ADDR_W'(index[l][8:LANE_BITS]);
    end
  end

  // The top four bits of lane l's bin are l reversed, and the component
  // moves them by at most one, so each lane reads three slices of the
  // table for each N instead of all 512 entries
  logic [ENGINE_LANES-1:0][1:0] lane_code;

  localparam int SLICE = NMAX / ENGINE_LANES;

  // Slice s of size n holds the entries whose top four bits are those of
  // the lane moved by s - 1. The slices are wiring, with constant indices.
  logic [3:0][2:0][SLICE-1:0][1:0] code_slice[ENGINE_LANES];
  logic [3:0][9:0]                 moved     [ENGINE_LANES];

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      for (int size = 0; size < 4; size++) begin
        for (int move = 0; move < 3; move++) begin
          for (int low = 0; low < SLICE; low++) begin
            int top;
            top = (((l & 1) << 3) | ((l & 2) << 1) | ((l & 4) >> 1) | ((l & 8) >> 3)) + move - 1;
            code_slice[l][size][move][low] = low < (1 << (size + 2))
                ? fp_table[((top & 15) << (size + 2)) | low] : 2'd0;
          end
        end
        moved[l][size] = 10'(bin[l] & 9'((1 << (size + 2)) - 1)) - 10'(component);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      logic [1:0] size;
      logic [9:0] shifted;
      logic [8:0] low_mask;
      size     = 2'(log2n - 4'd6);
      shifted  = moved[l][size];
      low_mask = 9'((9'd1 << (4'(size) + 4'd2)) - 9'd1);
      if (shifted[9]) lane_code[l] = code_slice[l][size][0][5'(shifted[8:0]&low_mask)];
      else if (shifted[8:0] > low_mask)
        lane_code[l] = code_slice[l][size][2][5'(shifted[8:0]&low_mask)];
      else lane_code[l] = code_slice[l][size][1][5'(shifted[8:0])];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_q <= 1'b0;
    else issue_q <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      tag_q.hpass <= 1'b0;
      tag_q.slot <= slot;
      tag_q.cls <= block_class;
      tag_q.first <= block == '0;
      tag_q.last <= block == last_block && slot == last_slot;
      tag_q.step <= step;
      code_q <= lane_code;
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot rotation
  // ---------------------------------------------------------------------------
  // e^(j pi/4) conj(x) is 1, -j, +j or -1 for codes 0 to 3. The common
  // e^(j pi/4) cancels in the matrix and is restored on the channel.
  in_lanes_t rotated;

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      case (code_q[l])
        2'd0: begin
          rotated[l].re = IN_W'(rd_data[l].re);
          rotated[l].im = IN_W'(rd_data[l].im);
        end
        2'd1: begin
          rotated[l].re = IN_W'(rd_data[l].im);
          rotated[l].im = -IN_W'(rd_data[l].re);
        end
        2'd2: begin
          rotated[l].re = -IN_W'(rd_data[l].im);
          rotated[l].im = IN_W'(rd_data[l].re);
        end
        default: begin
          rotated[l].re = -IN_W'(rd_data[l].re);
          rotated[l].im = -IN_W'(rd_data[l].im);
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= issue_q;
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      out_tag  <= tag_q;
      out_data <= rotated;
    end
  end

  assign busy = running | issue_q | out_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilator lint_off SYNCASYNCNET
  a_block_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && step == '0 && slot == first_slot |-> captured >= needed);

  a_block_range :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> block <= last_block);

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    running |-> slot >= first_slot && slot <= last_slot);

  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  // verilator lint_on SYNCASYNCNET

endmodule
