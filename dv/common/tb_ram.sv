// =============================================================================
// tb_ram.sv
// RAM wrapper testbench, flop and macro sizes
// =============================================================================
module tb_ram;

  localparam int CYCLES = 20000;
  localparam int CHECKS = 8;

  logic clk;
  logic run;
  int   errors[CHECKS];
  int   reads [CHECKS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // One-port sizes
  // ---------------------------------------------------------------------------
  ram_1p_check #(
    .WIDTH (16),
    .DEPTH (64),
    .MACROS(0)
  ) u_1p_flops (
    .clk   (clk),
    .run   (run),
    .errors(errors[0]),
    .reads (reads[0])
  );

  ram_1p_check #(
    .WIDTH (64),
    .DEPTH (4096),
    .MACROS(2)
  ) u_1p_rows (
    .clk   (clk),
    .run   (run),
    .errors(errors[1]),
    .reads (reads[1])
  );

  ram_1p_check #(
    .WIDTH (100),
    .DEPTH (256),
    .MACROS(2)
  ) u_1p_columns (
    .clk   (clk),
    .run   (run),
    .errors(errors[2]),
    .reads (reads[2])
  );

  // ---------------------------------------------------------------------------
  // Two-port sizes
  // ---------------------------------------------------------------------------
  ram_2p_check #(
    .WIDTH (32),
    .DEPTH (128),
    .MACROS(0)
  ) u_2p_flops (
    .clk   (clk),
    .run   (run),
    .errors(errors[3]),
    .reads (reads[3])
  );

  ram_2p_check #(
    .WIDTH (24),
    .DEPTH (80),
    .MACROS(0)
  ) u_2p_partial (
    .clk   (clk),
    .run   (run),
    .errors(errors[7]),
    .reads (reads[7])
  );

  ram_2p_check #(
    .WIDTH (32),
    .DEPTH (1536),
    .MACROS(2)
  ) u_2p_rows (
    .clk   (clk),
    .run   (run),
    .errors(errors[4]),
    .reads (reads[4])
  );

  ram_2p_check #(
    .WIDTH (40),
    .DEPTH (200),
    .MACROS(2)
  ) u_2p_columns (
    .clk   (clk),
    .run   (run),
    .errors(errors[5]),
    .reads (reads[5])
  );

  ram_2p_check #(
    .WIDTH (20),
    .DEPTH (3000),
    .MACROS(3)
  ) u_2p_deep (
    .clk   (clk),
    .run   (run),
    .errors(errors[6]),
    .reads (reads[6])
  );

  // ---------------------------------------------------------------------------
  // Macro models alone
  // ---------------------------------------------------------------------------
  logic model_start;
  logic model_done;
  int   model_errors;

  sram_model_check u_models (
    .clk   (clk),
    .start (model_start),
    .errors(model_errors),
    .done  (model_done)
  );

  // ---------------------------------------------------------------------------
  // Reads past the end
  // ---------------------------------------------------------------------------
  logic guard_start;
  logic guard_done;
  int   guard_errors;

  ram_guard_check #(
    .DEPTH(80)
  ) u_guard (
    .clk   (clk),
    .start (guard_start),
    .errors(guard_errors),
    .done  (guard_done)
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int total_errors;

  initial begin
    run         = 1'b0;
    model_start = 1'b0;
    guard_start = 1'b0;
    repeat (4) @(posedge clk);
    model_start = 1'b1;
    wait (model_done);
    guard_start = 1'b1;
    wait (guard_done);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    total_errors = model_errors + guard_errors;
    for (int c = 0; c < CHECKS; c++) begin
      total_errors += errors[c];
      if (reads[c] < CYCLES / 8) begin
        $error("ram: check %0d made only %0d reads", c, reads[c]);
        total_errors++;
      end
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total_errors);
    $finish;
  end

endmodule
