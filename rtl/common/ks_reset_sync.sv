// =============================================================================
// ks_reset_sync.sv
// Reset synchronizer, asynchronous assert
// =============================================================================
module ks_reset_sync (
  input  logic clk,
  input  logic rst_ni,
  output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_no = sync_q[1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The checks sample the asynchronous reset on the clock.
  a_reset_follows : assert property (@(posedge clk) !rst_ni |-> !rst_no);

  a_release_late : assert property (@(posedge clk) $rose(rst_no) |-> $past(rst_ni));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
