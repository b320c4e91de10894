// =============================================================================
// ks_sram_1p_model.sv
// Behavioural core of the one-port SRAM models
// =============================================================================
module ks_sram_1p_model #(
  parameter int ADDR_W = 8,
  parameter int DATA_W = 32
) (
  input  logic              clk,
  input  logic              men,
  input  logic              wen,
  input  logic              ren,
  input  logic [ADDR_W-1:0] addr,
  input  logic [DATA_W-1:0] din,
  input  logic [DATA_W-1:0] bm,
  input  logic              dly,
  input  logic              bist_en,
  output logic [DATA_W-1:0] dout
);

  localparam int WORDS = 2 ** ADDR_W;

  logic [DATA_W-1:0] array  [WORDS];
  logic [DATA_W-1:0] dout_q;
  logic [DATA_W-1:0] merged;

  assign dout   = dout_q;
  assign merged = (array[addr] & ~bm) | (din & bm);

  // ---------------------------------------------------------------------------
  // Access
  // ---------------------------------------------------------------------------
  // A write with both enables set is a write-through: the output shows the
  // merged word. An unknown enable or address spoils what it could reach.
  always @(posedge clk) begin
    if (men === 1'b1 && !$isunknown({wen, ren, addr})) begin
      if (wen) array[addr] <= merged;
      if (wen && ren) dout_q <= merged;
      else if (ren) dout_q <= array[addr];
    end else if (men !== 1'b0) begin
      dout_q <= 'x;
      if (wen !== 1'b0) begin
        if ($isunknown(addr)) begin
          for (int word = 0; word < WORDS; word++) array[word] <= 'x;
        end else begin
          array[addr] <= 'x;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_delay_tied : assert property (@(posedge clk) dly === 1'b1);

  a_bist_parked : assert property (@(posedge clk) bist_en === 1'b0);
  // verilog_format: on

endmodule
