// =============================================================================
// ks_joint_est_banks.sv
// Eight-bank workspace with lane crossbars
// =============================================================================
module ks_joint_est_banks
  import ks_joint_est_pkg::*;
#(
  parameter int WIDTH = 42,
  parameter int DEPTH = 64
) (
  input  logic                                       clk,
  input  logic                                       rst_n,
  input  logic [ENGINE_LANES-1:0]                    wr_en,
  input  logic [ENGINE_LANES-1:0][       BANK_W-1:0] wr_bank,
  input  logic [ENGINE_LANES-1:0][$clog2(DEPTH)-1:0] wr_addr,
  input  logic [ENGINE_LANES-1:0][        WIDTH-1:0] wr_data,
  input  logic [ENGINE_LANES-1:0]                    rd_en,
  input  logic [ENGINE_LANES-1:0][       BANK_W-1:0] rd_bank,
  input  logic [ENGINE_LANES-1:0][$clog2(DEPTH)-1:0] rd_addr,
  output logic [ENGINE_LANES-1:0][        WIDTH-1:0] rd_data
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic [ENGINE_LANES-1:0]             bank_we;
  logic [ENGINE_LANES-1:0][ADDR_W-1:0] bank_waddr;
  logic [ENGINE_LANES-1:0][ WIDTH-1:0] bank_wdata;
  logic [ENGINE_LANES-1:0]             bank_re;
  logic [ENGINE_LANES-1:0][ADDR_W-1:0] bank_raddr;
  logic [ENGINE_LANES-1:0][ WIDTH-1:0] bank_rdata;
  logic [ENGINE_LANES-1:0][BANK_W-1:0] lane_bank_q;

  // ---------------------------------------------------------------------------
  // Crossbars
  // ---------------------------------------------------------------------------
  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    bank_re    = '0;
    bank_raddr = '0;
    for (int b = 0; b < ENGINE_LANES; b++) begin
      for (int l = 0; l < ENGINE_LANES; l++) begin
        if (wr_en[l] && wr_bank[l] == BANK_W'(b)) begin
          bank_we[b]    = 1'b1;
          bank_waddr[b] = wr_addr[l];
          bank_wdata[b] = wr_data[l];
        end
        if (rd_en[l] && rd_bank[l] == BANK_W'(b)) begin
          bank_re[b]    = 1'b1;
          bank_raddr[b] = rd_addr[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      if (rd_en[l]) lane_bank_q[l] <= rd_bank[l];
    end
  end

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) rd_data[l] = bank_rdata[lane_bank_q[l]];
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < ENGINE_LANES; b++) begin : g_bank
    ks_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_ram (
      .clk  (clk),
      .we   (bank_we[b]),
      .waddr(bank_waddr[b]),
      .wdata(bank_wdata[b]),
      .re   (bank_re[b]),
      .raddr(bank_raddr[b]),
      .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic logic banks_distinct(input logic [ENGINE_LANES-1:0] en,
                                          input logic [ENGINE_LANES-1:0][BANK_W-1:0] bank);
    logic [ENGINE_LANES-1:0] seen;
    logic                    ok;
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

  // verilator lint_off SYNCASYNCNET
  a_write_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) banks_distinct(wr_en, wr_bank));

  a_read_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) banks_distinct(rd_en, rd_bank));
  // verilator lint_on SYNCASYNCNET

endmodule
