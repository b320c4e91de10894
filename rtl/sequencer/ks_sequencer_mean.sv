// =============================================================================
// ks_sequencer_mean.sv
// Packet mean EVM and its SNR for the status record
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
  input logic [  SUM_W-1:0] in_evm,
  input logic [COUNT_W-1:0] in_count,

  output logic              busy,
  output logic              out_valid,
  output logic [MEAN_W-1:0] out_snr,
  output logic [MEAN_W-1:0] out_evm
);

  // The sum is at most the count times a 16-bit value, so the rounded
  // quotient has MEAN_W bits and restoring division takes one cycle per bit.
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
  // The sum is taken as it is, and half the count is added in the next cycle
  // so that the quotient is rounded.
  typedef logic [REM_W:0] diff_t;

  rem_t  divisor;
  rem_t  evm_rem;
  diff_t evm_diff;
  mean_t evm_quotient;
  logic  evm_fits;

  // One subtraction gives both the step's remainder and its quotient bit
  assign evm_diff = diff_t'(evm_rem) - diff_t'(divisor);
  assign evm_fits = !evm_diff[REM_W];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      divisor <= rem_t'(in_count);
      evm_rem <= rem_t'(in_evm);
    end else if (loaded) begin
      divisor      <= divisor << (MEAN_W - 1);
      evm_rem      <= evm_rem + (divisor >> 1);
      evm_quotient <= '0;
    end else if (running) begin
      divisor      <= divisor >> 1;
      evm_rem      <= evm_fits ? evm_diff[REM_W-1:0] : evm_rem;
      evm_quotient <= {evm_quotient[MEAN_W-2:0], evm_fits};
    end
  end

  // ---------------------------------------------------------------------------
  // SNR of the mean EVM
  // ---------------------------------------------------------------------------
  // snr = 10 log10(count 2^16 / sum) in Q8.8, from the sum rather than the
  // rounded mean so that it keeps its precision above 40 dB. Each log2 is the
  // leading-one position and a table over the six bits below it. It runs
  // beside the division and is ready long before it.
  localparam int unsigned LOG_FRAC = 10;
  localparam int unsigned LOG_W = 8 + LOG_FRAC;
  localparam int unsigned MANT_W = 6;
  localparam int unsigned SUM_POS_W = $clog2(SUM_W);
  localparam int unsigned COUNT_POS_W = $clog2(COUNT_W);
  localparam int unsigned PRODUCT_W = LOG_W + 18;
  localparam real LN2 = 0.69314718055994531;

  // 10 log10(2) in Q2.14
  localparam logic [16:0] DB_PER_OCTAVE = 17'd49321;

  typedef logic signed [LOG_W-1:0] log_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // log2(1 + (i + 1/2) / 64) in Q0.10
  function automatic log_t mantissa_log(int i);
    return log_t'(longint'($floor($ln(1.0 + (real'(i) + 0.5) / 64.0) / LN2 * 1024.0 + 0.5)));
  endfunction

  log_t mantissa_table[2**MANT_W];

  for (genvar i = 0; i < 2 ** MANT_W; i++) begin : g_mantissa
    assign mantissa_table[i] = mantissa_log(i);
  end

  logic [      SUM_W-1:0] sum_q;
  logic [    COUNT_W-1:0] count_q;
  logic [  SUM_POS_W-1:0] sum_lead;
  logic [     MANT_W-1:0] sum_mantissa;
  logic [COUNT_POS_W-1:0] count_lead;
  logic [     MANT_W-1:0] count_mantissa;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum_q   <= in_evm;
      count_q <= in_count;
    end
  end

  always_comb begin
    sum_lead = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (sum_q[b]) sum_lead = SUM_POS_W'(b);
    end
    count_lead = '0;
    for (int b = 0; b < COUNT_W; b++) begin
      if (count_q[b]) count_lead = COUNT_POS_W'(b);
    end
  end

  // Six bits below the leading one, zero below bit 0
  assign sum_mantissa   = MANT_W'({sum_q, MANT_W'(0)} >> sum_lead);
  assign count_mantissa = MANT_W'({count_q, MANT_W'(0)} >> count_lead);

  logic                       lead_valid_q;
  logic                       log_valid_q;
  logic                       ratio_valid_q;
  logic                       scale_valid_q;
  logic     [  SUM_POS_W-1:0] sum_lead_q;
  logic     [     MANT_W-1:0] sum_mantissa_q;
  logic     [COUNT_POS_W-1:0] count_lead_q;
  logic     [     MANT_W-1:0] count_mantissa_q;
  logic                       zero_q;
  logic                       zero_log_q;
  logic                       zero_ratio_q;
  logic                       zero_scale_q;
  log_t                       sum_log_q;
  log_t                       count_log_q;
  log_t                       ratio_log_q;
  product_t                   snr_product_q;
  product_t                   snr_scaled;
  mean_t                      snr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q  <= 1'b0;
      log_valid_q   <= 1'b0;
      ratio_valid_q <= 1'b0;
      scale_valid_q <= 1'b0;
    end else begin
      lead_valid_q  <= loaded;
      log_valid_q   <= lead_valid_q;
      ratio_valid_q <= log_valid_q;
      scale_valid_q <= ratio_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (loaded) begin
      sum_lead_q       <= sum_lead;
      sum_mantissa_q   <= sum_mantissa;
      count_lead_q     <= count_lead;
      count_mantissa_q <= count_mantissa;
      zero_q           <= sum_q == '0;
    end
    if (lead_valid_q) begin
      sum_log_q   <= log_t'({sum_lead_q, LOG_FRAC'(0)}) + mantissa_table[sum_mantissa_q];
      count_log_q <= log_t'({count_lead_q, LOG_FRAC'(0)}) + mantissa_table[count_mantissa_q];
      zero_log_q  <= zero_q;
    end
    if (log_valid_q) begin
      ratio_log_q  <= count_log_q + log_t'(MEAN_W << LOG_FRAC) - sum_log_q;
      zero_ratio_q <= zero_log_q;
    end
    if (ratio_valid_q) begin
      snr_product_q <= product_t'(ratio_log_q) * product_t'({1'b0, DB_PER_OCTAVE});
      zero_scale_q  <= zero_ratio_q;
    end
    if (scale_valid_q) begin
      if (zero_scale_q || snr_scaled > product_t'(32767)) snr_q <= 16'h7fff;
      else if (snr_scaled < -product_t'(32768)) snr_q <= 16'h8000;
      else snr_q <= snr_scaled[MEAN_W-1:0];
    end
  end

  assign snr_scaled = (snr_product_q + product_t'(1 <<< 15)) >>> 16;

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // A zero count has no symbols to average
  logic count_zero;

  always_ff @(posedge clk) begin
    if (in_valid) count_zero <= in_count == '0;
  end

  assign busy      = loaded || running || finish;
  assign out_valid = finish;
  assign out_snr   = count_zero ? '0 : snr_q;
  assign out_evm   = count_zero ? '0 : evm_quotient;

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Proof form of the stopped packet clock
  // ---------------------------------------------------------------------------
  // verilog_format: off
  logic hold_ok;
  logic hold_history_q;
  logic idle_q;
  logic [$bits({loaded, running, finish, step, divisor, evm_rem, evm_quotient, sum_q, count_q,
                lead_valid_q, log_valid_q, ratio_valid_q, scale_valid_q, sum_lead_q,
                sum_mantissa_q, count_lead_q, count_mantissa_q, zero_q, zero_log_q, zero_ratio_q,
                zero_scale_q, sum_log_q, count_log_q, ratio_log_q, snr_product_q, snr_q,
                count_zero})-1:0] state_now, state_q;

  assign state_now = {loaded, running, finish, step, divisor, evm_rem, evm_quotient, sum_q, count_q,
                      lead_valid_q, log_valid_q, ratio_valid_q, scale_valid_q, sum_lead_q,
                      sum_mantissa_q, count_lead_q, count_mantissa_q, zero_q, zero_log_q,
                      zero_ratio_q, zero_scale_q, sum_log_q, count_log_q, ratio_log_q,
                      snr_product_q, snr_q, count_zero};
  // verilog_format: on

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_history_q <= 1'b0;
      idle_q         <= 1'b0;
    end else begin
      hold_history_q <= 1'b1;
      idle_q         <= !in_valid && !busy;
    end
  end

  always_ff @(posedge clk) state_q <= state_now;

  assign hold_ok = !hold_history_q || !idle_q || state_now == state_q;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  a_one_at_a_time : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> !busy);

  a_quotient_fits : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_count != '0 |-> rem_t'(in_evm) < rem_t'(in_count) << MEAN_W);

  a_snr_before_mean : assert property (@(posedge clk) disable iff (!rst_n)
    scale_valid_q |-> running);

  // The sequencer stops this clock only while the mean is neither started
  // nor busy, so nothing may load then
  a_idle_holds : assert property (@(posedge clk) disable iff (!rst_n)
    !in_valid && !busy |=> {loaded, running, finish, step, divisor, evm_rem, evm_quotient, sum_q,
                            count_q, lead_valid_q, log_valid_q, ratio_valid_q, scale_valid_q,
                            sum_lead_q, sum_mantissa_q, count_lead_q, count_mantissa_q, zero_q,
                            zero_log_q, zero_ratio_q, zero_scale_q, sum_log_q, count_log_q,
                            ratio_log_q, snr_product_q, snr_q, count_zero}
                       === $past({loaded, running, finish, step, divisor, evm_rem, evm_quotient,
                                  sum_q, count_q, lead_valid_q, log_valid_q, ratio_valid_q,
                                  scale_valid_q, sum_lead_q, sum_mantissa_q, count_lead_q,
                                  count_mantissa_q, zero_q, zero_log_q, zero_ratio_q,
                                  zero_scale_q, sum_log_q, count_log_q, ratio_log_q,
                                  snr_product_q, snr_q, count_zero}));
  // verilog_format: on

endmodule
