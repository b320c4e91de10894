// =============================================================================
// ks_header_dec_props.sv
// Header results and their latency
// =============================================================================
// Each property is written twice. The proofs read the FORMAL form, a clocked
// assertion of one expression over the checker's own history registers. The
// simulator reads the concurrent form.
module ks_header_dec_props
  import ks_pkg::*;
#(
  parameter int unsigned HEADER_LATENCY = 28
) (
  input logic        clk,
  input logic        rst_n,
  input logic        in_valid,
  input hdr_llr_t    in_llr,
  input logic        out_valid,
  input hdr_result_t out
);

  localparam int unsigned AGE_W = $clog2(HEADER_LATENCY + 2);

  // ---------------------------------------------------------------------------
  // Header owed
  // ---------------------------------------------------------------------------
  // The last beat of a header owes one result for its context
  logic             header_end;
  logic             owed;
  logic [CTX_W-1:0] owed_ctx;
  logic [AGE_W-1:0] age;

  assign header_end = in_valid && in_llr.eop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed     <= 1'b0;
      owed_ctx <= '0;
      age      <= '0;
    end else begin
      if (out_valid) owed <= 1'b0;
      if (header_end) begin
        owed     <= 1'b1;
        owed_ctx <= in_llr.ctx;
      end
      if (header_end || !owed) age <= '0;
      else if (age != '1) age <= age + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifdef FORMAL
  p_result_owed : assert property (@(posedge clk)
    !(rst_n && out_valid && !(owed && out.ctx == owed_ctx)));
  p_result_bound : assert property (@(posedge clk)
    !(rst_n && owed && age >= AGE_W'(HEADER_LATENCY)));
`else
  p_result_owed : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> owed && out.ctx == owed_ctx);
  p_result_bound : assert property (@(posedge clk) disable iff (!rst_n)
    header_end |-> ##[1:HEADER_LATENCY] out_valid);
`endif
  // verilog_format: on

endmodule
