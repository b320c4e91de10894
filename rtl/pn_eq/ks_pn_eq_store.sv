// =============================================================================
// ks_pn_eq_store.sv
// Symbol store in four XOR-interleaved banks
// =============================================================================
module ks_pn_eq_store
  import ks_pkg::*;
  import ks_pn_eq_pkg::*;
(
  input  logic                        clk,
  input  logic [       3:0]           log2n,
  input  logic                        write_valid,
  input  logic [ ROW_W-1:0]           write_base,
  input  logic [ LANES-1:0][SC_W-1:0] write_bin,
  input  bin_t [ LANES-1:0]           write_data,
  input  logic                        read_valid,
  input  logic [ ROW_W-1:0]           read_base,
  input  logic [BEAT_W-1:0]           read_beat,
  output bin_t [ LANES-1:0]           read_data
);

  // ---------------------------------------------------------------------------
  // Bank rule
  // ---------------------------------------------------------------------------
  // Bin k sits in bank k[1:0] ^ k[top:top-1] at row k >> 2 of its slot. The
  // four bins of a natural-order beat differ in the low bits and those of a
  // bit-reversed beat in the top bits, so both orders touch every bank once.
  function automatic logic [1:0] top_bits(logic [SC_W-1:4] bin, logic [3:0] size);
    case (size)
      4'd6:    return bin[5:4];
      4'd7:    return bin[6:5];
      4'd8:    return bin[7:6];
      default: return bin[8:7];
    endcase
  endfunction

  logic [LANES-1:0][      1:0] write_bank;
  logic [LANES-1:0][ROW_W-1:0] write_row;
  logic [LANES-1:0]            bank_we;
  logic [LANES-1:0][ROW_W-1:0] bank_waddr;
  bin_t [LANES-1:0]            bank_wdata;
  logic [      1:0]            read_turn;
  logic [      1:0]            read_turn_q;
  logic [ROW_W-1:0]            read_row;
  bin_t [LANES-1:0]            bank_rdata;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      write_bank[l] = write_bin[l][1:0] ^ top_bits(write_bin[l][SC_W-1:4], log2n);
      write_row[l]  = write_base + ROW_W'(write_bin[l] >> 2);
    end
  end

  // Lane to bank crossbar of the write side
  always_comb begin
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int b = 0; b < LANES; b++) begin
      for (int l = 0; l < LANES; l++) begin
        if (write_bank[l] == 2'(b)) begin
          bank_we[b]    = write_valid;
          bank_waddr[b] = write_row[l];
          bank_wdata[b] = write_data[l];
        end
      end
    end
  end

  // Natural order: lane l of beat j is in bank l ^ top bits of 4j
  assign read_turn = top_bits(read_beat[BEAT_W-1:2], log2n);
  assign read_row  = read_base + ROW_W'(read_beat);

  always_ff @(posedge clk) begin
    if (read_valid) read_turn_q <= read_turn;
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < LANES; b++) begin : g_bank
    ks_ram_2p #(
      .WIDTH($bits(bin_t)),
      .DEPTH(BANK_DEPTH)
    ) u_bank (
      .clk  (clk),
      .we   (bank_we[b]),
      .waddr(bank_waddr[b]),
      .wdata(bank_wdata[b]),
      .re   (read_valid),
      .raddr(read_row),
      .rdata(bank_rdata[b])
    );
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) read_data[l] = bank_rdata[2'(l)^read_turn_q];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  for (genvar a = 0; a < LANES; a++) begin : g_check
    for (genvar c = a + 1; c < LANES; c++) begin : g_pair
      a_write_banks_differ : assert property (@(posedge clk)
        write_valid |-> write_bank[a] != write_bank[c]);

      a_read_banks_differ : assert property (@(posedge clk)
        read_valid |-> (2'(a) ^ read_turn) != (2'(c) ^ read_turn));
    end
  end

  a_write_row_range : assert property (@(posedge clk)
    write_valid |-> write_base + ROW_W'(1 << (log2n - 2)) <= ROW_W'(BANK_DEPTH));

  a_read_row_range : assert property (@(posedge clk)
    read_valid |-> int'(read_row) < BANK_DEPTH);
  // verilog_format: on

endmodule
