// =============================================================================
// ks_sequencer_mean.sv
// Packet means of the quality sums, bit-serial
// =============================================================================
module ks_sequencer_mean #(
  parameter  int unsigned SUM_W   = 24,
  parameter  int unsigned COUNT_W = 9,
  localparam int unsigned MEAN_W  = 16
) (
  input logic clk,
  // The assertions disable on the reset, which Verilator takes for a second use
  // verilator lint_off SYNCASYNCNET
  input logic rst_n,
  // verilator lint_on SYNCASYNCNET

  input logic               in_valid,
  input logic [  SUM_W-1:0] in_snr,
  input logic [  SUM_W-1:0] in_evm,
  input logic [COUNT_W-1:0] in_count,

  output logic              busy,
  output logic              out_valid,
  output logic [MEAN_W-1:0] out_snr,
  output logic [MEAN_W-1:0] out_evm
);

  // Each sum is at most the count times a 16-bit value, so the rounded
  // quotient has MEAN_W bits and restoring division takes one cycle per bit.
  // The SNR sum is signed. It is offset by half the range per symbol, which
  // makes it positive, and the offset leaves the quotient as its top bit.
  localparam int unsigned REM_W = SUM_W + 1;
  localparam int unsigned STEP_W = $clog2(MEAN_W);

  typedef logic [REM_W-1:0] rem_t;
  typedef logic [MEAN_W-1:0] mean_t;

  localparam logic [STEP_W-1:0] LAST_STEP = '0;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic              loaded;
  logic              running;
  logic              finish;
  logic [STEP_W-1:0] step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded  <= 1'b0;
      running <= 1'b0;
      finish  <= 1'b0;
      step    <= '0;
    end else begin
      loaded <= in_valid;
      finish <= running && step == LAST_STEP;
      if (loaded) begin
        running <= 1'b1;
        step    <= STEP_W'(MEAN_W - 1);
      end else if (running) begin
        if (step == LAST_STEP) running <= 1'b0;
        else step <= step - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restoring division
  // ---------------------------------------------------------------------------
  // The inputs are taken as they are, and half the count is added in the
  // next cycle so that the quotient is rounded.
  typedef logic [REM_W:0] diff_t;

  function automatic rem_t offset_snr(logic [SUM_W-1:0] sum, rem_t count);
    return {sum[SUM_W-1], sum} + (count << (MEAN_W - 1));
  endfunction

  rem_t  divisor;
  rem_t  snr_rem;
  rem_t  evm_rem;
  diff_t snr_diff;
  diff_t evm_diff;
  mean_t snr_quotient;
  mean_t evm_quotient;
  logic  snr_fits;
  logic  evm_fits;

  // One subtraction gives both the step's remainder and its quotient bit
  assign snr_diff = diff_t'(snr_rem) - diff_t'(divisor);
  assign evm_diff = diff_t'(evm_rem) - diff_t'(divisor);
  assign snr_fits = !snr_diff[REM_W];
  assign evm_fits = !evm_diff[REM_W];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      divisor <= rem_t'(in_count);
      snr_rem <= offset_snr(in_snr, rem_t'(in_count));
      evm_rem <= rem_t'(in_evm);
    end else if (loaded) begin
      divisor      <= divisor << (MEAN_W - 1);
      snr_rem      <= snr_rem + (divisor >> 1);
      evm_rem      <= evm_rem + (divisor >> 1);
      snr_quotient <= '0;
      evm_quotient <= '0;
    end else if (running) begin
      divisor      <= divisor >> 1;
      snr_rem      <= snr_fits ? snr_diff[REM_W-1:0] : snr_rem;
      evm_rem      <= evm_fits ? evm_diff[REM_W-1:0] : evm_rem;
      snr_quotient <= {snr_quotient[MEAN_W-2:0], snr_fits};
      evm_quotient <= {evm_quotient[MEAN_W-2:0], evm_fits};
    end
  end

  // A zero count has no symbols to average
  logic count_zero;

  always_ff @(posedge clk) begin
    if (in_valid) count_zero <= in_count == '0;
  end

  assign busy      = loaded || running || finish;
  assign out_valid = finish;
  assign out_snr   = count_zero ? '0 : {~snr_quotient[MEAN_W-1], snr_quotient[MEAN_W-2:0]};
  assign out_evm   = count_zero ? '0 : evm_quotient;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_one_at_a_time : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> !busy);

  a_quotient_fits : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_count != '0 |-> offset_snr(in_snr, rem_t'(in_count)) < rem_t'(in_count) << MEAN_W
                                && rem_t'(in_evm) < rem_t'(in_count) << MEAN_W);
  // verilog_format: on

endmodule
