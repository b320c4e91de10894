// =============================================================================
// tb_sva_header_dec.sv
// Header decoder under random headers with the proof properties
// =============================================================================
module tb_sva_header_dec;
  import ks_pkg::*;

  localparam int CYCLES = 40000;
  localparam int MIN_RESULTS = 500;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Unit and properties
  // ---------------------------------------------------------------------------
  logic        in_valid;
  hdr_llr_t    in_llr;
  logic        out_valid;
  hdr_result_t out;

  ks_header_dec u_header_dec (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_llr   (in_llr),
    .out_valid(out_valid),
    .out      (out)
  );

  bind ks_header_dec ks_header_dec_props u_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_llr   (in_llr),
    .out_valid(out_valid),
    .out      (out)
  );

  // ---------------------------------------------------------------------------
  // Header source
  // ---------------------------------------------------------------------------
  // Beats of a header go in with random gaps and masks. The beats of the next
  // header may start while one is decoded, and its last beat waits for the
  // result, as the demapper's one header per packet guarantees.
  int   results = 0;
  int   beats_left;
  logic waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid   <= 1'b0;
      in_llr     <= '0;
      beats_left <= 0;
      waiting    <= 1'b0;
    end else begin
      logic send;
      int   beats;
      beats = beats_left == 0 ? 1 + $urandom_range(15) : beats_left;
      send  = $urandom_range(3) != 0 && !(beats == 1 && waiting && !out_valid);
      if (out_valid) waiting <= 1'b0;
      in_valid <= send;
      if (send) begin
        in_llr.ctx  <= CTX_W'($urandom_range(CONTEXTS - 1));
        in_llr.mask <= LANES'($urandom);
        in_llr.sop  <= beats_left == 0;
        in_llr.eop  <= beats == 1;
        for (int l = 0; l < LANES; l++) in_llr.llr[l] <= LLR_W'($urandom);
        beats_left <= beats - 1;
        if (beats == 1) waiting <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) results <= results + 1;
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

    $display("header results %0d", results);
    if (results < MIN_RESULTS) begin
      $error("too little traffic for the properties");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
