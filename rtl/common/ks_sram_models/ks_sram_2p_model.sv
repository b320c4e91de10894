// =============================================================================
// ks_sram_2p_model.sv
// Behavioural core of the two-port SRAM models
// =============================================================================
module ks_sram_2p_model #(
  parameter int ADDR_W = 8,
  parameter int DATA_W = 32
) (
  input  logic              a_clk,
  input  logic              a_men,
  input  logic              a_wen,
  input  logic              a_ren,
  input  logic [ADDR_W-1:0] a_addr,
  input  logic [DATA_W-1:0] a_din,
  input  logic [DATA_W-1:0] a_bm,
  input  logic              a_dly,
  input  logic              a_bist_en,
  output logic [DATA_W-1:0] a_dout,
  input  logic              b_clk,
  input  logic              b_men,
  input  logic              b_wen,
  input  logic              b_ren,
  input  logic [ADDR_W-1:0] b_addr,
  input  logic [DATA_W-1:0] b_din,
  input  logic [DATA_W-1:0] b_bm,
  input  logic              b_dly,
  input  logic              b_bist_en,
  output logic [DATA_W-1:0] b_dout
);

  localparam int WORDS = 2 ** ADDR_W;

  logic [DATA_W-1:0] array        [WORDS];
  logic [DATA_W-1:0] a_dout_q;
  logic [DATA_W-1:0] b_dout_q;
  logic [DATA_W-1:0] a_merged;
  logic [DATA_W-1:0] b_merged;

  // Last access of each port, to find collisions on a shared edge. These are
  // written with blocking assignments so that the port that runs second on a
  // shared edge sees the first one.
  // verilator lint_off BLKSEQ
  time               a_time;
  time               b_time;
  logic [ADDR_W-1:0] a_last_addr;
  logic [ADDR_W-1:0] b_last_addr;
  logic              a_last_write;
  logic              b_last_write;
  logic              a_last_read;
  logic              b_last_read;

  assign a_dout   = a_dout_q;
  assign b_dout   = b_dout_q;
  assign a_merged = (array[a_addr] & ~a_bm) | (a_din & a_bm);
  assign b_merged = (array[b_addr] & ~b_bm) | (b_din & b_bm);

  initial begin
    a_time = '1;
    b_time = '1;
  end

  // ---------------------------------------------------------------------------
  // Port A
  // ---------------------------------------------------------------------------
  // The macro has no collision logic. When both ports reach one word on the
  // same edge and either writes, the reader gets x, and two writes leave x.
  always @(posedge a_clk) begin
    if (a_men === 1'b1 && !$isunknown({a_wen, a_ren, a_addr})) begin
      if (a_wen) array[a_addr] <= a_merged;
      if (a_wen && a_ren) a_dout_q <= a_merged;
      else if (a_ren) a_dout_q <= array[a_addr];
      a_time       = $time;
      a_last_addr  = a_addr;
      a_last_write = a_wen;
      a_last_read  = a_ren;
      if (b_time == $time && b_last_addr == a_addr && (a_wen || b_last_write)) begin
        if (a_ren) a_dout_q <= 'x;
        if (b_last_read) b_dout_q <= 'x;
        if (a_wen && b_last_write) array[a_addr] <= 'x;
      end
    end else if (a_men !== 1'b0) begin
      a_dout_q <= 'x;
      if (a_wen !== 1'b0) begin
        if ($isunknown(a_addr)) begin
          for (int word = 0; word < WORDS; word++) array[word] <= 'x;
        end else begin
          array[a_addr] <= 'x;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port B
  // ---------------------------------------------------------------------------
  always @(posedge b_clk) begin
    if (b_men === 1'b1 && !$isunknown({b_wen, b_ren, b_addr})) begin
      if (b_wen) array[b_addr] <= b_merged;
      if (b_wen && b_ren) b_dout_q <= b_merged;
      else if (b_ren) b_dout_q <= array[b_addr];
      b_time       = $time;
      b_last_addr  = b_addr;
      b_last_write = b_wen;
      b_last_read  = b_ren;
      if (a_time == $time && a_last_addr == b_addr && (b_wen || a_last_write)) begin
        if (b_ren) b_dout_q <= 'x;
        if (a_last_read) a_dout_q <= 'x;
        if (b_wen && a_last_write) array[b_addr] <= 'x;
      end
    end else if (b_men !== 1'b0) begin
      b_dout_q <= 'x;
      if (b_wen !== 1'b0) begin
        if ($isunknown(b_addr)) begin
          for (int word = 0; word < WORDS; word++) array[word] <= 'x;
        end else begin
          array[b_addr] <= 'x;
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_delay_tied : assert property (@(posedge a_clk) a_dly === 1'b1 && b_dly === 1'b1);

  a_bist_parked : assert property (@(posedge a_clk) a_bist_en === 1'b0 && b_bist_en === 1'b0);
  // verilog_format: on

endmodule
