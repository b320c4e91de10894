// =============================================================================
// ks_joint_est_pkg.sv
// Joint estimator types, widths and tables
// =============================================================================
package ks_joint_est_pkg;

  // ---------------------------------------------------------------------------
  // Sizes and widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ENGINE_LANES = 16;
  localparam int unsigned LANE_BITS = 4;
  localparam int unsigned CMUL_LATENCY = 3;
  localparam int unsigned IN_W = 18;
  localparam int unsigned LANE_W = IN_W + 5;
  localparam int unsigned OUT_W = 26;
  localparam int unsigned V_W = 18;
  localparam int unsigned H_W = 21;
  localparam int unsigned H_FRAC = 4;
  localparam int unsigned TW_W = 18;
  localparam int unsigned TW_FRAC = 16;
  localparam int unsigned COARSE_W = 14;
  localparam int unsigned COARSE_FRAC = 12;
  localparam int unsigned G_W = 42;
  localparam int unsigned G_FRAC = 4;
  localparam int unsigned T_W = 40;
  localparam int unsigned E_W = 43;
  localparam int unsigned PBAR_W = 19;
  localparam int unsigned PBAR_FRAC = 16;
  localparam int unsigned WLOG_MIN = 5;
  localparam int unsigned WLOG_MAX = 7;
  localparam int unsigned TAP_W = 8;
  localparam int unsigned LAGS = 4;
  localparam int unsigned UNKNOWNS = 4;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned TAP_SLOT = 2;
  localparam int unsigned CLASS_W = 4;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned SCALE_W = 5;
  localparam int unsigned LAG_SHIFT_W = 6;

  // Window placement. The projection scale keeps the whole energy of the
  // centre component under 2^32, so the span sums carry one bit above it.
  localparam int unsigned WINDOW_GUARD = 16;
  localparam int unsigned START_W = 6;
  localparam int unsigned CANDIDATES = 2 * WINDOW_GUARD + 1;
  localparam int unsigned SPAN_POWER_W = 2 * V_W;
  localparam int unsigned SPAN_SUM_W = 34;
  localparam int unsigned SPAN_INDEX_W = 5;

  // Shared multipliers of the combining, also used by the Gram path
  localparam int unsigned MUL_A_W = V_W + 3;
  localparam int unsigned MUL_B_W = PBAR_W;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W + 1;

  // Workspace banks, one per lane
  localparam int unsigned WS_BANKS = ENGINE_LANES;
  localparam int unsigned WS_BANK_W = LANE_BITS;
  localparam int unsigned WS_DEPTH = 64;
  localparam int unsigned WS_ADDR_W = 6;

  // The writer's read port keeps the eight-bank form of a bin, its XOR bank
  // and bits 8 to 3, and the top recovers the bin from the two
  localparam int unsigned BANK_W = 3;

  // Up to 10 Gram entries of the off-centre block and 4 of the centre column
  localparam int unsigned GRAM_ENTRIES = 14;
  localparam int unsigned GRAM_INDEX_W = 4;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [IN_W-1:0] im;
    logic signed [IN_W-1:0] re;
  } in_cplx_t;

  typedef struct packed {
    logic signed [OUT_W-1:0] im;
    logic signed [OUT_W-1:0] re;
  } out_cplx_t;

  typedef struct packed {
    logic signed [V_W-1:0] im;
    logic signed [V_W-1:0] re;
  } v_cplx_t;

  typedef struct packed {
    logic signed [H_W-1:0] im;
    logic signed [H_W-1:0] re;
  } h_cplx_t;

  typedef struct packed {
    logic signed [TW_W-1:0] im;
    logic signed [TW_W-1:0] re;
  } twiddle_t;

  typedef struct packed {
    logic signed [COARSE_W-1:0] im;
    logic signed [COARSE_W-1:0] re;
  } coarse_t;

  typedef struct packed {
    logic signed [G_W-1:0] im;
    logic signed [G_W-1:0] re;
  } g_cplx_t;

  typedef struct packed {
    logic signed [T_W-1:0] im;
    logic signed [T_W-1:0] re;
  } t_cplx_t;

  typedef struct packed {
    logic signed [PBAR_W-1:0] im;
    logic signed [PBAR_W-1:0] re;
  } pbar_t;

  // One element of a transform job as it travels through the engine
  typedef struct packed {
    logic               hpass;
    logic [SLOT_W-1:0]  slot;
    logic [CLASS_W-1:0] cls;
    logic               first;
    logic               last;
    logic [STEP_W-1:0]  step;
  } job_tag_t;

  // Groups of 16 taps beside the projection workspace
  typedef enum logic [1:0] {
    EDGE_LEFT = 2'd0,
    EDGE_RIGHT = 2'd1,
    EDGE_NOISE = 2'd2,
    EDGE_NOISE_HIGH = 2'd3
  } edge_side_e;

  typedef in_cplx_t [ENGINE_LANES-1:0] in_lanes_t;
  typedef out_cplx_t [ENGINE_LANES-1:0] out_lanes_t;
  typedef v_cplx_t [ENGINE_LANES-1:0] v_lanes_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // The bank of a workspace index is the XOR of its 4-bit digits. Any 16
  // indices that differ only in 4 consecutive bits fall in 16 different banks.
  function automatic logic [WS_BANK_W-1:0] ws_bank_of(input logic [8:0] index);
    return index[3:0] ^ index[7:4] ^ {3'b0, index[8]};
  endfunction

  // Sums of projection values, saturated back to V_W bits
  localparam int unsigned V_SUM_W = V_W + 2;

  function automatic logic signed [V_W-1:0] clip_v(input logic signed [V_SUM_W-1:0] value);
    if (value > V_SUM_W'((1 << (V_W - 1)) - 1)) return V_W'((1 << (V_W - 1)) - 1);
    if (value < -V_SUM_W'(1 << (V_W - 1))) return V_W'(-(1 << (V_W - 1)));
    return V_W'(value);
  endfunction

  // The noise sum of the window choice takes two groups of 16 taps from
  // N = 128 on and one at N = 64
  function automatic logic two_noise_groups(input logic [3:0] log2n);
    return log2n > 4'd6;
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(input logic [8:0] index);
    return index[2:0] ^ index[5:3] ^ index[8:6];
  endfunction

  function automatic logic [8:0] bin_of(input logic [BANK_W-1:0] bank, input logic [5:0] upper);
    return {upper, bank ^ upper[2:0] ^ upper[5:3]};
  endfunction

  function automatic logic [8:0] reverse_bits(input logic [8:0] value, input logic [3:0] width);
    logic [8:0] result;
    result = '0;
    for (int b = 0; b < 9; b++) begin
      if (b < int'(width)) result[int'(width)-1-b] = value[b];
    end
    return result;
  endfunction

  // round(2^16 sin(2 pi r / 512)), r = 0..128
  function automatic logic [16:0] quarter_sine(input logic [7:0] r);
    case (r)
      8'd0: quarter_sine = 17'd0;
      8'd1: quarter_sine = 17'd804;
      8'd2: quarter_sine = 17'd1608;
      8'd3: quarter_sine = 17'd2412;
      8'd4: quarter_sine = 17'd3216;
      8'd5: quarter_sine = 17'd4019;
      8'd6: quarter_sine = 17'd4821;
      8'd7: quarter_sine = 17'd5623;
      8'd8: quarter_sine = 17'd6424;
      8'd9: quarter_sine = 17'd7224;
      8'd10: quarter_sine = 17'd8022;
      8'd11: quarter_sine = 17'd8820;
      8'd12: quarter_sine = 17'd9616;
      8'd13: quarter_sine = 17'd10411;
      8'd14: quarter_sine = 17'd11204;
      8'd15: quarter_sine = 17'd11996;
      8'd16: quarter_sine = 17'd12785;
      8'd17: quarter_sine = 17'd13573;
      8'd18: quarter_sine = 17'd14359;
      8'd19: quarter_sine = 17'd15143;
      8'd20: quarter_sine = 17'd15924;
      8'd21: quarter_sine = 17'd16703;
      8'd22: quarter_sine = 17'd17479;
      8'd23: quarter_sine = 17'd18253;
      8'd24: quarter_sine = 17'd19024;
      8'd25: quarter_sine = 17'd19792;
      8'd26: quarter_sine = 17'd20557;
      8'd27: quarter_sine = 17'd21320;
      8'd28: quarter_sine = 17'd22078;
      8'd29: quarter_sine = 17'd22834;
      8'd30: quarter_sine = 17'd23586;
      8'd31: quarter_sine = 17'd24335;
      8'd32: quarter_sine = 17'd25080;
      8'd33: quarter_sine = 17'd25821;
      8'd34: quarter_sine = 17'd26558;
      8'd35: quarter_sine = 17'd27291;
      8'd36: quarter_sine = 17'd28020;
      8'd37: quarter_sine = 17'd28745;
      8'd38: quarter_sine = 17'd29466;
      8'd39: quarter_sine = 17'd30182;
      8'd40: quarter_sine = 17'd30893;
      8'd41: quarter_sine = 17'd31600;
      8'd42: quarter_sine = 17'd32303;
      8'd43: quarter_sine = 17'd33000;
      8'd44: quarter_sine = 17'd33692;
      8'd45: quarter_sine = 17'd34380;
      8'd46: quarter_sine = 17'd35062;
      8'd47: quarter_sine = 17'd35738;
      8'd48: quarter_sine = 17'd36410;
      8'd49: quarter_sine = 17'd37076;
      8'd50: quarter_sine = 17'd37736;
      8'd51: quarter_sine = 17'd38391;
      8'd52: quarter_sine = 17'd39040;
      8'd53: quarter_sine = 17'd39683;
      8'd54: quarter_sine = 17'd40320;
      8'd55: quarter_sine = 17'd40951;
      8'd56: quarter_sine = 17'd41576;
      8'd57: quarter_sine = 17'd42194;
      8'd58: quarter_sine = 17'd42806;
      8'd59: quarter_sine = 17'd43412;
      8'd60: quarter_sine = 17'd44011;
      8'd61: quarter_sine = 17'd44604;
      8'd62: quarter_sine = 17'd45190;
      8'd63: quarter_sine = 17'd45769;
      8'd64: quarter_sine = 17'd46341;
      8'd65: quarter_sine = 17'd46906;
      8'd66: quarter_sine = 17'd47464;
      8'd67: quarter_sine = 17'd48015;
      8'd68: quarter_sine = 17'd48559;
      8'd69: quarter_sine = 17'd49095;
      8'd70: quarter_sine = 17'd49624;
      8'd71: quarter_sine = 17'd50146;
      8'd72: quarter_sine = 17'd50660;
      8'd73: quarter_sine = 17'd51166;
      8'd74: quarter_sine = 17'd51665;
      8'd75: quarter_sine = 17'd52156;
      8'd76: quarter_sine = 17'd52639;
      8'd77: quarter_sine = 17'd53114;
      8'd78: quarter_sine = 17'd53581;
      8'd79: quarter_sine = 17'd54040;
      8'd80: quarter_sine = 17'd54491;
      8'd81: quarter_sine = 17'd54934;
      8'd82: quarter_sine = 17'd55368;
      8'd83: quarter_sine = 17'd55794;
      8'd84: quarter_sine = 17'd56212;
      8'd85: quarter_sine = 17'd56621;
      8'd86: quarter_sine = 17'd57022;
      8'd87: quarter_sine = 17'd57414;
      8'd88: quarter_sine = 17'd57798;
      8'd89: quarter_sine = 17'd58172;
      8'd90: quarter_sine = 17'd58538;
      8'd91: quarter_sine = 17'd58896;
      8'd92: quarter_sine = 17'd59244;
      8'd93: quarter_sine = 17'd59583;
      8'd94: quarter_sine = 17'd59914;
      8'd95: quarter_sine = 17'd60235;
      8'd96: quarter_sine = 17'd60547;
      8'd97: quarter_sine = 17'd60851;
      8'd98: quarter_sine = 17'd61145;
      8'd99: quarter_sine = 17'd61429;
      8'd100: quarter_sine = 17'd61705;
      8'd101: quarter_sine = 17'd61971;
      8'd102: quarter_sine = 17'd62228;
      8'd103: quarter_sine = 17'd62476;
      8'd104: quarter_sine = 17'd62714;
      8'd105: quarter_sine = 17'd62943;
      8'd106: quarter_sine = 17'd63162;
      8'd107: quarter_sine = 17'd63372;
      8'd108: quarter_sine = 17'd63572;
      8'd109: quarter_sine = 17'd63763;
      8'd110: quarter_sine = 17'd63944;
      8'd111: quarter_sine = 17'd64115;
      8'd112: quarter_sine = 17'd64277;
      8'd113: quarter_sine = 17'd64429;
      8'd114: quarter_sine = 17'd64571;
      8'd115: quarter_sine = 17'd64704;
      8'd116: quarter_sine = 17'd64827;
      8'd117: quarter_sine = 17'd64940;
      8'd118: quarter_sine = 17'd65043;
      8'd119: quarter_sine = 17'd65137;
      8'd120: quarter_sine = 17'd65220;
      8'd121: quarter_sine = 17'd65294;
      8'd122: quarter_sine = 17'd65358;
      8'd123: quarter_sine = 17'd65413;
      8'd124: quarter_sine = 17'd65457;
      8'd125: quarter_sine = 17'd65492;
      8'd126: quarter_sine = 17'd65516;
      8'd127: quarter_sine = 17'd65531;
      8'd128: quarter_sine = 17'd65536;
      default: quarter_sine = 17'd0;
    endcase
  endfunction

  // exp(+j 2 pi index / 512) in Q2.16. Each quadrant is folded at its
  // middle, so the two table reads cover 65 entries each.
  function automatic twiddle_t twiddle(input logic [8:0] index);
    logic        [     7:0] r;
    logic        [     7:0] near;
    logic signed [TW_W-1:0] low;
    logic signed [TW_W-1:0] high;
    logic signed [TW_W-1:0] sine;
    logic signed [TW_W-1:0] cosine;
    twiddle_t               result;
    r      = {1'b0, index[6:0]};
    near   = index[6] ? 8'd128 - r : r;
    low    = TW_W'(quarter_sine(near));
    high   = TW_W'(quarter_sine(8'd128 - near));
    sine   = index[6] ? high : low;
    cosine = index[6] ? low : high;
    case (index[8:7])
      2'd0: begin
        result.re = cosine;
        result.im = sine;
      end
      2'd1: begin
        result.re = -sine;
        result.im = cosine;
      end
      2'd2: begin
        result.re = -cosine;
        result.im = -sine;
      end
      default: begin
        result.re = sine;
        result.im = -cosine;
      end
    endcase
    return result;
  endfunction

  // round(2^12 sin(2 pi r / 512)), r = 0..128
  function automatic logic [12:0] coarse_sine(input logic [7:0] r);
    case (r)
      8'd0: coarse_sine = 13'd0;
      8'd1: coarse_sine = 13'd50;
      8'd2: coarse_sine = 13'd101;
      8'd3: coarse_sine = 13'd151;
      8'd4: coarse_sine = 13'd201;
      8'd5: coarse_sine = 13'd251;
      8'd6: coarse_sine = 13'd301;
      8'd7: coarse_sine = 13'd351;
      8'd8: coarse_sine = 13'd401;
      8'd9: coarse_sine = 13'd451;
      8'd10: coarse_sine = 13'd501;
      8'd11: coarse_sine = 13'd551;
      8'd12: coarse_sine = 13'd601;
      8'd13: coarse_sine = 13'd651;
      8'd14: coarse_sine = 13'd700;
      8'd15: coarse_sine = 13'd750;
      8'd16: coarse_sine = 13'd799;
      8'd17: coarse_sine = 13'd848;
      8'd18: coarse_sine = 13'd897;
      8'd19: coarse_sine = 13'd946;
      8'd20: coarse_sine = 13'd995;
      8'd21: coarse_sine = 13'd1044;
      8'd22: coarse_sine = 13'd1092;
      8'd23: coarse_sine = 13'd1141;
      8'd24: coarse_sine = 13'd1189;
      8'd25: coarse_sine = 13'd1237;
      8'd26: coarse_sine = 13'd1285;
      8'd27: coarse_sine = 13'd1332;
      8'd28: coarse_sine = 13'd1380;
      8'd29: coarse_sine = 13'd1427;
      8'd30: coarse_sine = 13'd1474;
      8'd31: coarse_sine = 13'd1521;
      8'd32: coarse_sine = 13'd1567;
      8'd33: coarse_sine = 13'd1614;
      8'd34: coarse_sine = 13'd1660;
      8'd35: coarse_sine = 13'd1706;
      8'd36: coarse_sine = 13'd1751;
      8'd37: coarse_sine = 13'd1797;
      8'd38: coarse_sine = 13'd1842;
      8'd39: coarse_sine = 13'd1886;
      8'd40: coarse_sine = 13'd1931;
      8'd41: coarse_sine = 13'd1975;
      8'd42: coarse_sine = 13'd2019;
      8'd43: coarse_sine = 13'd2062;
      8'd44: coarse_sine = 13'd2106;
      8'd45: coarse_sine = 13'd2149;
      8'd46: coarse_sine = 13'd2191;
      8'd47: coarse_sine = 13'd2234;
      8'd48: coarse_sine = 13'd2276;
      8'd49: coarse_sine = 13'd2317;
      8'd50: coarse_sine = 13'd2359;
      8'd51: coarse_sine = 13'd2399;
      8'd52: coarse_sine = 13'd2440;
      8'd53: coarse_sine = 13'd2480;
      8'd54: coarse_sine = 13'd2520;
      8'd55: coarse_sine = 13'd2559;
      8'd56: coarse_sine = 13'd2598;
      8'd57: coarse_sine = 13'd2637;
      8'd58: coarse_sine = 13'd2675;
      8'd59: coarse_sine = 13'd2713;
      8'd60: coarse_sine = 13'd2751;
      8'd61: coarse_sine = 13'd2788;
      8'd62: coarse_sine = 13'd2824;
      8'd63: coarse_sine = 13'd2861;
      8'd64: coarse_sine = 13'd2896;
      8'd65: coarse_sine = 13'd2932;
      8'd66: coarse_sine = 13'd2967;
      8'd67: coarse_sine = 13'd3001;
      8'd68: coarse_sine = 13'd3035;
      8'd69: coarse_sine = 13'd3068;
      8'd70: coarse_sine = 13'd3102;
      8'd71: coarse_sine = 13'd3134;
      8'd72: coarse_sine = 13'd3166;
      8'd73: coarse_sine = 13'd3198;
      8'd74: coarse_sine = 13'd3229;
      8'd75: coarse_sine = 13'd3260;
      8'd76: coarse_sine = 13'd3290;
      8'd77: coarse_sine = 13'd3320;
      8'd78: coarse_sine = 13'd3349;
      8'd79: coarse_sine = 13'd3378;
      8'd80: coarse_sine = 13'd3406;
      8'd81: coarse_sine = 13'd3433;
      8'd82: coarse_sine = 13'd3461;
      8'd83: coarse_sine = 13'd3487;
      8'd84: coarse_sine = 13'd3513;
      8'd85: coarse_sine = 13'd3539;
      8'd86: coarse_sine = 13'd3564;
      8'd87: coarse_sine = 13'd3588;
      8'd88: coarse_sine = 13'd3612;
      8'd89: coarse_sine = 13'd3636;
      8'd90: coarse_sine = 13'd3659;
      8'd91: coarse_sine = 13'd3681;
      8'd92: coarse_sine = 13'd3703;
      8'd93: coarse_sine = 13'd3724;
      8'd94: coarse_sine = 13'd3745;
      8'd95: coarse_sine = 13'd3765;
      8'd96: coarse_sine = 13'd3784;
      8'd97: coarse_sine = 13'd3803;
      8'd98: coarse_sine = 13'd3822;
      8'd99: coarse_sine = 13'd3839;
      8'd100: coarse_sine = 13'd3857;
      8'd101: coarse_sine = 13'd3873;
      8'd102: coarse_sine = 13'd3889;
      8'd103: coarse_sine = 13'd3905;
      8'd104: coarse_sine = 13'd3920;
      8'd105: coarse_sine = 13'd3934;
      8'd106: coarse_sine = 13'd3948;
      8'd107: coarse_sine = 13'd3961;
      8'd108: coarse_sine = 13'd3973;
      8'd109: coarse_sine = 13'd3985;
      8'd110: coarse_sine = 13'd3996;
      8'd111: coarse_sine = 13'd4007;
      8'd112: coarse_sine = 13'd4017;
      8'd113: coarse_sine = 13'd4027;
      8'd114: coarse_sine = 13'd4036;
      8'd115: coarse_sine = 13'd4044;
      8'd116: coarse_sine = 13'd4052;
      8'd117: coarse_sine = 13'd4059;
      8'd118: coarse_sine = 13'd4065;
      8'd119: coarse_sine = 13'd4071;
      8'd120: coarse_sine = 13'd4076;
      8'd121: coarse_sine = 13'd4081;
      8'd122: coarse_sine = 13'd4085;
      8'd123: coarse_sine = 13'd4088;
      8'd124: coarse_sine = 13'd4091;
      8'd125: coarse_sine = 13'd4093;
      8'd126: coarse_sine = 13'd4095;
      8'd127: coarse_sine = 13'd4096;
      8'd128: coarse_sine = 13'd4096;
      default: coarse_sine = 13'd0;
    endcase
  endfunction

  // exp(+j 2 pi index / 512) in Q2.12, for sums whose errors average out
  function automatic coarse_t coarse_twiddle(input logic [8:0] index);
    logic        [         7:0] r;
    logic        [         7:0] near;
    logic signed [COARSE_W-1:0] low;
    logic signed [COARSE_W-1:0] high;
    logic signed [COARSE_W-1:0] sine;
    logic signed [COARSE_W-1:0] cosine;
    coarse_t                    result;
    r      = {1'b0, index[6:0]};
    near   = index[6] ? 8'd128 - r : r;
    low    = COARSE_W'(coarse_sine(near));
    high   = COARSE_W'(coarse_sine(8'd128 - near));
    sine   = index[6] ? high : low;
    cosine = index[6] ? low : high;
    case (index[8:7])
      2'd0: begin
        result.re = cosine;
        result.im = sine;
      end
      2'd1: begin
        result.re = -sine;
        result.im = cosine;
      end
      2'd2: begin
        result.re = -cosine;
        result.im = -sine;
      end
      default: begin
        result.re = sine;
        result.im = -cosine;
      end
    endcase
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Estimate checks
  // ---------------------------------------------------------------------------
  // Pivots under 2^-PIVOT_FRACTION_LOG of the largest diagonal entry fall back
  localparam int unsigned PIVOT_FRACTION_LOG = 4;

  // Mean sample power, LSB^2
  localparam int unsigned SYMBOL_FLOOR = 16;

  // Mean channel power over the occupied subcarriers, FFT units^2
  localparam int unsigned CHANNEL_FLOOR = 16;

endpackage
