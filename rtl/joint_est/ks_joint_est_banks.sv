// =============================================================================
// ks_joint_est_banks.sv
// Sixteen-bank workspace in two-port SRAM macros
// =============================================================================
module ks_joint_est_banks
  import ks_joint_est_pkg::*;
#(
  parameter int WIDTH = 42,
  // Levels of the networks that some access of the workspace needs
  parameter bit WRITE_TURNS = 1'b1,
  parameter bit READ_TURNS = 1'b1
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic [ENGINE_LANES-1:0]                wr_en,
  input  logic [ENGINE_LANES-1:0][WS_BANK_W-1:0] wr_bank,
  input  logic [ENGINE_LANES-1:0][WS_ADDR_W-1:0] wr_addr,
  input  logic [ENGINE_LANES-1:0][    WIDTH-1:0] wr_data,
  input  logic [ENGINE_LANES-1:0]                rd_en,
  input  logic [ENGINE_LANES-1:0][WS_BANK_W-1:0] rd_bank,
  input  logic [ENGINE_LANES-1:0][WS_ADDR_W-1:0] rd_addr,
  output logic [ENGINE_LANES-1:0][    WIDTH-1:0] rd_data
);

  // Each bank is one column of 64 x 22 macros
  localparam int MACRO_W = 22;
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int WIDE_W = COLUMNS * MACRO_W;

  if (WIDTH > WIDE_W || WS_DEPTH != 64) begin : g_shape_check
    $error("ks_joint_est_banks: a bank is one column of 64 x 22 macros");
  end

  localparam int B = WS_BANK_W;

  typedef struct packed {
    logic                 en;
    logic [WS_ADDR_W-1:0] addr;
    logic [WIDE_W-1:0]    data;
  } write_t;

  typedef struct packed {
    logic                 en;
    logic [WS_ADDR_W-1:0] addr;
  } read_t;

  // Every access of the unit puts lane l in bank rot(rev(l)) ^ c, where rev
  // reverses the four bits of l or not, rot rotates them left by 0 to 3 and
  // c is one bank for the cycle
  typedef struct packed {
    logic         reverse;
    logic [1:0]   rotate;
    logic [B-1:0] offset;
  } route_t;

  function automatic logic [B-1:0] rotate_left(input logic [B-1:0] value, input logic [1:0] count);
    logic [B-1:0] result;
    for (int i = 0; i < B; i++) result[(i+int'(count))%B] = value[i];
    return result;
  endfunction

  function automatic logic [B-1:0] reverse_lane(input logic [B-1:0] value);
    logic [B-1:0] result;
    for (int i = 0; i < B; i++) result[i] = value[B-1-i];
    return result;
  endfunction

  function automatic logic [1:0] bit_of(input logic [B-1:0] single);
    logic [1:0] index;
    index = '0;
    for (int i = 0; i < B; i++) begin
      if (single[i]) index = 2'(i);
    end
    return index;
  endfunction

  // Lanes 0 to 2 are enabled in every access, so they give the route
  function automatic route_t route_of(input logic [B-1:0] zero, input logic [B-1:0] one,
                                      input logic [B-1:0] two);
    route_t         route;
    logic   [B-1:0] first;
    logic   [B-1:0] second;
    route.offset  = zero;
    first         = one ^ zero;
    second        = two ^ zero;
    route.reverse = second != rotate_left(first, 1);
    route.rotate  = route.reverse ? bit_of(first) + 2'd1 : bit_of(first);
    return route;
  endfunction

  function automatic logic [B-1:0] bank_by_route(input route_t route, input logic [B-1:0] lane);
    logic [B-1:0] position;
    position = lane;
    if (route.reverse) position = reverse_lane(position);
    return rotate_left(position, route.rotate) ^ route.offset;
  endfunction

  route_t                                write_route;
  route_t                                read_route;
  route_t                                read_route_q;
  write_t [ENGINE_LANES-1:0]             write_lane;
  write_t [    WS_BANKS-1:0]             write_bank;
  read_t  [ENGINE_LANES-1:0]             read_lane;
  read_t  [    WS_BANKS-1:0]             read_bank;
  logic   [    WS_BANKS-1:0][WIDE_W-1:0] bank_rdata;

  // A port whose accesses all put lane l in bank l ^ c has no reversal or
  // rotation levels
  always_comb begin
    write_route = route_of(wr_bank[0], wr_bank[1], wr_bank[2]);
    read_route  = route_of(rd_bank[0], rd_bank[1], rd_bank[2]);
    if (!WRITE_TURNS) begin
      write_route.reverse = 1'b0;
      write_route.rotate  = '0;
    end
    if (!READ_TURNS) begin
      read_route.reverse = 1'b0;
      read_route.rotate  = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane networks
  // ---------------------------------------------------------------------------
  // Reversal, two rotations and four exchanges, each one level of 2-way
  // selectors, in place of a full crossbar
  always_comb begin
    write_t [ENGINE_LANES-1:0] level;
    write_t [ENGINE_LANES-1:0] next;
    for (int l = 0; l < ENGINE_LANES; l++) begin
      write_lane[l] = '{en: wr_en[l], addr: wr_addr[l], data: WIDE_W'(wr_data[l])};
    end
    level = write_lane;
    next  = level;
    if (write_route.reverse) begin
      for (int i = 0; i < ENGINE_LANES; i++) next[reverse_lane(B'(i))] = level[i];
      level = next;
    end
    for (int k = 0; k < 2; k++) begin
      next = level;
      if (write_route.rotate[k]) begin
        for (int i = 0; i < ENGINE_LANES; i++) next[rotate_left(B'(i), 2'(1<<k))] = level[i];
        level = next;
      end
    end
    for (int k = 0; k < B; k++) begin
      next = level;
      if (write_route.offset[k]) begin
        for (int i = 0; i < ENGINE_LANES; i++) next[i^(1<<k)] = level[i];
        level = next;
      end
    end
    write_bank = level;
  end

  always_comb begin
    read_t [ENGINE_LANES-1:0] level;
    read_t [ENGINE_LANES-1:0] next;
    for (int l = 0; l < ENGINE_LANES; l++) read_lane[l] = '{en: rd_en[l], addr: rd_addr[l]};
    level = read_lane;
    next  = level;
    if (read_route.reverse) begin
      for (int i = 0; i < ENGINE_LANES; i++) next[reverse_lane(B'(i))] = level[i];
      level = next;
    end
    for (int k = 0; k < 2; k++) begin
      next = level;
      if (read_route.rotate[k]) begin
        for (int i = 0; i < ENGINE_LANES; i++) next[rotate_left(B'(i), 2'(1<<k))] = level[i];
        level = next;
      end
    end
    for (int k = 0; k < B; k++) begin
      next = level;
      if (read_route.offset[k]) begin
        for (int i = 0; i < ENGINE_LANES; i++) next[i^(1<<k)] = level[i];
        level = next;
      end
    end
    read_bank = level;
  end

  // The route only steers read data, so it has no reset
  always_ff @(posedge clk) begin
    if (|rd_en) read_route_q <= read_route;
  end

  // The read data take the same levels back in the opposite order. Readers
  // register them with at most one adder in between, because the macro's
  // read access takes half the period at the slow corner.
  always_comb begin
    logic [ENGINE_LANES-1:0][WIDE_W-1:0] level;
    logic [ENGINE_LANES-1:0][WIDE_W-1:0] next;
    level = bank_rdata;
    for (int k = B - 1; k >= 0; k--) begin
      next = level;
      if (read_route_q.offset[k]) begin
        for (int i = 0; i < ENGINE_LANES; i++) next[i^(1<<k)] = level[i];
        level = next;
      end
    end
    for (int k = 1; k >= 0; k--) begin
      next = level;
      if (read_route_q.rotate[k]) begin
        for (int i = 0; i < ENGINE_LANES; i++) next[i] = level[rotate_left(B'(i), 2'(1<<k))];
        level = next;
      end
    end
    next = level;
    if (read_route_q.reverse) begin
      for (int i = 0; i < ENGINE_LANES; i++) next[i] = level[reverse_lane(B'(i))];
      level = next;
    end
    for (int l = 0; l < ENGINE_LANES; l++) rd_data[l] = WIDTH'(level[l]);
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
        .write_en  (write_bank[b].en),
        .write_addr(write_bank[b].addr),
        .write_data(write_bank[b].data[c*MACRO_W+:MACRO_W]),
        .read_en   (read_bank[b].en),
        .read_addr (read_bank[b].addr),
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
  function automatic logic no_collision(input write_t [WS_BANKS-1:0] write,
                                        input read_t [WS_BANKS-1:0] read);
    logic ok;
    ok = 1'b1;
    for (int b = 0; b < WS_BANKS; b++) begin
      if (write[b].en && read[b].en && write[b].addr == read[b].addr) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic on_route(input logic [ENGINE_LANES-1:0] en,
                                    input logic [ENGINE_LANES-1:0][B-1:0] bank,
                                    input route_t route);
    logic ok;
    ok = en[0] && en[1] && en[2];
    for (int l = 0; l < ENGINE_LANES; l++) begin
      if (en[l] && bank[l] != bank_by_route(route, B'(l))) ok = 1'b0;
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
  assert property (@(posedge clk) disable iff (!rst_n) no_collision(write_bank, read_bank));

  a_write_route :
  assert property (@(posedge clk) disable iff (!rst_n) |wr_en |-> on_route(
    wr_en, wr_bank, write_route
  ));

  a_read_route :
  assert property (@(posedge clk) disable iff (!rst_n) |rd_en |-> on_route(
    rd_en, rd_bank, read_route
  ));
  // verilator lint_on SYNCASYNCNET

endmodule
