// =============================================================================
// ks_recip.sv
// Pipelined unsigned reciprocal
// =============================================================================
module ks_recip #(
  parameter int IN_W  = 32,
  parameter int OUT_W = 16
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             in_valid,
  input  logic [ IN_W-1:0] in_value,
  output logic             out_valid,
  output logic [OUT_W-1:0] out_mant,
  output logic [      5:0] out_exp
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 6;
  localparam int INDEX_W = 7;
  localparam int SEED_W = 10;
  localparam int F_W = OUT_W + 4;
  localparam int T_F = OUT_W + 4;
  localparam int Y_W = SEED_W + T_F + 2;
  localparam int ROUND_SHIFT = SEED_W + T_F - (OUT_W - 1);

  typedef logic [5:0] lead_t;
  typedef logic [F_W:0] norm_t;
  typedef logic [SEED_W-1:0] seed_t;
  typedef logic [T_F+1:0] product_t;
  typedef logic [Y_W-1:0] estimate_t;

  localparam logic [OUT_W-1:0] MANT_MIN = OUT_W'((1 << (OUT_W - 2)) + 1);
  localparam logic [OUT_W-1:0] MANT_MAX = OUT_W'(1 << (OUT_W - 1));

  // Seed for the interval [1 + i/128, 1 + (i+1)/128) is the reciprocal of its
  // midpoint, which balances the relative error at both ends.
  function automatic seed_t seed_of(int index);
    longint numerator;
    longint denominator;
    numerator   = longint'(1) << (SEED_W + INDEX_W + 2);
    denominator = (longint'(1) << (INDEX_W + 1)) + longint'(2 * index + 1);
    return seed_t'((numerator + denominator) / (2 * denominator));
  endfunction

  seed_t seed_table[2**INDEX_W];

  for (genvar i = 0; i < 2 ** INDEX_W; i++) begin : g_seed
    assign seed_table[i] = seed_of(i);
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  lead_t            lead;
  logic  [IN_W-1:0] value_q;
  lead_t            lead_q  [LATENCY-1];
  logic             zero_q  [LATENCY-1];

  always_comb begin
    lead = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (in_value[b]) lead = lead_t'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      value_q   <= in_value;
      lead_q[0] <= lead;
      zero_q[0] <= in_value == '0;
    end
    for (int s = 1; s < LATENCY - 1; s++) begin
      if (valid_q[s-1]) begin
        lead_q[s] <= lead_q[s-1];
        zero_q[s] <= zero_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Normalize to [1, 2)
  // ---------------------------------------------------------------------------
  norm_t fraction;
  norm_t fraction_q;
  norm_t fraction_seed_q;
  seed_t seed_q;

  assign fraction = norm_t'(({value_q, F_W'(0)} << (lead_t'(IN_W - 1) - lead_q[0])) >> (IN_W - 1));

  always_ff @(posedge clk) begin
    if (valid_q[0]) fraction_q <= fraction;
  end

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      seed_q          <= seed_table[fraction_q[F_W-1-:INDEX_W]];
      fraction_seed_q <= fraction_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Newton-Raphson step, y1 = 2 y0 - y0 (f y0)
  // ---------------------------------------------------------------------------
  logic      [F_W+SEED_W:0] full_product;
  product_t                 product_q;
  seed_t                    seed_step_q;
  estimate_t                correction;
  estimate_t                estimate_q;

  assign full_product = fraction_seed_q * seed_q;
  assign correction   = seed_step_q * product_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      product_q   <= product_t'(full_product >> (F_W + SEED_W - T_F));
      seed_step_q <= seed_q;
    end
    if (valid_q[3]) begin
      estimate_q <= (estimate_t'(seed_step_q) << (T_F + 1)) - correction;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding and range
  // ---------------------------------------------------------------------------
  estimate_t             rounded;
  logic      [OUT_W-1:0] mant_q;
  lead_t                 exp_q;

  assign rounded = (estimate_q + (estimate_t'(1) << (ROUND_SHIFT - 1))) >> ROUND_SHIFT;

  // Zero gives the largest mantissa and exponent 0. The clamp only acts just
  // below a power of two, where the rounded estimate can reach exactly 0.5.
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      if (zero_q[LATENCY-2]) begin
        mant_q <= '1;
        exp_q  <= '0;
      end else begin
        if (rounded < estimate_t'(MANT_MIN)) mant_q <= MANT_MIN;
        else if (rounded > estimate_t'(MANT_MAX)) mant_q <= MANT_MAX;
        else mant_q <= OUT_W'(rounded);
        exp_q <= lead_q[LATENCY-2];
      end
    end
  end

  assign out_mant = mant_q;
  assign out_exp  = exp_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  if (IN_W > 64 || OUT_W > 16 || OUT_W < INDEX_W + 2) begin : g_parameter_check
    $error("ks_recip: IN_W must be 64 or less and OUT_W from 9 to 16");
  end

  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_latency : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ##LATENCY out_valid);

  a_mant_range : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_mant != '1 |-> out_mant >= MANT_MIN && out_mant <= MANT_MAX);

  a_output_known : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> !$isunknown({out_mant, out_exp}));
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
