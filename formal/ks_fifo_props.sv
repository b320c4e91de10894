// =============================================================================
// ks_fifo_props.sv
// Fill, flags and order of the shared FIFO
// =============================================================================
// Each property is written twice. The proofs read the FORMAL form, a clocked
// assertion of one expression over the checker's own history registers. The
// simulator reads the concurrent form.
module ks_fifo_props #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 4
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       watch_pick,
  input logic                       in_valid,
  input logic                       in_ready,
  input logic [          WIDTH-1:0] in_data,
  input logic                       out_valid,
  input logic                       out_ready,
  input logic [          WIDTH-1:0] out_data,
  input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  typedef logic [FILL_W-1:0] fill_t;

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ---------------------------------------------------------------------------
  // Fill
  // ---------------------------------------------------------------------------
  fill_t fill;
  logic  flags_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill <= '0;
    else fill <= fill + fill_t'(push) - fill_t'(pop);
  end

  assign flags_match = count == fill && in_ready == (fill != fill_t'(DEPTH)) &&
    out_valid == (fill != '0);

  // ---------------------------------------------------------------------------
  // Watched entry
  // ---------------------------------------------------------------------------
  // One pushed word at a time is followed out. Ahead counts the words in
  // front of it. The proof picks the word freely, so order holds for all.
  logic              watching;
  fill_t             ahead;
  logic  [WIDTH-1:0] watch_data;
  logic              watch_due;

  assign watch_due = watching && ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      ahead    <= '0;
    end else if (!watching && push && watch_pick) begin
      watching <= 1'b1;
      ahead    <= fill - fill_t'(pop);
    end else if (watching && pop) begin
      if (ahead == '0) watching <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!watching && push && watch_pick) watch_data <= in_data;
  end

  // ---------------------------------------------------------------------------
  // Output hold
  // ---------------------------------------------------------------------------
  logic             out_stalled;
  logic [WIDTH-1:0] out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_stalled <= 1'b0;
    else out_stalled <= out_valid && !out_ready;
  end

  always_ff @(posedge clk) out_last <= out_data;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifdef FORMAL
  p_flags : assert property (@(posedge clk) !rst_n || flags_match);
  p_order : assert property (@(posedge clk)
    !(rst_n && watch_due && !(out_valid && out_data == watch_data)));
  p_out_hold : assert property (@(posedge clk)
    !(rst_n && out_stalled && !(out_valid && out_data == out_last)));
`else
  p_flags : assert property (@(posedge clk) disable iff (!rst_n)
    flags_match);
  p_order : assert property (@(posedge clk) disable iff (!rst_n)
    watch_due |-> out_valid && out_data == watch_data);
  p_out_hold : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(out_data));
`endif
  // verilog_format: on

endmodule
