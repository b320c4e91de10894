// =============================================================================
// ks_ram_2p.sv
// Two-port RAM wrapper, flops or SRAM macros
// =============================================================================
module ks_ram_2p
  import ks_ram_pkg::*;
#(
  parameter int  WIDTH = $bits(word_t),
  parameter type T     = logic         [WIDTH-1:0],
  parameter int  DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] waddr,
  input  T                         wdata,
  input  logic                     re,
  input  logic [$clog2(DEPTH)-1:0] raddr,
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

      assign read_word = padded[raddr];
    end else begin : g_whole
      assign read_word = array[raddr];
    end

    always_ff @(posedge clk) begin
      if (we) array[waddr] <= wdata;
      if (re) rdata_q <= read_word;
    end

    assign rdata = rdata_q;

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Macro tiling
    // -------------------------------------------------------------------------
    localparam int KIND = pick_macro(WORD_W, DEPTH, 1'b1);
    localparam int MACRO_W = width_2p(KIND);
    localparam int MACRO_DEPTH = depth_2p(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = tiles(WORD_W, MACRO_W);
    localparam int ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

    logic [COLUMNS*MACRO_W-1:0]                      wide_wdata;
    logic [       2**ROW_W-1:0][COLUMNS*MACRO_W-1:0] row_rdata;
    logic [   MACRO_ADDR_W-1:0]                      macro_waddr;
    logic [   MACRO_ADDR_W-1:0]                      macro_raddr;
    logic [          ROW_W-1:0]                      write_row;
    logic [          ROW_W-1:0]                      read_row;
    logic [          ROW_W-1:0]                      read_row_q;

    assign wide_wdata = (COLUMNS * MACRO_W)'(wdata);

    if (ROWS > 1) begin : g_row_split
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign write_row   = waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row    = raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    // Rows are selected by the upper address bits when no macro is deep enough
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        ks_ram_2p_macro #(
          .KIND  (KIND),
          .ADDR_W(MACRO_ADDR_W),
          .DATA_W(MACRO_W)
        ) u_macro (
          .clk       (clk),
          .write_en  (we && write_row == ROW_W'(r)),
          .write_addr(macro_waddr),
          .write_data(wide_wdata[c*MACRO_W+:MACRO_W]),
          .read_en   (re && read_row == ROW_W'(r)),
          .read_addr (macro_raddr),
          .read_data (row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    // Rows past the last are padded so that any row number selects a word
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_padding
      assign row_rdata[r] = '0;
    end

    // The row register only steers read data, so it has no reset
    always_ff @(posedge clk) begin
      if (re) read_row_q <= read_row;
    end

    assign rdata = T'(row_rdata[read_row_q][WORD_W-1:0]);

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_controls_known : assert property (@(posedge clk) !$isunknown({we, re}));

  a_no_collision : assert property (@(posedge clk) !(we && re && waddr == raddr));

  a_write_range : assert property (@(posedge clk) we |-> int'(waddr) < DEPTH);

  a_read_range : assert property (@(posedge clk) re |-> int'(raddr) < DEPTH);
  // verilog_format: on

endmodule
