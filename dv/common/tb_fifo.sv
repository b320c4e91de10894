// =============================================================================
// tb_fifo.sv
// FIFO testbench with random handshakes
// =============================================================================
module tb_fifo;

  localparam int DEPTH = 4;
  localparam int SHORT = 3;
  localparam int MIN_WORDS = 5000;

  typedef logic [31:0] word_t;

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } item_t;

  logic                        clk;
  logic                        rst_n;

  // ---------------------------------------------------------------------------
  // Main FIFO, word payload
  // ---------------------------------------------------------------------------
  logic                        in_valid;
  logic                        in_ready;
  word_t                       in_data;
  logic                        out_valid;
  logic                        out_ready;
  word_t                       out_data;
  logic  [$clog2(DEPTH+1)-1:0] count;

  ks_fifo #(
    .T    (word_t),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
  );

  // ---------------------------------------------------------------------------
  // Odd depth with a struct payload
  // ---------------------------------------------------------------------------
  logic                        short_in_valid;
  logic                        short_in_ready;
  item_t                       short_in_data;
  logic                        short_out_valid;
  logic                        short_out_ready;
  item_t                       short_out_data;
  logic  [$clog2(SHORT+1)-1:0] short_count;

  ks_fifo #(
    .T    (item_t),
    .DEPTH(SHORT)
  ) u_short (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (short_in_valid),
    .in_ready (short_in_ready),
    .in_data  (short_in_data),
    .out_valid(short_out_valid),
    .out_ready(short_out_ready),
    .out_data (short_out_data),
    .count    (short_count)
  );

  // ---------------------------------------------------------------------------
  // FIFO on a gated clock, reset while its clock is stopped
  // ---------------------------------------------------------------------------
  logic                        gate_enable;
  logic                        gated_clk;
  logic                        gated_rst_n;
  logic                        gated_in_valid;
  logic                        gated_in_ready;
  word_t                       gated_in_data;
  logic                        gated_out_valid;
  logic                        gated_out_ready;
  word_t                       gated_out_data;
  logic  [$clog2(DEPTH+1)-1:0] gated_count;

  ks_clock_gate u_gate (
    .clk_i (clk),
    .en_i  (gate_enable),
    .test_i(1'b0),
    .clk_o (gated_clk)
  );

  ks_fifo #(
    .T    (word_t),
    .DEPTH(DEPTH)
  ) u_gated (
    .clk      (gated_clk),
    .rst_n    (gated_rst_n),
    .in_valid (gated_in_valid),
    .in_ready (gated_in_ready),
    .in_data  (gated_in_data),
    .out_valid(gated_out_valid),
    .out_ready(gated_out_ready),
    .out_data (gated_out_data),
    .count    (gated_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Scoreboards
  // ---------------------------------------------------------------------------
  word_t expected       [$];
  item_t short_expected [$];
  int    errors;
  int    received;
  int    short_received;
  int    valid_percent;
  int    ready_percent;

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_valid && in_ready) expected.push_back(in_data);
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("fifo: output with nothing written");
          errors++;
        end else begin
          if (out_data !== expected[0]) begin
            $error("fifo: got %h, expected %h", out_data, expected[0]);
            errors++;
          end
          void'(expected.pop_front());
        end
        received++;
      end
      if (int'(count) != expected.size() - int'(in_valid && in_ready)
          + int'(out_valid && out_ready)) begin
        $error("fifo: count %0d against %0d held", count, expected.size());
        errors++;
      end

      if (short_in_valid && short_in_ready) short_expected.push_back(short_in_data);
      if (short_out_valid && short_out_ready) begin
        if (short_expected.size() == 0 || short_out_data !== short_expected[0]) begin
          $error("short fifo: got %h", short_out_data);
          errors++;
        end
        if (short_expected.size() != 0) void'(short_expected.pop_front());
        short_received++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Producer and consumer
  // ---------------------------------------------------------------------------
  // Valid is held with its data until it is taken, as the protocol asks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid        <= 1'b0;
      in_data         <= '0;
      out_ready       <= 1'b0;
      short_in_valid  <= 1'b0;
      short_in_data   <= '0;
      short_out_ready <= 1'b0;
    end else begin
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < valid_percent);
        in_data  <= $urandom();
      end
      out_ready <= ($urandom_range(99) < ready_percent);
      if (!short_in_valid || short_in_ready) begin
        short_in_valid <= ($urandom_range(99) < valid_percent);
        short_in_data  <= item_t'($urandom());
      end
      short_out_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic run_phase(int valid_pct, int ready_pct, int cycles);
    valid_percent = valid_pct;
    ready_percent = ready_pct;
    repeat (cycles) @(posedge clk);
  endtask

  // Two words in, the clock stopped, a reset while it is stopped, then a beat
  // offered before the first edge after it. That edge must take the beat.
  task automatic gated_reset();
    @(negedge clk);
    gated_rst_n     = 1'b1;
    gate_enable     = 1'b1;
    gated_out_ready = 1'b0;
    for (int k = 0; k < 2; k++) begin
      gated_in_valid = 1'b1;
      gated_in_data  = 32'ha5a5_0000 + k;
      @(negedge clk);
    end
    gated_in_valid = 1'b0;
    gate_enable    = 1'b0;
    repeat (2) @(negedge clk);
    if (gated_count != 2) begin
      $error("gated fifo: count %0d before the reset, expected 2", gated_count);
      errors++;
    end

    gated_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    gated_rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (!gated_in_ready || gated_out_valid || gated_count != 0) begin
      $error("gated fifo: ready %b valid %b count %0d out of reset with the clock stopped",
             gated_in_ready, gated_out_valid, gated_count);
      errors++;
    end

    gated_in_valid = 1'b1;
    gated_in_data  = 32'h5a5a_1234;
    gate_enable    = 1'b1;
    @(posedge gated_clk);
    if (!gated_in_ready) begin
      $error("gated fifo: not ready at the first edge after reset");
      errors++;
    end
    @(negedge clk);
    gated_in_valid  = 1'b0;
    gated_out_ready = 1'b1;
    if (!gated_out_valid || gated_out_data != 32'h5a5a_1234 || gated_count != 1) begin
      $error("gated fifo: valid %b data %h count %0d after the first edge", gated_out_valid,
             gated_out_data, gated_count);
      errors++;
    end
    @(negedge clk);
    if (gated_out_valid) begin
      $error("gated fifo: a word left after the only one was read");
      errors++;
    end
    gate_enable = 1'b0;
  endtask

  int streamed;

  initial begin
    gate_enable     = 1'b0;
    gated_rst_n     = 1'b0;
    gated_in_valid  = 1'b0;
    gated_in_data   = '0;
    gated_out_ready = 1'b0;
    errors          = 0;
    received        = 0;
    valid_percent   = 0;
    ready_percent   = 0;
    rst_n           = 1'b0;
    repeat (3) @(posedge clk);

    // An empty FIFO is ready in reset and offers nothing
    if (!in_ready || out_valid || !short_in_ready || short_out_valid) begin
      $error("fifo: ready %b valid %b in reset", in_ready, out_valid);
      errors++;
    end
    @(negedge clk) rst_n = 1'b1;

    run_phase(50, 50, 4000);
    run_phase(90, 20, 4000);
    run_phase(20, 90, 4000);
    run_phase(100, 100, 100);

    // Full throughput: one word per cycle with both sides always willing
    streamed = received;
    run_phase(100, 100, 1000);
    if (received - streamed < 999) begin
      $error("fifo: %0d words in 1000 cycles at full rate", received - streamed);
      errors++;
    end

    // Reset in mid-traffic, then traffic from the first cycle after it
    run_phase(70, 30, 200);
    @(negedge clk) rst_n = 1'b0;
    expected.delete();
    short_expected.delete();
    @(negedge clk);
    if (!in_ready || out_valid || count != 0) begin
      $error("fifo: state left after reset");
      errors++;
    end
    rst_n = 1'b1;
    run_phase(60, 60, 4000);
    run_phase(0, 100, 50);

    gated_reset();

    if (expected.size() != 0 || short_expected.size() != 0) begin
      $error("fifo: %0d words left behind", expected.size() + short_expected.size());
      errors++;
    end
    if (received < MIN_WORDS || short_received < MIN_WORDS) begin
      $error("fifo: only %0d and %0d words moved", received, short_received);
      errors++;
    end

    $display("fifo: %0d and %0d words checked", received, short_received);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
