// =============================================================================
// ram_2p_check.sv
// Random traffic and reference for one ks_ram_2p
// =============================================================================
module ram_2p_check #(
  parameter int WIDTH  = 32,
  parameter int DEPTH  = 256,
  parameter int MACROS = 0
) (
  input  logic clk,
  input  logic run,
  output int   errors,
  output int   reads
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  ks_ram_2p #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference and checks
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] shadow         [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  logic             written        [DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  initial begin
    errors         = 0;
    reads          = 0;
    expected_valid = 1'b0;
    we             = 1'b0;
    re             = 1'b0;
    waddr          = '0;
    raddr          = '0;
    wdata          = '0;
    for (int a = 0; a < DEPTH; a++) written[a] = 1'b0;
  end

  always @(posedge clk) begin
    if (expected_valid && rdata !== expected) begin
      $error("ram_2p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      errors++;
    end
  end

  // Reads see the contents before the write of the same cycle, and the two
  // addresses never meet
  always @(negedge clk) begin
    if (re && written[raddr]) begin
      expected       = shadow[raddr];
      expected_valid = 1'b1;
      reads++;
    end else if (re) begin
      expected_valid = 1'b0;
    end
    if (we) begin
      shadow[waddr]  = wdata;
      written[waddr] = 1'b1;
    end

    we    = run && $urandom_range(2) != 0;
    re    = run && $urandom_range(2) != 0;
    waddr = ADDR_W'($urandom_range(DEPTH - 1));
    raddr = ADDR_W'($urandom_range(DEPTH - 1));
    if (we && re && raddr == waddr) raddr = ADDR_W'((int'(raddr) + 1) % DEPTH);
    wdata = random_word();
  end

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  if (MACROS == 0) begin : g_expect_flops
    initial begin
      #1;
      if (WIDTH * DEPTH > 4096) begin
        $error("ram_2p %0dx%0d: expected flops", DEPTH, WIDTH);
        errors++;
      end
    end
  end else begin : g_expect_macros
    initial begin
      #1;
      if (u_ram.g_macros.ROWS * u_ram.g_macros.COLUMNS != MACROS) begin
        $error("ram_2p %0dx%0d: %0d macros, expected %0d", DEPTH, WIDTH,
               u_ram.g_macros.ROWS * u_ram.g_macros.COLUMNS, MACROS);
        errors++;
      end
      $display("ram_2p %0dx%0d: %0d x %0d macros of %0dx%0d", DEPTH, WIDTH, u_ram.g_macros.ROWS,
               u_ram.g_macros.COLUMNS, u_ram.g_macros.MACRO_DEPTH, u_ram.g_macros.MACRO_W);
    end
  end

endmodule
