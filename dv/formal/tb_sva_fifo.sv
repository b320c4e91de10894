// =============================================================================
// tb_sva_fifo.sv
// Shared FIFO under random traffic with the proof properties
// =============================================================================
module tb_sva_fifo;

  localparam int CYCLES = 20000;
  localparam int MIN_WORDS = 2000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Every pushed word that finds the checker free is followed out
  bind ks_fifo ks_fifo_props #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
  ) u_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .watch_pick(1'b1),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .count     (count)
  );

  // ---------------------------------------------------------------------------
  // FIFOs of three and four words
  // ---------------------------------------------------------------------------
  int words_out[2] = '{0, 0};

  for (genvar d = 0; d < 2; d++) begin : g_fifo
    localparam int DEPTH = 3 + d;

    logic                       in_valid;
    logic                       in_ready;
    logic [                7:0] in_data;
    logic                       out_valid;
    logic                       out_ready;
    logic [                7:0] out_data;
    logic [$clog2(DEPTH+1)-1:0] count;
    int                         fill_bias;

    ks_fifo #(
      .T    (logic [7:0]),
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

    // A word is held until taken. The bias swings between filling and
    // draining so that both flags are reached often.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_valid  <= 1'b0;
        in_data   <= '0;
        out_ready <= 1'b0;
        fill_bias <= 0;
      end else begin
        if ($urandom_range(99) == 0) fill_bias <= $urandom_range(2);
        if (!in_valid || in_ready) begin
          in_valid <= $urandom_range(3) < 1 + fill_bias;
          in_data  <= 8'($urandom);
        end
        out_ready <= $urandom_range(3) < 3 - fill_bias;
      end
    end

    always_ff @(posedge clk) begin
      if (out_valid && out_ready) words_out[d] <= words_out[d] + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);

    $display("words out %0d and %0d", words_out[0], words_out[1]);
    if (words_out[0] < MIN_WORDS || words_out[1] < MIN_WORDS) begin
      $error("too little traffic for the properties");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
