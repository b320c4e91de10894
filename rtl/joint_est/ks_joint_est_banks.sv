// =============================================================================
// ks_joint_est_banks.sv
// Sixteen-bank workspace in two-port SRAM macros
// =============================================================================
module ks_joint_est_banks
  import ks_joint_est_pkg::*;
#(
  parameter int WIDTH = 42
) (
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic [ENGINE_LANES-1:0]                     wr_en,
  input  logic [ENGINE_LANES-1:0][WS_BANK_W-1:0]      wr_bank,
  input  logic [ENGINE_LANES-1:0][WS_ADDR_W-1:0]      wr_addr,
  input  logic [ENGINE_LANES-1:0][    WIDTH-1:0]      wr_data,
  input  logic [ENGINE_LANES-1:0]                     rd_en,
  input  logic [ENGINE_LANES-1:0][WS_BANK_W-1:0]      rd_bank,
  input  logic [ENGINE_LANES-1:0][WS_ADDR_W-1:0]      rd_addr,
  output logic [ENGINE_LANES-1:0][    WIDTH-1:0]      rd_data
);

  // Each bank is one column of 64 x 22 macros
  localparam int MACRO_W = 22;
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int WIDE_W = COLUMNS * MACRO_W;

  if (WIDTH > WIDE_W || WS_DEPTH != 64) begin : g_shape_check
    $error("ks_joint_est_banks: a bank is one column of 64 x 22 macros");
  end

  logic [WS_BANKS-1:0]                     bank_we;
  logic [WS_BANKS-1:0][WS_ADDR_W-1:0]      bank_waddr;
  logic [WS_BANKS-1:0][   WIDE_W-1:0]      bank_wdata;
  logic [WS_BANKS-1:0]                     bank_re;
  logic [WS_BANKS-1:0][WS_ADDR_W-1:0]      bank_raddr;
  logic [WS_BANKS-1:0][   WIDE_W-1:0]      bank_rdata;
  logic [ENGINE_LANES-1:0][WS_BANK_W-1:0]  lane_bank_q;

  // ---------------------------------------------------------------------------
  // Crossbars
  // ---------------------------------------------------------------------------
  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    bank_re    = '0;
    bank_raddr = '0;
    for (int b = 0; b < WS_BANKS; b++) begin
      for (int l = 0; l < ENGINE_LANES; l++) begin
        if (wr_en[l] && wr_bank[l] == WS_BANK_W'(b)) begin
          bank_we[b]    = 1'b1;
          bank_waddr[b] = wr_addr[l];
          bank_wdata[b] = WIDE_W'(wr_data[l]);
        end
        if (rd_en[l] && rd_bank[l] == WS_BANK_W'(b)) begin
          bank_re[b]    = 1'b1;
          bank_raddr[b] = rd_addr[l];
        end
      end
    end
  end

  // The lane's bank only steers read data, so it has no reset
  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      if (rd_en[l]) lane_bank_q[l] <= rd_bank[l];
    end
  end

  // Readers register this data before any arithmetic, because the macro's
  // read access takes half the period at the slow corner
  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) rd_data[l] = WIDTH'(bank_rdata[lane_bank_q[l]]);
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < WS_BANKS; b++) begin : g_bank
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      ks_ram_2p_macro #(
        .KIND  (0),
        .ADDR_W(WS_ADDR_W),
        .DATA_W(MACRO_W)
      ) u_macro (
        .clk       (clk),
        .write_en  (bank_we[b]),
        .write_addr(bank_waddr[b]),
        .write_data(bank_wdata[b][c*MACRO_W+:MACRO_W]),
        .read_en   (bank_re[b]),
        .read_addr (bank_raddr[b]),
        .read_data (bank_rdata[b][c*MACRO_W+:MACRO_W])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic logic banks_distinct(input logic [ENGINE_LANES-1:0] en,
                                          input logic [ENGINE_LANES-1:0][WS_BANK_W-1:0] bank);
    logic [WS_BANKS-1:0] seen;
    logic                ok;
    seen = '0;
    ok   = 1'b1;
    for (int l = 0; l < ENGINE_LANES; l++) begin
      if (en[l]) begin
        if (seen[bank[l]]) ok = 1'b0;
        seen[bank[l]] = 1'b1;
      end
    end
    return ok;
  endfunction

  // A read of the word that is written on the same edge returns x
  function automatic logic no_collision(input logic [WS_BANKS-1:0] we,
                                        input logic [WS_BANKS-1:0][WS_ADDR_W-1:0] waddr,
                                        input logic [WS_BANKS-1:0] re,
                                        input logic [WS_BANKS-1:0][WS_ADDR_W-1:0] raddr);
    logic ok;
    ok = 1'b1;
    for (int b = 0; b < WS_BANKS; b++) begin
      if (we[b] && re[b] && waddr[b] == raddr[b]) ok = 1'b0;
    end
    return ok;
  endfunction

  // verilator lint_off SYNCASYNCNET
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}));

  a_write_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) banks_distinct(wr_en, wr_bank));

  a_read_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) banks_distinct(rd_en, rd_bank));

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) no_collision(bank_we, bank_waddr, bank_re, bank_raddr));
  // verilator lint_on SYNCASYNCNET

endmodule
