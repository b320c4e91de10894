// =============================================================================
// ram_guard_check.sv
// Reads past the end of flop RAMs, struct words
// =============================================================================
module ram_guard_check #(
  parameter int DEPTH = 80
) (
  input  logic clk,
  input  logic start,
  output int   errors,
  output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [3:0]        tag;
    logic signed [9:0] re;
    logic signed [9:0] im;
  } word_t;

  localparam int WORD_W = $bits(word_t);

  logic               en_1p;
  logic               we_1p;
  logic  [ADDR_W-1:0] addr_1p;
  word_t              wdata_1p;
  word_t              rdata_1p;

  logic               we_2p;
  logic  [ADDR_W-1:0] waddr_2p;
  word_t              wdata_2p;
  logic               re_2p;
  logic  [ADDR_W-1:0] raddr_2p;
  word_t              rdata_2p;

  ks_ram_1p #(
    .T    (word_t),
    .DEPTH(DEPTH)
  ) u_ram_1p (
    .clk  (clk),
    .en   (en_1p),
    .we   (we_1p),
    .addr (addr_1p),
    .wdata(wdata_1p),
    .rdata(rdata_1p)
  );

  ks_ram_2p #(
    .T    (word_t),
    .DEPTH(DEPTH)
  ) u_ram_2p (
    .clk  (clk),
    .we   (we_2p),
    .waddr(waddr_2p),
    .wdata(wdata_2p),
    .re   (re_2p),
    .raddr(raddr_2p),
    .rdata(rdata_2p)
  );

  function automatic word_t pattern(int address);
    return '{tag: 4'(address), re: 10'(3 * address - 200), im: 10'(511 - 5 * address)};
  endfunction

  // ---------------------------------------------------------------------------
  // Directed reads
  // ---------------------------------------------------------------------------
  task automatic read_both(int address, word_t expected);
    @(negedge clk);
    en_1p    = 1'b1;
    we_1p    = 1'b0;
    addr_1p  = ADDR_W'(address);
    re_2p    = 1'b1;
    raddr_2p = ADDR_W'(address);
    @(negedge clk);
    en_1p = 1'b0;
    re_2p = 1'b0;
    if (rdata_1p !== expected) begin
      $error("ram_guard 1p: address %0d read %h, expected %h", address, rdata_1p, expected);
      errors++;
    end
    if (rdata_2p !== expected) begin
      $error("ram_guard 2p: address %0d read %h, expected %h", address, rdata_2p, expected);
      errors++;
    end
  endtask

  initial begin
    errors   = 0;
    done     = 1'b0;
    en_1p    = 1'b0;
    we_1p    = 1'b0;
    addr_1p  = '0;
    wdata_1p = '0;
    we_2p    = 1'b0;
    waddr_2p = '0;
    wdata_2p = '0;
    re_2p    = 1'b0;
    raddr_2p = '0;
    wait (start);

    if (u_ram_1p.WORD_W != WORD_W || u_ram_2p.WORD_W != WORD_W) begin
      $error("ram_guard: the wrappers do not take the word type");
      errors++;
    end

    // Fill every entry
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en_1p    = 1'b1;
      we_1p    = 1'b1;
      addr_1p  = ADDR_W'(a);
      wdata_1p = pattern(a);
      we_2p    = 1'b1;
      waddr_2p = ADDR_W'(a);
      wdata_2p = pattern(a);
    end
    @(negedge clk);
    en_1p = 1'b0;
    we_1p = 1'b0;
    we_2p = 1'b0;

    for (int a = 0; a < DEPTH; a++) read_both(a, pattern(a));

    // The range assertions would stop these reads, which the units never make
    $assertoff(0, u_ram_1p.a_address_range);
    $assertoff(0, u_ram_2p.a_read_range);
    for (int a = DEPTH; a < 2 ** ADDR_W; a++) read_both(a, '0);
    $asserton(0, u_ram_1p.a_address_range);
    $asserton(0, u_ram_2p.a_read_range);

    read_both(DEPTH - 1, pattern(DEPTH - 1));
    done = 1'b1;
  end

endmodule
