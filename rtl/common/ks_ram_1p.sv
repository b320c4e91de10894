// =============================================================================
// ks_ram_1p.sv
// One-port RAM wrapper, flops or SRAM macros
// =============================================================================
module ks_ram_1p
  import ks_ram_pkg::*;
#(
  parameter int  WIDTH = $bits(word_t),
  parameter type T     = logic         [WIDTH-1:0],
  parameter int  DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     en,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  T                         wdata,
  output T                         rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_W = $bits(T);

  if (WORD_W * DEPTH <= FLOP_BITS) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    T array     [DEPTH];
    T read_word;
    T rdata_q;

    // A depth that is not a power of two is read through a table padded with
    // zero words, so that every address is defined. A read of the array itself
    // past its end would give x in simulation and any value in the netlist.
    if (DEPTH < 2 ** ADDR_W) begin : g_padded
      T padded[2**ADDR_W];

      for (genvar e = 0; e < 2 ** ADDR_W; e++) begin : g_entry
        if (e < DEPTH) begin : g_stored
          assign padded[e] = array[e];
        end else begin : g_zero
          assign padded[e] = '0;
        end
      end

      assign read_word = padded[addr];
    end else begin : g_whole
      assign read_word = array[addr];
    end

    always_ff @(posedge clk) begin
      if (en && we) array[addr] <= wdata;
      if (en && !we) rdata_q <= read_word;
    end

    assign rdata = rdata_q;

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Macro tiling
    // -------------------------------------------------------------------------
    localparam int KIND = pick_macro(WORD_W, DEPTH, 1'b0);
    localparam int MACRO_W = width_1p(KIND);
    localparam int MACRO_DEPTH = depth_1p(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = tiles(WORD_W, MACRO_W);
    localparam int ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

    logic [COLUMNS*MACRO_W-1:0]                      wide_wdata;
    logic [       2**ROW_W-1:0][COLUMNS*MACRO_W-1:0] row_rdata;
    logic [   MACRO_ADDR_W-1:0]                      macro_addr;
    logic [          ROW_W-1:0]                      row;
    logic [          ROW_W-1:0]                      read_row_q;

    assign wide_wdata = (COLUMNS * MACRO_W)'(wdata);

    if (ROWS > 1) begin : g_row_split
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row        = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row        = '0;
    end

    // Only the row that is addressed is enabled
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        ks_ram_1p_macro #(
          .KIND  (KIND),
          .ADDR_W(MACRO_ADDR_W),
          .DATA_W(MACRO_W)
        ) u_macro (
          .clk (clk),
          .men (en && row == ROW_W'(r)),
          .wen (we),
          .ren (!we),
          .addr(macro_addr),
          .din (wide_wdata[c*MACRO_W+:MACRO_W]),
          .dout(row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    // Rows past the last are padded so that any row number selects a word
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_padding
      assign row_rdata[r] = '0;
    end

    // The row register only steers read data, so it has no reset
    always_ff @(posedge clk) begin
      if (en && !we) read_row_q <= row;
    end

    assign rdata = T'(row_rdata[read_row_q][WORD_W-1:0]);

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_controls_known : assert property (@(posedge clk) !$isunknown(en) && !(en && $isunknown(we)));

  a_address_range : assert property (@(posedge clk) en |-> int'(addr) < DEPTH);
  // verilog_format: on

endmodule
