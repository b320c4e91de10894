// =============================================================================
// ks_pn_eq_pilot.sv
// Pilot buffer, pilot coefficients and the CPE read port
// =============================================================================
module ks_pn_eq_pilot
  import ks_pkg::*;
  import ks_pn_eq_pkg::*;
#(
  parameter type PILOT_REQ_T = pilot_req_t,
  parameter type PILOT_RSP_T = pilot_rsp_t,
  parameter type COEF_WR_T   = coef_wr_t
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     write_valid,
  input  logic       [ENTRY_W-1:0] write_entry,
  input  logic       [GROUP_W-1:0] write_group,
  input  bin_t       [  LANES-1:0] write_data,
  input  logic                     coef_valid,
  // The last flag is for the sequencer
  // verilator lint_off UNUSEDSIGNAL
  input  COEF_WR_T                 coef_wr,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                     pilot_req_valid,
  input  PILOT_REQ_T               pilot_req,
  output logic                     pilot_rsp_valid,
  output PILOT_RSP_T               pilot_rsp
);

  localparam int ADDR_W = ENTRY_W + GROUP_W;

  // ---------------------------------------------------------------------------
  // Pilot buffer
  // ---------------------------------------------------------------------------
  // One row holds a group of four pilots of one symbol
  bin_t [LANES-1:0] row_data;

  ks_ram_2p #(
    .WIDTH(LANES * $bits(bin_t)),
    .DEPTH(PILOT_SYMBOLS * PILOT_GROUPS)
  ) u_buffer (
    .clk  (clk),
    .we   (write_valid),
    .waddr({write_entry, write_group}),
    .wdata(write_data),
    .re   (pilot_req_valid),
    .raddr(ADDR_W'({pilot_req.entry, pilot_req.group})),
    .rdata(row_data)
  );

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------
  bin_t [PILOT_MAX-1:0] coef[CONTEXTS];

  always_ff @(posedge clk) begin
    if (coef_valid) coef[coef_wr.ctx][coef_wr.pilot] <= coef_wr.coef;
  end

  // ---------------------------------------------------------------------------
  // Response two cycles after the request
  // ---------------------------------------------------------------------------
  logic               req_valid_q;
  logic [  CTX_W-1:0] req_ctx_q;
  logic [GROUP_W-1:0] req_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q     <= 1'b0;
      pilot_rsp_valid <= 1'b0;
    end else begin
      req_valid_q     <= pilot_req_valid;
      pilot_rsp_valid <= req_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pilot_req_valid) begin
      req_ctx_q   <= pilot_req.ctx;
      req_group_q <= pilot_req.group;
    end
    if (req_valid_q) begin
      pilot_rsp.pilot <= row_data;
      for (int l = 0; l < LANES; l++) begin
        pilot_rsp.coef[l] <= coef[req_ctx_q][{req_group_q, 2'(l)}];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_response_timing : assert property (@(posedge clk) disable iff (!rst_n)
    pilot_req_valid |-> ##2 pilot_rsp_valid);

  a_write_read_apart : assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && pilot_req_valid |-> write_entry != pilot_req.entry);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
