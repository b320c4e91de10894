// =============================================================================
// ks_cpe_interp_cos.sv
// Cosine of a binary angle by table and interpolation
// =============================================================================
module ks_cpe_interp_cos (
  input  logic               clk,
  input  logic        [23:0] phase,
  output logic signed [17:0] value
);

  // ---------------------------------------------------------------------------
  // Quarter-wave table
  // ---------------------------------------------------------------------------
  // Level i is cos(pi i / 512) in Q0.16 and step i the drop to level i + 1,
  // so the interpolated curve passes through every stored level.
  localparam int ENTRIES = 256;
  localparam int INDEX_W = 8;
  localparam int FRAC_W = 14;
  localparam real PI = 3.14159265358979323846;

  typedef logic [16:0] level_t;
  typedef logic [8:0] step_t;

  function automatic level_t level(int i);
    return level_t'(longint'($floor(65536.0 * $cos(PI * real'(i) / 512.0) + 0.5)));
  endfunction

  function automatic step_t step(int i);
    return step_t'(level(i) - level(i + 1));
  endfunction

  level_t level_table[ENTRIES];
  step_t  step_table [ENTRIES];

  for (genvar i = 0; i < ENTRIES; i++) begin : g_table
    assign level_table[i] = level(i);
    assign step_table[i]  = step(i);
  end

  // ---------------------------------------------------------------------------
  // Quadrant fold and lookup
  // ---------------------------------------------------------------------------
  // The phase is the top of a 32-bit binary angle. Odd quadrants read the
  // table backwards. Complementing the position is
  // short of the exact mirror by 2^-22 of a quarter turn, far below the table.
  logic   [INDEX_W+FRAC_W-1:0] position;
  level_t                      level_q;
  step_t                       step_q;
  logic   [        FRAC_W-1:0] frac_q;
  logic                        negate_q;
  logic                        negate_q2;
  level_t                      level_q2;
  logic   [              22:0] drop_q;

  assign position = phase[22] ? ~phase[21:0] : phase[21:0];

  always_ff @(posedge clk) begin
    level_q  <= level_table[position[INDEX_W+FRAC_W-1:FRAC_W]];
    step_q   <= step_table[position[INDEX_W+FRAC_W-1:FRAC_W]];
    frac_q   <= position[FRAC_W-1:0];
    negate_q <= phase[23] ^ phase[22];
  end

  // ---------------------------------------------------------------------------
  // Interpolation
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    drop_q    <= step_q * frac_q;
    level_q2  <= level_q;
    negate_q2 <= negate_q;
  end

  logic signed [17:0] magnitude;

  assign magnitude = 18'(level_q2) - 18'((drop_q + 23'(1 << (FRAC_W - 1))) >> FRAC_W);

  always_ff @(posedge clk) begin
    value <= negate_q2 ? -magnitude : magnitude;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // The pipeline has no reset, so the check starts once three edges have
  // replaced whatever the registers held
  a_value_range : assert property (@(posedge clk)
    1'b1 ##3 !$isunknown(value) |-> value <= 18'sd65536 && value >= -18'sd65536);
  // verilog_format: on

endmodule
