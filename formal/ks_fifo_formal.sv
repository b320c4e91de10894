// =============================================================================
// ks_fifo_formal.sv
// Shared FIFO proof harness
// =============================================================================
// The FIFO is elaborated alone first, with the same DEPTH and its default
// 32-bit word. Its pointers and slots are made ports by the proof script.
module ks_fifo_formal #(
  parameter int unsigned DEPTH = 4
) (
  input logic        clk,
  input logic        rst_n,
  input logic        watch_pick,
  input logic        in_valid,
  input logic [31:0] in_data,
  input logic        out_ready
);

  localparam int unsigned WIDTH = 32;
  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // ---------------------------------------------------------------------------
  // Unit and checker
  // ---------------------------------------------------------------------------
  logic                         in_ready;
  logic                         out_valid;
  logic [ WIDTH-1:0]            out_data;
  logic [FILL_W-1:0]            count;
  logic [ PTR_W-1:0]            read_ptr;
  logic [ PTR_W-1:0]            write_ptr;
  logic [ 0:DEPTH-1][WIDTH-1:0] slots;

  ks_fifo u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .read_ptr (read_ptr),
    .write_ptr(write_ptr),
    .slots    (slots)
  );

  ks_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .watch_pick(watch_pick),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .count     (count)
  );

  // ---------------------------------------------------------------------------
  // Assumptions and invariants
  // ---------------------------------------------------------------------------
  // The pointers stay on the ring and are fill apart, and the watched word
  // sits ahead places after the read pointer.
  logic [PTR_W-1:0] watch_slot;
  logic             ring_state;

  assign watch_slot = PTR_W'((int'(read_ptr) + int'(u_props.ahead)) % DEPTH);
  assign ring_state = int'(read_ptr) < DEPTH && int'(write_ptr) < DEPTH &&
    int'(u_props.fill) <= DEPTH &&
    int'(write_ptr) == (int'(read_ptr) + int'(u_props.fill)) % DEPTH &&
    (!u_props.watching || (u_props.ahead < u_props.fill && slots[watch_slot] == u_props.watch_data));

  // verilog_format: off
  e_reset_first : assume property (@(posedge clk) started || !rst_n);
  i_ring : assert property (@(posedge clk) !rst_n || ring_state);
  // verilog_format: on

endmodule
