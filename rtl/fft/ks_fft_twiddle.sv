// =============================================================================
// ks_fft_twiddle.sv
// Twiddle multipliers on four lanes
// =============================================================================
module ks_fft_twiddle
  import ks_pkg::*;
#(
  parameter int IN_W  = 21,
  parameter int OUT_W = 20,
  parameter int SHIFT = 16,
  parameter int BIT   = 6,
  parameter bit LONE  = 1'b0
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             short_wrap,
  input  logic                             in_valid,
  input  logic [LANES-1:0][1:0][ IN_W-1:0] in_data,
  input  logic [      1:0]                 in_scale,
  output logic                             out_valid,
  output logic [LANES-1:0][1:0][OUT_W-1:0] out_data
);

  localparam int TW_W = 16;
  localparam int FRACTION = TW_W - 1;
  localparam int PRODUCT_W = IN_W + TW_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int COUNT_W = LONE ? BIT - 1 : BIT;
  localparam int POSITION_W = COUNT_W + 2;
  localparam int INDEX_W = 9;
  localparam int STEP = LONE ? 8 - BIT : 7 - BIT;

  typedef logic signed [TW_W-1:0] twiddle_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Unit twiddles bypass the multipliers: none, plus one or minus one
  typedef enum logic [1:0] {
    UNIT_ZERO  = 2'b00,
    UNIT_PLUS  = 2'b01,
    UNIT_MINUS = 2'b11
  } unit_e;

  logic     [COUNT_W-1:0]                  count;

  index_t   [  LANES-1:0]                  index;
  logic     [  LANES-1:0][ 6:0]            octant_index;
  logic     [  LANES-1:0][14:0]            rom_cosine;
  logic     [  LANES-1:0][14:0]            rom_sine;
  twiddle_t [  LANES-1:0]                  twiddle_re;
  twiddle_t [  LANES-1:0]                  twiddle_im;
  unit_e    [  LANES-1:0]                  unit_re;
  unit_e    [  LANES-1:0]                  unit_im;
  logic     [  LANES-1:0]                  unit;

  // Pipeline registers
  logic                                    valid_q;
  logic                                    product_valid_q;
  logic                                    sum_valid_q;
  logic                                    out_valid_q;
  logic     [        1:0]                  scale_q;
  logic     [        1:0]                  product_scale_q;
  logic     [        1:0]                  sum_scale_q;
  logic     [  LANES-1:0][ 1:0][ IN_W-1:0] data_q;
  twiddle_t [  LANES-1:0]                  twiddle_re_q;
  twiddle_t [  LANES-1:0]                  twiddle_im_q;
  unit_e    [  LANES-1:0]                  unit_re_q;
  unit_e    [  LANES-1:0]                  unit_im_q;
  logic     [  LANES-1:0]                  unit_q;
  product_t [  LANES-1:0][ 3:0]            product_q;
  sum_t     [  LANES-1:0][ 1:0]            sum_q;
  sum_t     [  LANES-1:0][ 1:0]            rounded;
  logic     [  LANES-1:0][ 1:0][OUT_W-1:0] out_q;

  // ---------------------------------------------------------------------------
  // Beat position
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (in_valid) begin
      count <= count + 1'b1;
      if (short_wrap) count[COUNT_W-1] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddle lookup
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_lookup
    logic [POSITION_W-1:0] position;
    logic [           1:0] quadrant;
    logic [           6:0] residue;
    logic                  mirror;
    logic [          14:0] cosine;
    logic [          14:0] sine;

    assign position = {count, 2'(l)};

    // W_512 exponent of this position
    if (LONE) begin : g_lone
      assign index[l] = position[BIT] ? INDEX_W'(position[BIT-1:0]) << STEP : '0;
    end else begin : g_pair
      logic [BIT-1:0] inner;
      logic [    1:0] outer;
      logic [BIT+1:0] product;

      assign inner = position[BIT-1:0];
      assign outer = {position[BIT], position[BIT+1]};
      assign product = (outer[0] ? (BIT + 2)'(inner) : '0)
                     + (outer[1] ? (BIT + 2)'(inner) << 1 : '0);
      assign index[l] = INDEX_W'(product) << STEP;
    end

    // Octant folding
    assign quadrant        = index[l][8:7];
    assign residue         = index[l][6:0];
    assign mirror          = residue[6] && residue[5:0] != '0;
    assign octant_index[l] = mirror ? 7'd0 - residue : residue;
    assign unit[l]         = residue == '0;

    ks_fft_twiddle_rom u_rom (
      .index (octant_index[l]),
      .cosine(rom_cosine[l]),
      .sine  (rom_sine[l])
    );

    assign cosine = mirror ? rom_sine[l] : rom_cosine[l];
    assign sine   = mirror ? rom_cosine[l] : rom_sine[l];

    // W^(128 q + r) = (-j)^q (cos - j sin)
    always_comb begin
      case (quadrant)
        2'd0: begin
          twiddle_re[l] = TW_W'(cosine);
          twiddle_im[l] = -TW_W'(sine);
          unit_re[l]    = UNIT_PLUS;
          unit_im[l]    = UNIT_ZERO;
        end
        2'd1: begin
          twiddle_re[l] = -TW_W'(sine);
          twiddle_im[l] = -TW_W'(cosine);
          unit_re[l]    = UNIT_ZERO;
          unit_im[l]    = UNIT_MINUS;
        end
        2'd2: begin
          twiddle_re[l] = -TW_W'(cosine);
          twiddle_im[l] = TW_W'(sine);
          unit_re[l]    = UNIT_MINUS;
          unit_im[l]    = UNIT_ZERO;
        end
        default: begin
          twiddle_re[l] = TW_W'(sine);
          twiddle_im[l] = TW_W'(cosine);
          unit_re[l]    = UNIT_ZERO;
          unit_im[l]    = UNIT_PLUS;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline valids and scale
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= 1'b0;
      product_valid_q <= 1'b0;
      sum_valid_q     <= 1'b0;
      out_valid_q     <= 1'b0;
      scale_q         <= '0;
      product_scale_q <= '0;
      sum_scale_q     <= '0;
    end else begin
      valid_q         <= in_valid;
      product_valid_q <= valid_q;
      sum_valid_q     <= product_valid_q;
      out_valid_q     <= sum_valid_q;
      if (in_valid) scale_q <= in_scale;
      if (valid_q) product_scale_q <= scale_q;
      if (product_valid_q) sum_scale_q <= product_scale_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Operand register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (in_valid) begin
      data_q       <= in_data;
      twiddle_re_q <= twiddle_re;
      twiddle_im_q <= twiddle_im;
      unit_re_q    <= unit_re;
      unit_im_q    <= unit_im;
      unit_q       <= unit;
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  function automatic product_t unit_product(input logic [IN_W-1:0] value, input unit_e code);
    product_t extended;
    extended = PRODUCT_W'($signed(value)) <<< FRACTION;
    case (code)
      UNIT_PLUS:  return extended;
      UNIT_MINUS: return -extended;
      default:    return '0;
    endcase
  endfunction

  // Products are ac, bd, ad and bc for (a + jb)(c + jd)
  always_ff @(posedge clk) begin
    if (valid_q) begin
      for (int l = 0; l < LANES; l++) begin
        if (unit_q[l]) begin
          product_q[l][0] <= unit_product(data_q[l][0], unit_re_q[l]);
          product_q[l][1] <= unit_product(data_q[l][1], unit_im_q[l]);
          product_q[l][2] <= unit_product(data_q[l][0], unit_im_q[l]);
          product_q[l][3] <= unit_product(data_q[l][1], unit_re_q[l]);
        end else begin
          product_q[l][0] <= $signed(data_q[l][0]) * twiddle_re_q[l];
          product_q[l][1] <= $signed(data_q[l][1]) * twiddle_im_q[l];
          product_q[l][2] <= $signed(data_q[l][0]) * twiddle_im_q[l];
          product_q[l][3] <= $signed(data_q[l][1]) * twiddle_re_q[l];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      for (int l = 0; l < LANES; l++) begin
        sum_q[l][0] <= SUM_W'(product_q[l][0]) - SUM_W'(product_q[l][1]);
        sum_q[l][1] <= SUM_W'(product_q[l][2]) + SUM_W'(product_q[l][3]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding to nearest, ties to even
  // ---------------------------------------------------------------------------
  function automatic sum_t round_shift(input sum_t value, input logic [1:0] scale);
    int   shift;
    sum_t bias;
    shift = SHIFT + int'(scale);
    bias  = (sum_t'(1) <<< (shift - 1)) - sum_t'(1) + sum_t'(value[shift]);
    return (value + bias) >>> shift;
  endfunction

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rounded[l][0] = round_shift(sum_q[l][0], sum_scale_q);
      rounded[l][1] = round_shift(sum_q[l][1], sum_scale_q);
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      for (int l = 0; l < LANES; l++) begin
        out_q[l][0] <= rounded[l][0][OUT_W-1:0];
        out_q[l][1] <= rounded[l][1][OUT_W-1:0];
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_controls_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({in_valid, out_valid}));

  a_scale_known : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> !$isunknown(in_scale));

  // The formats are sized so that no rounded result leaves the output width
  for (genvar l = 0; l < LANES; l++) begin : g_range
    for (genvar c = 0; c < 2; c++) begin : g_part
      a_fits : assert property (@(posedge clk) disable iff (!rst_n)
        sum_valid_q |-> rounded[l][c] >= -(sum_t'(1) <<< (OUT_W - 1))
                     && rounded[l][c] < (sum_t'(1) <<< (OUT_W - 1)));
    end
  end
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
