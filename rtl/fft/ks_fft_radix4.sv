// =============================================================================
// ks_fft_radix4.sv
// Radix-2^2 butterflies across the four lanes
// =============================================================================
module ks_fft_radix4
  import ks_pkg::*;
#(
  parameter int IN_W = 19
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            in_valid,
  input  logic [LANES-1:0][1:0][IN_W-1:0] in_data,
  output logic                            out_valid,
  output logic [LANES-1:0][1:0][IN_W+1:0] out_data
);

  localparam int MID_W = IN_W + 1;
  localparam int OUT_W = IN_W + 2;

  typedef logic signed [MID_W-1:0] mid_t;
  typedef logic signed [OUT_W-1:0] wide_t;

  logic                             mid_valid_q;
  logic                             out_valid_q;
  logic [LANES-1:0][1:0][MID_W-1:0] mid_q;
  logic [LANES-1:0][1:0][OUT_W-1:0] out_q;

  // ---------------------------------------------------------------------------
  // Valids
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      mid_valid_q <= in_valid;
      out_valid_q <= mid_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane bit 1
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int l = 0; l < 2; l++) begin
        for (int c = 0; c < 2; c++) begin
          mid_q[l][c]   <= mid_t'($signed(in_data[l][c])) + mid_t'($signed(in_data[l+2][c]));
          mid_q[l+2][c] <= mid_t'($signed(in_data[l][c])) - mid_t'($signed(in_data[l+2][c]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane bit 0, lane 3 turned by -j
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (mid_valid_q) begin
      for (int c = 0; c < 2; c++) begin
        out_q[0][c] <= wide_t'($signed(mid_q[0][c])) + wide_t'($signed(mid_q[1][c]));
        out_q[1][c] <= wide_t'($signed(mid_q[0][c])) - wide_t'($signed(mid_q[1][c]));
      end
      out_q[2][0] <= wide_t'($signed(mid_q[2][0])) + wide_t'($signed(mid_q[3][1]));
      out_q[2][1] <= wide_t'($signed(mid_q[2][1])) - wide_t'($signed(mid_q[3][0]));
      out_q[3][0] <= wide_t'($signed(mid_q[2][0])) - wide_t'($signed(mid_q[3][1]));
      out_q[3][1] <= wide_t'($signed(mid_q[2][1])) + wide_t'($signed(mid_q[3][0]));
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_controls_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({in_valid, out_valid}));

  a_latency : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ##2 out_valid);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
