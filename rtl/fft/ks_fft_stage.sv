// =============================================================================
// ks_fft_stage.sv
// Delay-feedback radix-2 stage on four lanes
// =============================================================================
module ks_fft_stage
  import ks_pkg::*;
#(
  parameter int DEPTH = 64,
  parameter int IN_W  = 14
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            rotate_en,
  input  logic                            in_valid,
  input  logic [LANES-1:0][1:0][IN_W-1:0] in_data,
  output logic                            out_valid,
  output logic [LANES-1:0][1:0][  IN_W:0] out_data
);

  localparam int OUT_W = IN_W + 1;
  localparam int HALF_BIT = $clog2(DEPTH);
  localparam int ADDR_W = DEPTH > 1 ? HALF_BIT : 1;
  localparam int COUNT_W = HALF_BIT + 2;
  localparam int WORD_W = LANES * 2 * OUT_W;

  typedef logic [LANES-1:0][1:0][OUT_W-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam addr_t LAST_ADDR = addr_t'(DEPTH - 1);

  count_t count;
  addr_t  addr;
  logic   upper_half;
  logic   block_last;
  logic   rotate;

  logic   drain_active;
  addr_t  drain_addr;

  logic   fill_q;
  logic   butterfly_q;
  logic   drain_q;
  logic   rotate_q;
  word_t  hold_q;

  logic   read_en;
  logic   write_en;
  word_t  write_data;
  word_t  stored;

  word_t  sum;
  word_t  difference;
  word_t  out_q;
  logic   out_valid_q;

  // ---------------------------------------------------------------------------
  // Input position
  // ---------------------------------------------------------------------------
  if (DEPTH > 1) begin : g_addr
    assign addr = count[ADDR_W-1:0];
  end else begin : g_no_addr
    assign addr = '0;
  end

  assign upper_half = count[HALF_BIT];
  assign block_last = upper_half && addr == LAST_ADDR;

  assign rotate = rotate_en && upper_half && count[HALF_BIT+1];

  // The top bit only tells blocks apart for the rotation. It is held at zero
  // when the rotation is off, so that the counter is at zero between symbols.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (in_valid) begin
      count <= count + 1'b1;
      if (!rotate_en) count[COUNT_W-1] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain of the stored differences
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_addr   <= '0;
    end else if (drain_active) begin
      drain_addr <= drain_addr + 1'b1;
      if (drain_addr == LAST_ADDR) begin
        drain_active <= 1'b0;
        drain_addr   <= '0;
      end
    end else if (in_valid && block_last) begin
      drain_active <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline controls
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q      <= 1'b0;
      butterfly_q <= 1'b0;
      drain_q     <= 1'b0;
      rotate_q    <= 1'b0;
    end else begin
      fill_q      <= in_valid && !upper_half;
      butterfly_q <= in_valid && upper_half;
      drain_q     <= drain_active;
      if (in_valid) rotate_q <= rotate;
    end
  end

  // Multiplying the lower input by -j swaps its parts here, and the butterfly
  // below picks the matching add or subtract.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int l = 0; l < LANES; l++) begin
        hold_q[l][0] <= OUT_W'($signed(rotate ? in_data[l][1] : in_data[l][0]));
        hold_q[l][1] <= OUT_W'($signed(rotate ? in_data[l][0] : in_data[l][1]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  assign read_en    = drain_active || (in_valid && upper_half);
  assign write_en   = fill_q || butterfly_q;
  assign write_data = butterfly_q ? difference : hold_q;

  if (DEPTH > 1) begin : g_ram
    addr_t read_addr;
    addr_t addr_q;

    assign read_addr = drain_active ? drain_addr : addr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        addr_q <= '0;
      end else if (in_valid) begin
        addr_q <= addr;
      end
    end

    ks_ram_2p #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
    ) u_delay (
      .clk  (clk),
      .we   (write_en),
      .waddr(addr_q),
      .wdata(write_data),
      .re   (read_en),
      .raddr(read_addr),
      .rdata(stored)
    );
  end else begin : g_register
    word_t slot_q;
    word_t read_q;

    // A single slot is read in the cycle it is written, so the write is
    // forwarded to the read.
    always_ff @(posedge clk) begin
      if (write_en) slot_q <= write_data;
      if (read_en) read_q <= write_en ? write_data : slot_q;
    end

    assign stored = read_q;
  end

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sum[l][0]        = stored[l][0] + hold_q[l][0];
      difference[l][0] = stored[l][0] - hold_q[l][0];
      if (rotate_q) begin
        sum[l][1]        = stored[l][1] - hold_q[l][1];
        difference[l][1] = stored[l][1] + hold_q[l][1];
      end else begin
        sum[l][1]        = stored[l][1] + hold_q[l][1];
        difference[l][1] = stored[l][1] - hold_q[l][1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= butterfly_q || drain_q;
    end
  end

  always_ff @(posedge clk) begin
    if (butterfly_q) out_q <= sum;
    else if (drain_q) out_q <= stored;
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_drain_before_upper : assert property (@(posedge clk) disable iff (!rst_n)
    !(drain_active && in_valid && upper_half));

  a_one_output_source : assert property (@(posedge clk) disable iff (!rst_n)
    !(butterfly_q && drain_q));

  a_drain_from_start : assert property (@(posedge clk) disable iff (!rst_n)
    $rose(drain_active) |-> drain_addr == '0);

  a_drain_to_end : assert property (@(posedge clk) disable iff (!rst_n)
    drain_active && drain_addr != LAST_ADDR |=> drain_active);

  a_controls_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({in_valid, out_valid}));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
