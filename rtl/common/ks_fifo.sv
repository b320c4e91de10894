// =============================================================================
// ks_fifo.sv
// Valid-ready FIFO in flops
// =============================================================================
module ks_fifo #(
  parameter type T     = logic [31:0],
  parameter int  DEPTH = 4
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       in_valid,
  output logic                       in_ready,
  input  T                           in_data,
  output logic                       out_valid,
  input  logic                       out_ready,
  output T                           out_data,
  output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam ptr_t LAST_SLOT = ptr_t'(DEPTH - 1);
  localparam count_t FULL = count_t'(DEPTH);

  T       slots     [DEPTH];
  ptr_t   write_ptr;
  ptr_t   read_ptr;
  count_t fill;
  count_t fill_next;
  logic   ready_q;
  logic   push;
  logic   pop;

  assign in_ready  = ready_q;
  assign out_valid = fill != '0;
  assign out_data  = slots[read_ptr];
  assign count     = fill;

  assign push      = in_valid & in_ready;
  assign pop       = out_valid & out_ready;

  // ---------------------------------------------------------------------------
  // Pointers and fill level
  // ---------------------------------------------------------------------------
  always_comb begin
    fill_next = fill;
    if (push && !pop) fill_next = fill + 1'b1;
    else if (pop && !push) fill_next = fill - 1'b1;
  end

  // Ready is a register so that it has no path from out_ready. It is set in
  // reset, because a FIFO on a gated clock may see no edge between the end of
  // reset and its first handshake, and an empty FIFO must accept there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      fill      <= '0;
      ready_q   <= 1'b1;
    end else begin
      if (push) write_ptr <= write_ptr == LAST_SLOT ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr == LAST_SLOT ? '0 : read_ptr + 1'b1;
      fill    <= fill_next;
      ready_q <= fill_next != FULL;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (push) slots[write_ptr] <= in_data;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  if (DEPTH + 1 != 2 ** COUNT_W) begin : g_count_check
    a_count_bound : assert property (@(posedge clk) disable iff (!rst_n) fill <= FULL);
  end

  a_full_refuses : assert property (@(posedge clk) disable iff (!rst_n)
    fill == FULL |-> !in_ready);

  a_ready_not_full : assert property (@(posedge clk) disable iff (!rst_n)
    fill != FULL |-> in_ready);

  a_count_step : assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> fill == $past(fill) + count_t'($past(push)) - count_t'($past(pop)));

  a_out_stable : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && out_data == $past(out_data));

  a_in_stable : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && in_data == $past(in_data));

  if (DEPTH != 2 ** PTR_W) begin : g_ptr_check
    a_ptr_range : assert property (@(posedge clk) disable iff (!rst_n)
      write_ptr <= LAST_SLOT && read_ptr <= LAST_SLOT);
  end
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
