// =============================================================================
// ks_pn_eq_chan.sv
// Channel store of 1/H and CSI per context
// =============================================================================
module ks_pn_eq_chan
  import ks_pkg::*;
  import ks_pn_eq_pkg::*;
#(
  parameter type INV_WR_T = inv_wr_t
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 coef_valid,
  input  logic        [   CTX_W-1:0]           coef_ctx,
  input  logic                                 inv_valid,
  // The last flag is for the sequencer
  // verilator lint_off UNUSEDSIGNAL
  input  INV_WR_T                              inv_wr,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                 read_valid,
  input  logic        [   CTX_W-1:0]           read_ctx,
  input  logic        [  BEAT_W-1:0]           read_beat,
  output chan_entry_t [   LANES-1:0]           read_data,
  output logic        [CONTEXTS-1:0][BEAT_W:0] written
);

  localparam int ADDR_W = CTX_W + BEAT_W;

  // ---------------------------------------------------------------------------
  // Store, one bank of N/4 beats per context
  // ---------------------------------------------------------------------------
  ks_ram_2p #(
    .WIDTH(LANES * $bits(chan_entry_t)),
    .DEPTH(CONTEXTS * BEATS_MAX)
  ) u_store (
    .clk  (clk),
    .we   (inv_valid),
    .waddr(ADDR_W'({inv_wr.ctx, inv_wr.beat})),
    .wdata(inv_wr.entry),
    .re   (read_valid),
    .raddr(ADDR_W'({read_ctx, read_beat})),
    .rdata(read_data)
  );

  // ---------------------------------------------------------------------------
  // Write progress
  // ---------------------------------------------------------------------------
  // Beats are written in natural order after the context's coefficients, so
  // the count restarts at the first coefficient of a packet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (inv_valid && inv_wr.ctx == CTX_W'(c)) written[c] <= {1'b0, inv_wr.beat} + 1'b1;
        else if (coef_valid && coef_ctx == CTX_W'(c)) written[c] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_check
    a_natural_order : assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid && inv_wr.ctx == CTX_W'(c) |-> {1'b0, inv_wr.beat} == written[c]);
  end

  a_read_written : assert property (@(posedge clk) disable iff (!rst_n)
    read_valid && inv_valid |-> read_ctx != inv_wr.ctx || read_beat != inv_wr.beat);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
