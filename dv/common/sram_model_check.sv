// =============================================================================
// sram_model_check.sv
// Directed checks of the SRAM macro models
// =============================================================================
module sram_model_check (
  input  logic clk,
  input  logic start,
  output int   errors,
  output logic done
);

  // ---------------------------------------------------------------------------
  // One-port macro
  // ---------------------------------------------------------------------------
  logic        a_men;
  logic        a_wen;
  logic        a_ren;
  logic [ 5:0] a_addr;
  logic [63:0] a_din;
  logic [63:0] a_bm;
  logic [63:0] a_dout;

  RM_IHPSG13_1P_64x64_c2_bm_bist u_one_port (
    .A_CLK      (clk),
    .A_MEN      (a_men),
    .A_WEN      (a_wen),
    .A_REN      (a_ren),
    .A_ADDR     (a_addr),
    .A_DIN      (a_din),
    .A_DLY      (1'b1),
    .A_DOUT     (a_dout),
    .A_BM       (a_bm),
    .A_BIST_CLK (1'b0),
    .A_BIST_EN  (1'b0),
    .A_BIST_MEN (1'b0),
    .A_BIST_WEN (1'b0),
    .A_BIST_REN (1'b0),
    .A_BIST_ADDR('0),
    .A_BIST_DIN ('0),
    .A_BIST_BM  ('0)
  );

  // ---------------------------------------------------------------------------
  // Two-port macro
  // ---------------------------------------------------------------------------
  logic        w_men;
  logic [ 5:0] w_addr;
  logic [31:0] w_din;
  logic        r_men;
  logic [ 5:0] r_addr;
  logic [31:0] r_dout;

  RM_IHPSG13_2P_64x32_c2 u_two_port (
    .A_CLK (clk),
    .A_MEN (w_men),
    .A_WEN (1'b1),
    .A_REN (1'b0),
    .A_ADDR(w_addr),
    .A_DIN (w_din),
    .A_DLY (1'b1),
    .A_DOUT(),
    .B_CLK (clk),
    .B_MEN (r_men),
    .B_WEN (1'b0),
    .B_REN (1'b1),
    .B_ADDR(r_addr),
    .B_DIN ('0),
    .B_DLY (1'b1),
    .B_DOUT(r_dout)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic one_port(logic men, logic wen, logic ren, int addr, logic [63:0] din,
                          logic [63:0] bm);
    @(negedge clk);
    a_men  = men;
    a_wen  = wen;
    a_ren  = ren;
    a_addr = 6'(addr);
    a_din  = din;
    a_bm   = bm;
    @(negedge clk);
    a_men = 1'b0;
  endtask

  task automatic expect_one(logic [63:0] want, string what);
    if (a_dout !== want) begin
      $error("sram model: %s gave %h, expected %h", what, a_dout, want);
      errors++;
    end
  endtask

  task automatic two_port(logic write, int write_addr, logic [31:0] din, logic read, int read_addr);
    @(negedge clk);
    w_men  = write;
    w_addr = 6'(write_addr);
    w_din  = din;
    r_men  = read;
    r_addr = 6'(read_addr);
    @(negedge clk);
    w_men = 1'b0;
    r_men = 1'b0;
  endtask

  task automatic expect_two(logic [31:0] want, string what);
    if (r_dout !== want) begin
      $error("sram model: %s gave %h, expected %h", what, r_dout, want);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    done   = 1'b0;
    a_men  = 1'b0;
    w_men  = 1'b0;
    r_men  = 1'b0;
    wait (start);

    one_port(1'b1, 1'b1, 1'b0, 5, 64'h1111, '1);
    one_port(1'b1, 1'b0, 1'b1, 5, '0, '1);
    expect_one(64'h1111, "read after write");
    one_port(1'b1, 1'b1, 1'b0, 6, 64'h2222, '1);
    expect_one(64'h1111, "write without read");
    one_port(1'b0, 1'b0, 1'b1, 6, '0, '1);
    expect_one(64'h1111, "read while disabled");
    one_port(1'b1, 1'b1, 1'b1, 5, 64'h3333, '1);
    expect_one(64'h3333, "write-through");
    one_port(1'b1, 1'b1, 1'b0, 6, 64'hffff, 64'h00f0);
    one_port(1'b1, 1'b0, 1'b1, 6, '0, '1);
    expect_one(64'h22f2, "masked write");

    two_port(1'b1, 3, 32'hcafe, 1'b0, 0);
    two_port(1'b0, 0, '0, 1'b1, 3);
    expect_two(32'hcafe, "two-port read");
    two_port(1'b1, 4, 32'hbeef, 1'b1, 3);
    expect_two(32'hcafe, "read beside a write");
    two_port(1'b1, 3, 32'hf00d, 1'b1, 3);
    expect_two('x, "read of the word being written");
    two_port(1'b0, 0, '0, 1'b1, 3);
    expect_two(32'hf00d, "read after the collision");

    done = 1'b1;
  end

endmodule
