// =============================================================================
// ks_header_dec_formal.sv
// Header decoder proof harness
// =============================================================================
module ks_header_dec_formal
  import ks_pkg::*;
#(
  parameter int unsigned HEADER_LATENCY = 28
) (
  input logic     clk,
  input logic     rst_n,
  input logic     in_valid,
  input hdr_llr_t in_llr
);

  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic        out_valid;
  hdr_result_t out;

  ks_header_dec u_header_dec (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_llr   (in_llr),
    .out_valid(out_valid),
    .out      (out)
  );

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  ks_header_dec_props #(
    .HEADER_LATENCY(HEADER_LATENCY)
  ) u_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_llr   (in_llr),
    .out_valid(out_valid),
    .out      (out)
  );

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  // A header ends only once the one before it has its result, as the
  // demapper sends one header per packet
  // verilog_format: off
  e_reset_first : assume property (@(posedge clk) started || !rst_n);
  e_spacing : assume property (@(posedge clk)
    !(rst_n && in_valid && in_llr.eop && u_props.owed));
  // verilog_format: on

endmodule
