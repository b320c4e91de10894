// =============================================================================
// ks_pn_eq_quality.sv
// Pilot EVM and SNR estimate per symbol
// =============================================================================
module ks_pn_eq_quality
  import ks_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  // Only the pilot indices and the pilot values are read here
  // verilator lint_off UNUSEDSIGNAL
  input  occ_table_t   occ_table,
  input  pilot_table_t pilot_table,
  // verilator lint_on UNUSEDSIGNAL
  input  logic         beat_valid,
  // The CSI and the frame flags are not needed here
  // verilator lint_off UNUSEDSIGNAL
  input  eq_beat_t     beat,
  // verilator lint_on UNUSEDSIGNAL
  output logic         quality_valid,
  output sym_desc_t    quality_desc,
  output quality_t     quality,
  output logic         busy
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // Errors are taken in Q4.14 and squared in Q8.28, so a unit pilot power
  // is 2^28 per pilot. The two extra bits keep the QPSK level within 0.24 of
  // its LSB.
  localparam int ERR_W = BIN_W + 3;
  localparam int SQ_W = 2 * ERR_W + 1;
  localparam int BEAT_SUM_W = SQ_W + 2;
  localparam int ACC_W = BEAT_SUM_W + PILOT_W + 1;
  localparam int POS_W = $clog2(ACC_W);
  localparam int COUNT_W = PILOT_W + 1;
  localparam int LOG_FRAC = 10;
  localparam int LOG_W = 8 + LOG_FRAC;
  localparam int MANT_W = 6;
  localparam int RECIP_W = 21;
  localparam int EVM_IN_W = 21;

  // QPSK points at (+-1 +-j)/sqrt(2) in Q4.14
  localparam logic signed [ERR_W-1:0] QPSK_LEVEL = 19'sd11585;

  // 10 log10(2) in Q2.14
  localparam logic [16:0] DB_PER_OCTAVE = 17'd49321;

  localparam real LN2 = 0.69314718055994531;

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic [SQ_W-1:0] sq_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic signed [LOG_W-1:0] log_t;

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------
  // log2(1 + (i + 1/2) / 64) in Q0.10, and log2(c) and 2^20 / c for the pilot
  // count c
  function automatic log_t mantissa_log(int i);
    return log_t'(longint'($floor($ln(1.0 + (real'(i) + 0.5) / 64.0) / LN2 * 1024.0 + 0.5)));
  endfunction

  function automatic log_t count_log(int c);
    if (c == 0) return '0;
    return log_t'(longint'($floor($ln(real'(c)) / LN2 * 1024.0 + 0.5)));
  endfunction

  function automatic logic [RECIP_W-1:0] count_recip(int c);
    if (c == 0) return '0;
    return RECIP_W'(longint'($floor(1048576.0 / real'(c) + 0.5)));
  endfunction

  log_t               mantissa_table[ 2**MANT_W];
  log_t               count_table   [2**COUNT_W];
  logic [RECIP_W-1:0] recip_table   [2**COUNT_W];

  for (genvar i = 0; i < 2 ** MANT_W; i++) begin : g_mantissa
    assign mantissa_table[i] = mantissa_log(i);
  end

  for (genvar c = 0; c < 2 ** COUNT_W; c++) begin : g_count
    assign count_table[c] = count_log(c);
    assign recip_table[c] = count_recip(c);
  end

  // ---------------------------------------------------------------------------
  // Pilot errors against the sent pilot values
  // ---------------------------------------------------------------------------
  // Both signs of the error are formed while the sent value is looked up, so
  // the table reads and the adders run side by side.
  function automatic err_t to_error(logic signed [BIN_W-1:0] value, logic negative);
    err_t wide;
    err_t above;
    err_t below;
    wide  = ERR_W'(value) <<< 2;
    above = wide + QPSK_LEVEL;
    below = wide - QPSK_LEVEL;
    return negative ? above : below;
  endfunction

  qpsk_t [LANES-1:0] sent;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sent[l] = pilot_table[occ_table[{beat.beat, 2'(l)}].pilot].value;
    end
  end

  logic                  taken_q;
  logic                  eop_q;
  sym_desc_t             desc_q;
  logic      [LANES-1:0] pilot_q;
  err_t                  err_i_q         [LANES];
  err_t                  err_q_q         [LANES];
  sq_t                   sq_q            [LANES];
  logic                  squared_q;
  logic                  squared_eop_q;
  logic      [      2:0] squared_count_q;
  sym_desc_t             squared_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q       <= 1'b0;
      eop_q         <= 1'b0;
      squared_q     <= 1'b0;
      squared_eop_q <= 1'b0;
    end else begin
      taken_q       <= beat_valid;
      eop_q         <= beat_valid && beat.eop;
      squared_q     <= taken_q;
      squared_eop_q <= eop_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      desc_q <= beat.desc;
      for (int l = 0; l < LANES; l++) begin
        pilot_q[l] <= beat.lane[l].kind == SC_PILOT;
        err_i_q[l] <= to_error(beat.lane[l].z.i, sent[l][0]);
        err_q_q[l] <= to_error(beat.lane[l].z.q, sent[l][1]);
      end
    end
    if (taken_q) begin
      squared_desc_q  <= desc_q;
      squared_count_q <= 3'(pilot_q[0]) + 3'(pilot_q[1]) + 3'(pilot_q[2]) + 3'(pilot_q[3]);
      for (int l = 0; l < LANES; l++) begin
        sq_q[l] <= pilot_q[l] ? SQ_W'(err_i_q[l] * err_i_q[l]) + SQ_W'(err_q_q[l] * err_q_q[l]) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol sums
  // ---------------------------------------------------------------------------
  logic      [BEAT_SUM_W-1:0] beat_sum;
  acc_t                       acc_q;
  logic      [   COUNT_W-1:0] count_q;
  logic                       open_q;
  logic                       done_q;
  acc_t                       total_q;
  logic      [   COUNT_W-1:0] total_count_q;
  sym_desc_t                  total_desc_q;
  acc_t                       acc_next;
  logic      [   COUNT_W-1:0] count_next;

  assign beat_sum   = BEAT_SUM_W'(sq_q[0]) + BEAT_SUM_W'(sq_q[1]) + BEAT_SUM_W'(sq_q[2]) +
    BEAT_SUM_W'(sq_q[3]);
  assign acc_next = (open_q ? acc_q : '0) + ACC_W'(beat_sum);
  assign count_next = (open_q ? count_q : '0) + COUNT_W'(squared_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      done_q  <= 1'b0;
      acc_q   <= '0;
      count_q <= '0;
    end else begin
      done_q <= squared_q && squared_eop_q;
      if (squared_q) begin
        open_q  <= !squared_eop_q;
        acc_q   <= acc_next;
        count_q <= count_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (squared_q && squared_eop_q) begin
      total_q       <= acc_next;
      total_count_q <= count_next;
      total_desc_q  <= squared_desc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // EVM = sum / (count 2^28) in Q0.16
  // ---------------------------------------------------------------------------
  // Sums of 2^33 and more are at least one for every count up to 32, so
  // they saturate before the multiply.
  logic                              f1_q;
  logic                              f2_q;
  logic                              f3_q;
  logic                              evm_over_q;
  logic      [         EVM_IN_W-1:0] evm_in_q;
  logic      [          RECIP_W-1:0] recip_q;
  logic      [EVM_IN_W+RECIP_W-21:0] evm_prod_q;
  // The fraction below Q0.16 is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic      [ EVM_IN_W+RECIP_W-1:0] evm_prod;
  // verilator lint_on UNUSEDSIGNAL
  logic                              evm_over2_q;
  logic      [            POS_W-1:0] leading;
  logic      [            POS_W-1:0] leading_q;
  logic      [           MANT_W-1:0] mantissa;
  logic      [           MANT_W-1:0] mantissa_q;
  logic                              zero_q;
  log_t                              ratio_log_q;
  logic                              zero2_q;
  sym_desc_t                         f1_desc_q;
  sym_desc_t                         f2_desc_q;
  logic      [          COUNT_W-1:0] f1_count_q;
  // verilator lint_off UNUSEDSIGNAL
  acc_t                              normalized;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    leading = '0;
    for (int b = 0; b < ACC_W; b++) begin
      if (total_q[b]) leading = POS_W'(b);
    end
  end

  // Six bits below the leading one
  assign normalized = total_q << (POS_W'(ACC_W - 1) - leading);
  assign mantissa   = normalized[ACC_W-2-:MANT_W];
  assign evm_prod   = evm_in_q * recip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_q          <= 1'b0;
      f2_q          <= 1'b0;
      f3_q          <= 1'b0;
      quality_valid <= 1'b0;
    end else begin
      f1_q          <= done_q;
      f2_q          <= f1_q;
      f3_q          <= f2_q;
      quality_valid <= f3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      evm_over_q <= total_q >= (ACC_W'(1) << 33) || total_q >= ACC_W'({total_count_q, 28'd0});
      evm_in_q   <= EVM_IN_W'(total_q >> 12);
      recip_q    <= recip_table[total_count_q];
      leading_q  <= leading;
      mantissa_q <= mantissa;
      zero_q     <= total_q == '0;
      f1_desc_q  <= total_desc_q;
      f1_count_q <= total_count_q;
    end
    if (f1_q) begin
      evm_prod_q <= evm_prod[EVM_IN_W+RECIP_W-1:20];
      evm_over2_q <= evm_over_q;
      // log2(count 2^28 / sum), so that the SNR is 10 log10(2) times it
      ratio_log_q <= count_table[f1_count_q] + log_t'(28 << LOG_FRAC) -
        log_t'(leading_q) * log_t'(1 << LOG_FRAC) - mantissa_table[mantissa_q];
      zero2_q <= zero_q;
      f2_desc_q <= f1_desc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic signed [LOG_W+17:0] snr_prod_q;
  logic signed [LOG_W+17:0] snr_scaled;
  logic                     zero3_q;
  sym_desc_t                f3_desc_q;
  logic        [      15:0] evm_q;

  always_ff @(posedge clk) begin
    if (f2_q) begin
      snr_prod_q <= ratio_log_q * $signed({1'b0, DB_PER_OCTAVE});
      zero3_q    <= zero2_q;
      f3_desc_q  <= f2_desc_q;
      if (evm_over2_q || evm_prod_q > (EVM_IN_W + RECIP_W - 20)'(16'hffff)) evm_q <= 16'hffff;
      else evm_q <= evm_prod_q[15:0];
    end
  end

  assign snr_scaled = (snr_prod_q + (LOG_W + 18)'(1 <<< 15)) >>> 16;

  always_ff @(posedge clk) begin
    if (f3_q) begin
      quality_desc <= f3_desc_q;
      quality.evm  <= evm_q;
      if (zero3_q || snr_scaled > (LOG_W + 18)'(32767)) quality.snr <= 16'h7fff;
      else if (snr_scaled < -(LOG_W + 18)'(32768)) quality.snr <= 16'h8000;
      else quality.snr <= snr_scaled[15:0];
    end
  end

  assign busy = beat_valid || taken_q || squared_q || open_q || done_q || f1_q || f2_q || f3_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_one_result : assert property (@(posedge clk) disable iff (!rst_n)
    done_q |-> ##4 quality_valid);

  a_count_range : assert property (@(posedge clk) disable iff (!rst_n)
    done_q |-> total_count_q <= COUNT_W'(PILOT_MAX));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
