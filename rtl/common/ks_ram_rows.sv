// =============================================================================
// ks_ram_rows.sv
// Register file with a clock gate per row
// =============================================================================
module ks_ram_rows #(
  parameter type T      = logic                         [31:0],
  parameter int  DEPTH  = 16,
  parameter int  ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              test_mode,
  input  logic              write_en,
  input  logic [ADDR_W-1:0] write_addr,
  input  T                  write_data,
  input  logic [ADDR_W-1:0] read_addr,
  output T                  read_data
);

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  // Every gate is held open from reset to the first edge after it, so that
  // the rows are also cleared at the clock edges in reset. A simulation that
  // starts from two-state values sees no falling edge of the reset, and a
  // shut row would keep its start value. The flag is a flop because the
  // reset net itself is too slow for the gates' enable check.
  T     rows   [DEPTH];
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b1;
    else open_q <= 1'b0;
  end

  for (genvar r = 0; r < DEPTH; r++) begin : g_row
    logic select;
    logic open_row;
    logic clk_row;
    T     row_q;

    assign select   = write_en && write_addr == ADDR_W'(r);
    assign open_row = select || open_q;

    ks_clock_gate u_gate (
      .clk_i (clk),
      .en_i  (open_row),
      .test_i(test_mode),
      .clk_o (clk_row)
    );

    // With test_mode high every row sees every edge, so the row reloads its
    // own value unless it is selected.
    always_ff @(posedge clk_row or negedge rst_n) begin
      if (!rst_n) row_q <= '0;
      else if (select) row_q <= write_data;
    end

    assign rows[r] = row_q;
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  assign read_data = rows[read_addr];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_write_enable_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(write_en));

  a_write_addr_range : assert property (@(posedge clk) disable iff (!rst_n)
    write_en |-> int'(write_addr) < DEPTH);

  a_read_addr_range : assert property (@(posedge clk) disable iff (!rst_n)
    int'(read_addr) < DEPTH);

`ifndef SYNTHESIS
  // Checked on clk, so that it also bites with test_mode high. Each row is
  // compared with its own copy from the edge before, because Verilator took
  // $past of a signal in a generate loop from the loop's first instance.
  for (genvar r = 0; r < DEPTH; r++) begin : g_row_check
    T     row_before;
    logic kept_before;

    always_ff @(posedge clk) begin
      row_before  <= g_row[r].row_q;
      kept_before <= !g_row[r].select;
    end

    a_row_closed_stable : assert property (@(posedge clk) disable iff (!rst_n)
      kept_before && $past(rst_n) |-> g_row[r].row_q === row_before);
  end
`endif
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
