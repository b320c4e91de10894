// =============================================================================
// ks_demapper_store.sv
// Two-page LLR buffer in four banks
// =============================================================================
module ks_demapper_store
  import ks_pkg::*;
  import ks_demapper_pkg::*;
(
  input logic       clk,
  // The assertions disable on the reset, which Verilator takes for a second use
  // verilator lint_off SYNCASYNCNET
  input logic       rst_n,
  // verilator lint_on SYNCASYNCNET
  input logic [3:0] log2n,

  // Natural-order writes, one beat of four subcarriers
  input logic               write_valid,
  input logic               write_page,
  input logic  [BEAT_W-1:0] write_beat,
  input logic               write_eop,
  input word_t [ LANES-1:0] write_word,

  // Page state
  output logic  [PAGES-1:0] lower_done,
  output logic  [PAGES-1:0] all_done,
  output logic  [PAGES-1:0] any_written,
  output beat_t [PAGES-1:0] last_written,
  input  logic              free_valid,
  input  logic              free_page,

  // Bit-reversed reads, four subcarriers per step
  input  logic               advance,
  input  logic               read_valid,
  input  logic               read_page,
  input  logic               read_upper,
  input  logic  [STEP_W-1:0] read_step,
  output word_t [ LANES-1:0] read_word,
  output logic  [ LANES-1:0] read_present
);

  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_W = $clog2(LANES);

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [BANK_W-1:0] bank_t;

  // ---------------------------------------------------------------------------
  // Bank of a subcarrier
  // ---------------------------------------------------------------------------
  // Bank = k[1:0] XOR k[h-1:h-2] with h = log2 N - 1, so both four
  // consecutive subcarriers and four consecutive positions of one half in
  // bit-reversed order fall in four different banks.
  logic  [3:0] half_bits;
  beat_t       half_beats;

  assign half_bits  = log2n - 4'd1;
  assign half_beats = beat_t'(1) << (log2n - 4'd3);

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  bank_t                  write_select;
  logic       [LANES-1:0] bank_we;
  bank_addr_t [LANES-1:0] bank_waddr;
  word_t      [LANES-1:0] bank_wdata;

  assign write_select = bank_t'(write_beat >> (half_bits - 4'd4));

  always_comb begin
    for (int q = 0; q < LANES; q++) begin
      bank_we[q]    = write_valid;
      bank_waddr[q] = {write_page, write_beat};
      bank_wdata[q] = write_word[bank_t'(q)^write_select];
    end
  end

  // ---------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------
  logic       [LANES-1:0] bank_re;
  bank_addr_t [LANES-1:0] bank_raddr;
  bank_t      [LANES-1:0] position_bank;
  beat_t      [LANES-1:0] position_beat;

  always_comb begin
    logic [SC_W-1:0] position;
    logic [SC_W-1:0] subcarrier;
    for (int r = 0; r < LANES; r++) begin
      position   = SC_W'({read_step, bank_t'(r)});
      subcarrier = bitrev(position, half_bits);
      if (read_upper) subcarrier = subcarrier | (SC_W'(1) << half_bits);
      position_beat[r] = beat_t'(subcarrier >> 2);
      position_bank[r] = bank_t'(subcarrier) ^ bank_t'(subcarrier >> (half_bits - 4'd2));
    end
  end

  always_comb begin
    for (int q = 0; q < LANES; q++) begin
      bank_re[q]    = read_valid;
      bank_raddr[q] = '0;
      for (int r = 0; r < LANES; r++) begin
        if (position_bank[r] == bank_t'(q)) bank_raddr[q] = {read_page, position_beat[r]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  word_t [LANES-1:0] bank_rdata;

  for (genvar q = 0; q < LANES; q++) begin : g_bank
    ks_ram_2p #(
      .WIDTH(WORD_W),
      .DEPTH(BANK_DEPTH)
    ) u_bank (
      .clk  (clk),
      .we   (bank_we[q]),
      .waddr(bank_waddr[q]),
      .wdata(bank_wdata[q]),
      .re   (bank_re[q]),
      .raddr(bank_raddr[q]),
      .rdata(bank_rdata[q])
    );
  end

  // ---------------------------------------------------------------------------
  // Written beats and page state
  // ---------------------------------------------------------------------------
  // Beats that the equalizer skipped are never written, so a page keeps one
  // flag per beat and a read ignores the stale words of unflagged beats.
  // The beats of a symbol arrive in increasing order, so the last one written
  // tells which beats are settled.
  logic  [PAGES-1:0][PAGE_BEATS-1:0] written_q;
  logic  [PAGES-1:0]                 lower_done_q;
  logic  [PAGES-1:0]                 all_done_q;
  logic  [PAGES-1:0]                 any_q;
  beat_t [PAGES-1:0]                 last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q    <= '0;
      lower_done_q <= '0;
      all_done_q   <= '0;
      any_q        <= '0;
      last_q       <= '0;
    end else begin
      for (int p = 0; p < PAGES; p++) begin
        if (free_valid && free_page == p[0]) begin
          written_q[p]    <= '0;
          lower_done_q[p] <= 1'b0;
          all_done_q[p]   <= 1'b0;
          any_q[p]        <= 1'b0;
        end else if (write_valid && write_page == p[0]) begin
          written_q[p][write_beat] <= 1'b1;
          any_q[p]                 <= 1'b1;
          last_q[p]                <= write_beat;
          if (write_eop || write_beat >= half_beats) lower_done_q[p] <= 1'b1;
          if (write_eop) all_done_q[p] <= 1'b1;
        end
      end
    end
  end

  assign lower_done   = lower_done_q;
  assign all_done     = all_done_q;
  assign any_written  = any_q;
  assign last_written = last_q;

  // ---------------------------------------------------------------------------
  // Read pipeline: macro outputs, registered words, crossbar
  // ---------------------------------------------------------------------------
  bank_t [LANES-1:0] bank_a;
  bank_t [LANES-1:0] bank_b;
  logic  [LANES-1:0] written_a;
  logic  [LANES-1:0] written_b;
  word_t [LANES-1:0] rdata_b;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int r = 0; r < LANES; r++) begin
        bank_a[r]    <= position_bank[r];
        written_a[r] <= written_q[read_page][position_beat[r]];
      end
      bank_b    <= bank_a;
      written_b <= written_a;
      rdata_b   <= bank_rdata;
    end
  end

  always_comb begin
    for (int r = 0; r < LANES; r++) begin
      read_word[r]    = rdata_b[bank_b[r]];
      read_present[r] = written_b[r] && read_word[r][0] != NOT_DATA;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] banks_hit;

  always_comb begin
    banks_hit = '0;
    for (int r = 0; r < LANES; r++) banks_hit[position_bank[r]] = 1'b1;
  end

  // verilog_format: off
  a_reads_conflict_free : assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> &banks_hit);

  // Every beat that a step reads is written or will never be
  logic [LANES-1:0] beats_settled;

  always_comb begin
    for (int r = 0; r < LANES; r++) begin
      beats_settled[r] = all_done_q[read_page] || (!read_upper && lower_done_q[read_page])
          || (any_q[read_page] && position_beat[r] <= last_q[read_page]);
    end
  end

  a_read_settled : assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> &beats_settled);

  a_write_order : assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && any_q[write_page] |-> write_beat > last_q[write_page]);

  a_read_advances : assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> advance);

  a_step_range : assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> beat_t'(read_step) < half_beats);

  a_write_open_page : assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> !all_done_q[write_page]);

  a_write_range : assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> (write_beat >> (log2n - 4'd2)) == '0);

  a_free_not_written : assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> !(write_valid && write_page == free_page));

  a_size_known : assert property (@(posedge clk) disable iff (!rst_n)
    write_valid || read_valid |-> log2n >= 4'd6 && log2n <= 4'd9);
  // verilog_format: on

endmodule
