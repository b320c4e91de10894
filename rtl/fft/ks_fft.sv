// =============================================================================
// ks_fft.sv
// Run-time-size FFT with per-symbol block exponent
// =============================================================================
module ks_fft
  import ks_pkg::*;
#(
  parameter cfg_t CFG = CFG_NOBUF
) (
  input  logic        clk,
  input  logic        rst_n,
  // Only the size is read from the settings shared by every unit
  // verilator lint_off UNUSEDSIGNAL
  input  static_set_t static_set,
  // verilator lint_on UNUSEDSIGNAL
  input  logic        in_valid,
  input  frame_beat_t in_beat,
  output logic        out_valid,
  output fft_beat_t   out_beat,
  output logic        busy
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // Part widths at the outputs of the twiddle ranks. The fraction of each
  // depends on N so that one width serves every size.
  localparam int RANK_A_W = 19;
  localparam int RANK_B_W = 20;
  localparam int RANK_C_W = 21;
  localparam int RANK_D_W = 19;
  localparam int RADIX4_W = RANK_D_W + 2;

  // Input samples are moved up by this much when they skip rank A
  localparam int INPUT_ALIGN = 4;

  // Right shifts of the Q1.15 product sums
  localparam int RANK_A_SHIFT = 12;
  localparam int RANK_B_SHIFT = 16;
  localparam int RANK_C_SHIFT = 16;
  localparam int RANK_D_SHIFT = 16;

  localparam int OUT_FRACTION = 2;
  localparam int ROUNDED_W = RADIX4_W - OUT_FRACTION;

  localparam int META_DEPTH = 4;
  localparam int META_PTR_W = $clog2(META_DEPTH);
  localparam int META_COUNT_W = $clog2(META_DEPTH + 1);
  localparam int OCCUPANCY_W = 3;

  typedef logic [META_PTR_W-1:0] meta_ptr_t;
  typedef logic [META_COUNT_W-1:0] meta_count_t;
  typedef logic [OCCUPANCY_W-1:0] occupancy_t;
  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct packed {
    sym_desc_t        desc;
    logic [EXP_W-1:0] exponent;
  } meta_t;

  typedef logic signed [RADIX4_W-1:0] radix4_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  localparam rounded_t BIN_MAX = rounded_t'(2 ** (BIN_W - 1) - 1);
  localparam rounded_t BIN_MIN = -rounded_t'(2 ** (BIN_W - 1));

  // Peak thresholds of the exponent, 256 << k
  localparam int PEAK_LEVELS = 3;
  localparam int PEAK_FIRST_BIT = 8;

  // ---------------------------------------------------------------------------
  // Build checks
  // ---------------------------------------------------------------------------
  if (CFG.nmax != NMAX || CFG.sample_w != SAMPLE_W || CFG.bin_w != BIN_W) begin : g_cfg_check
    $error("ks_fft supports only the package sizes");
  end

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // Input and size
  logic                                             in_valid_q;
  frame_beat_t                                      in_beat_q;

  logic                                             size_512;
  logic                                             size_256;
  logic                                             size_128;
  logic                                             size_64;
  beat_t                                            last_beat;

  beat_t                                            in_count;

  // Exponent
  logic        [PEAK_LEVELS-1:0]                    beat_peak;
  logic        [PEAK_LEVELS-1:0]                    symbol_peak_q;
  logic        [PEAK_LEVELS-1:0]                    symbol_peak;
  logic        [      EXP_W-1:0]                    exponent;
  sym_desc_t                                        desc_q;

  // Symbol records
  meta_t                                            meta          [META_DEPTH];
  meta_ptr_t                                        write_ptr;
  meta_ptr_t                                        rank_ptr;
  meta_ptr_t                                        read_ptr;
  meta_count_t                                      meta_fill;
  meta_count_t                                      rank_fill;
  logic                                             meta_push;
  logic                                             rank_take;
  logic                                             meta_pop;

  occupancy_t                                       occupancy;

  // Datapath
  logic        [      LANES-1:0][1:0][SAMPLE_W-1:0] samples;
  logic        [      LANES-1:0][1:0][RANK_A_W-1:0] samples_7;
  logic        [      LANES-1:0][1:0][  RANK_A_W:0] samples_6;
  logic        [      LANES-1:0][1:0][RANK_B_W-1:0] samples_5;

  logic                                             s8_valid;
  logic        [      LANES-1:0][1:0][  SAMPLE_W:0] s8_data;
  logic                                             a_valid;
  logic        [      LANES-1:0][1:0][RANK_A_W-1:0] a_data;
  logic                                             s7_in_valid;
  logic        [      LANES-1:0][1:0][RANK_A_W-1:0] s7_in_data;
  logic                                             s7_valid;
  logic        [      LANES-1:0][1:0][  RANK_A_W:0] s7_data;
  logic                                             s6_in_valid;
  logic        [      LANES-1:0][1:0][  RANK_A_W:0] s6_in_data;
  logic                                             s6_valid;
  logic        [      LANES-1:0][1:0][RANK_A_W+1:0] s6_data;
  logic                                             b_valid;
  logic        [      LANES-1:0][1:0][RANK_B_W-1:0] b_data;
  logic                                             s5_in_valid;
  logic        [      LANES-1:0][1:0][RANK_B_W-1:0] s5_in_data;
  logic                                             s5_valid;
  logic        [      LANES-1:0][1:0][  RANK_B_W:0] s5_data;
  logic                                             s4_valid;
  logic        [      LANES-1:0][1:0][RANK_B_W+1:0] s4_data;
  logic                                             c_valid;
  logic        [      LANES-1:0][1:0][RANK_C_W-1:0] c_data;
  logic                                             s3_valid;
  logic        [      LANES-1:0][1:0][  RANK_C_W:0] s3_data;
  logic                                             s2_valid;
  logic        [      LANES-1:0][1:0][RANK_C_W+1:0] s2_data;
  logic        [            1:0]                    d_scale;
  beat_t                                            d_count;
  logic                                             d_valid;
  logic        [      LANES-1:0][1:0][RANK_D_W-1:0] d_data;
  logic                                             r4_valid;
  logic        [      LANES-1:0][1:0][RADIX4_W-1:0] r4_data;

  // Output
  beat_t                                            out_count;
  logic                                             out_valid_q;
  fft_beat_t                                        out_beat_q;
  meta_t                                            out_meta;
  bin_t        [      LANES-1:0]                    bin_lanes;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) in_beat_q <= in_beat;
  end

  // ---------------------------------------------------------------------------
  // Size
  // ---------------------------------------------------------------------------
  assign size_512 = static_set.log2n == 4'd9;
  assign size_256 = static_set.log2n == 4'd8;
  assign size_128 = static_set.log2n == 4'd7;
  assign size_64  = static_set.log2n == 4'd6;

  always_comb begin
    case (static_set.log2n)
      4'd9:    last_beat = beat_t'(NMAX / LANES - 1);
      4'd8:    last_beat = beat_t'(NMAX / 2 / LANES - 1);
      4'd7:    last_beat = beat_t'(NMAX / 4 / LANES - 1);
      default: last_beat = beat_t'(NMAX / 8 / LANES - 1);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= '0;
    end else if (in_valid_q) begin
      in_count <= in_count == last_beat ? '0 : in_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Block exponent
  // ---------------------------------------------------------------------------
  always_comb begin
    beat_peak = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [SAMPLE_W-1:0] part;
        logic        [SAMPLE_W-1:0] magnitude;
        part      = c == 0 ? in_beat_q.lane[l].i : in_beat_q.lane[l].q;
        magnitude = part < 0 ? SAMPLE_W'(-part) : SAMPLE_W'(part);
        for (int k = 0; k < PEAK_LEVELS; k++) begin
          if (magnitude >= SAMPLE_W'(1 << (PEAK_FIRST_BIT + k))) beat_peak[k] = 1'b1;
        end
      end
    end
  end

  assign symbol_peak = beat_peak | (in_beat_q.sop ? '0 : symbol_peak_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_peak_q <= '0;
    end else if (in_valid_q) begin
      symbol_peak_q <= symbol_peak;
    end
  end

  always_comb begin
    if (symbol_peak[2]) exponent = 2'd0;
    else if (symbol_peak[1]) exponent = 2'd1;
    else if (symbol_peak[0]) exponent = 2'd2;
    else exponent = 2'd3;
  end

  always_ff @(posedge clk) begin
    if (in_valid_q && in_beat_q.sop) desc_q <= in_beat_q.desc;
  end

  // ---------------------------------------------------------------------------
  // Symbol records
  // ---------------------------------------------------------------------------
  // Each record is written at the input's last beat, read by rank D for the
  // exponent and by the output for the beat fields, and freed at the output's
  // last beat.
  assign meta_push = in_valid_q && in_beat_q.eop;
  assign rank_take = s2_valid && d_count == last_beat;

  always_ff @(posedge clk) begin
    if (meta_push) meta[write_ptr] <= '{desc: desc_q, exponent: exponent};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      rank_ptr  <= '0;
      read_ptr  <= '0;
      meta_fill <= '0;
      rank_fill <= '0;
    end else begin
      if (meta_push) write_ptr <= write_ptr + 1'b1;
      if (rank_take) rank_ptr <= rank_ptr + 1'b1;
      if (meta_pop) read_ptr <= read_ptr + 1'b1;
      meta_fill <= meta_fill + meta_count_t'(meta_push) - meta_count_t'(meta_pop);
      rank_fill <= rank_fill + meta_count_t'(meta_push) - meta_count_t'(rank_take);
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + occupancy_t'(in_valid && in_beat.sop)
              - occupancy_t'(out_valid_q && out_beat_q.eop);
    end
  end

  assign busy = occupancy != '0;

  // ---------------------------------------------------------------------------
  // Stage inputs by size
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      samples[l][0] = in_beat_q.lane[l].i;
      samples[l][1] = in_beat_q.lane[l].q;
      for (int c = 0; c < 2; c++) begin
        samples_7[l][c] = RANK_A_W'($signed(samples[l][c])) <<< INPUT_ALIGN;
        samples_6[l][c] = (RANK_A_W + 1)'($signed(samples[l][c])) <<< INPUT_ALIGN;
        samples_5[l][c] = RANK_B_W'($signed(samples[l][c])) <<< INPUT_ALIGN;
      end
    end
  end

  assign s7_in_valid = size_512 ? a_valid : in_valid_q && size_256;
  assign s7_in_data  = size_512 ? a_data : samples_7;
  assign s6_in_valid = size_512 || size_256 ? s7_valid : in_valid_q && size_128;
  assign s6_in_data  = size_512 || size_256 ? s7_data : samples_6;
  assign s5_in_valid = size_64 ? in_valid_q : b_valid;
  assign s5_in_data  = size_64 ? samples_5 : b_data;

  // ---------------------------------------------------------------------------
  // Bits 8 to 6 of the sample index
  // ---------------------------------------------------------------------------
  ks_fft_stage #(
    .DEPTH(NMAX / 2 / LANES),
    .IN_W (SAMPLE_W)
  ) u_stage_8 (
    .clk      (clk),
    .rst_n    (rst_n),
    .rotate_en(1'b0),
    .in_valid (in_valid_q && size_512),
    .in_data  (samples),
    .out_valid(s8_valid),
    .out_data (s8_data)
  );

  ks_fft_twiddle #(
    .IN_W (SAMPLE_W + 1),
    .OUT_W(RANK_A_W),
    .SHIFT(RANK_A_SHIFT),
    .BIT  (8),
    .LONE (1'b1)
  ) u_rank_a (
    .clk       (clk),
    .rst_n     (rst_n),
    .short_wrap(1'b0),
    .in_valid  (s8_valid),
    .in_data   (s8_data),
    .in_scale  (2'd0),
    .out_valid (a_valid),
    .out_data  (a_data)
  );

  ks_fft_stage #(
    .DEPTH(NMAX / 4 / LANES),
    .IN_W (RANK_A_W)
  ) u_stage_7 (
    .clk      (clk),
    .rst_n    (rst_n),
    .rotate_en(1'b0),
    .in_valid (s7_in_valid),
    .in_data  (s7_in_data),
    .out_valid(s7_valid),
    .out_data (s7_data)
  );

  // At N=128 this stage is the lone radix-2 stage and takes no rotation
  ks_fft_stage #(
    .DEPTH(NMAX / 8 / LANES),
    .IN_W (RANK_A_W + 1)
  ) u_stage_6 (
    .clk      (clk),
    .rst_n    (rst_n),
    .rotate_en(!size_128),
    .in_valid (s6_in_valid),
    .in_data  (s6_in_data),
    .out_valid(s6_valid),
    .out_data (s6_data)
  );

  ks_fft_twiddle #(
    .IN_W (RANK_A_W + 2),
    .OUT_W(RANK_B_W),
    .SHIFT(RANK_B_SHIFT),
    .BIT  (6),
    .LONE (1'b0)
  ) u_rank_b (
    .clk       (clk),
    .rst_n     (rst_n),
    .short_wrap(size_128),
    .in_valid  (s6_valid),
    .in_data   (s6_data),
    .in_scale  (2'd0),
    .out_valid (b_valid),
    .out_data  (b_data)
  );

  // ---------------------------------------------------------------------------
  // Bits 5 and 4
  // ---------------------------------------------------------------------------
  ks_fft_stage #(
    .DEPTH(NMAX / 16 / LANES),
    .IN_W (RANK_B_W)
  ) u_stage_5 (
    .clk      (clk),
    .rst_n    (rst_n),
    .rotate_en(1'b0),
    .in_valid (s5_in_valid),
    .in_data  (s5_in_data),
    .out_valid(s5_valid),
    .out_data (s5_data)
  );

  ks_fft_stage #(
    .DEPTH(NMAX / 32 / LANES),
    .IN_W (RANK_B_W + 1)
  ) u_stage_4 (
    .clk      (clk),
    .rst_n    (rst_n),
    .rotate_en(1'b1),
    .in_valid (s5_valid),
    .in_data  (s5_data),
    .out_valid(s4_valid),
    .out_data (s4_data)
  );

  ks_fft_twiddle #(
    .IN_W (RANK_B_W + 2),
    .OUT_W(RANK_C_W),
    .SHIFT(RANK_C_SHIFT),
    .BIT  (4),
    .LONE (1'b0)
  ) u_rank_c (
    .clk       (clk),
    .rst_n     (rst_n),
    .short_wrap(1'b0),
    .in_valid  (s4_valid),
    .in_data   (s4_data),
    .in_scale  (2'd0),
    .out_valid (c_valid),
    .out_data  (c_data)
  );

  // ---------------------------------------------------------------------------
  // Bits 3 and 2
  // ---------------------------------------------------------------------------
  ks_fft_stage #(
    .DEPTH(NMAX / 64 / LANES),
    .IN_W (RANK_C_W)
  ) u_stage_3 (
    .clk      (clk),
    .rst_n    (rst_n),
    .rotate_en(1'b0),
    .in_valid (c_valid),
    .in_data  (c_data),
    .out_valid(s3_valid),
    .out_data (s3_data)
  );

  ks_fft_stage #(
    .DEPTH(NMAX / 128 / LANES),
    .IN_W (RANK_C_W + 1)
  ) u_stage_2 (
    .clk      (clk),
    .rst_n    (rst_n),
    .rotate_en(1'b1),
    .in_valid (s3_valid),
    .in_data  (s3_data),
    .out_valid(s2_valid),
    .out_data (s2_data)
  );

  // The whole symbol has entered before its first beat reaches rank D, so its
  // exponent is known here and is applied as an extra right shift.
  assign d_scale = 2'd3 - meta[rank_ptr].exponent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_count <= '0;
    end else if (s2_valid) begin
      d_count <= d_count == last_beat ? '0 : d_count + 1'b1;
    end
  end

  ks_fft_twiddle #(
    .IN_W (RANK_C_W + 2),
    .OUT_W(RANK_D_W),
    .SHIFT(RANK_D_SHIFT),
    .BIT  (2),
    .LONE (1'b0)
  ) u_rank_d (
    .clk       (clk),
    .rst_n     (rst_n),
    .short_wrap(1'b0),
    .in_valid  (s2_valid),
    .in_data   (s2_data),
    .in_scale  (d_scale),
    .out_valid (d_valid),
    .out_data  (d_data)
  );

  // ---------------------------------------------------------------------------
  // Bits 1 and 0 across the lanes
  // ---------------------------------------------------------------------------
  ks_fft_radix4 #(
    .IN_W(RANK_D_W)
  ) u_radix4 (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (d_valid),
    .in_data  (d_data),
    .out_valid(r4_valid),
    .out_data (r4_data)
  );

  // ---------------------------------------------------------------------------
  // Output rounding and saturation
  // ---------------------------------------------------------------------------
  // Rounding is to nearest with ties to even, as in the twiddle ranks
  function automatic logic [BIN_W-1:0] to_bin(input logic [RADIX4_W-1:0] value);
    radix4_t  bias;
    rounded_t rounded;
    bias    = radix4_t'(2 ** (OUT_FRACTION - 1) - 1) + radix4_t'(value[OUT_FRACTION]);
    rounded = rounded_t'((radix4_t'(value) + bias) >>> OUT_FRACTION);
    if (rounded > BIN_MAX) return BIN_MAX[BIN_W-1:0];
    if (rounded < BIN_MIN) return BIN_MIN[BIN_W-1:0];
    return rounded[BIN_W-1:0];
  endfunction

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      bin_lanes[l].i = to_bin(r4_data[l][0]);
      bin_lanes[l].q = to_bin(r4_data[l][1]);
    end
  end

  assign out_meta = meta[read_ptr];
  assign meta_pop = r4_valid && out_count == last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= r4_valid;
      if (r4_valid) out_count <= meta_pop ? '0 : out_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (r4_valid) begin
      out_beat_q.lane     <= bin_lanes;
      out_beat_q.beat     <= out_count;
      out_beat_q.sop      <= out_count == '0;
      out_beat_q.eop      <= meta_pop;
      out_beat_q.exponent <= out_meta.exponent;
      out_beat_q.desc     <= out_meta.desc;
    end
  end

  assign out_valid = out_valid_q;
  assign out_beat  = out_beat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  a_controls_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({in_valid, out_valid, busy}));

  a_size_legal : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> static_set.log2n inside {4'd6, 4'd7, 4'd8, 4'd9});

  a_size_stable : assert property (@(posedge clk) disable iff (!rst_n)
    busy || in_valid_q |=> $stable(static_set.log2n));

  a_input_sop : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_q |-> in_beat_q.sop == (in_count == '0));

  a_input_eop : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid_q |-> in_beat_q.eop == (in_count == last_beat));

  a_meta_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
    meta_push |-> meta_fill < meta_count_t'(META_DEPTH) || meta_pop);

  a_meta_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
    meta_pop |-> meta_fill != '0);

  a_exponent_known : assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid |-> rank_fill != '0);

  a_occupancy_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
    occupancy != '1);

  a_output_while_busy : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> busy);

  a_output_sop : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_beat.sop == (out_beat.beat == '0));

  a_output_eop : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_beat.eop == (out_beat.beat == last_beat));

  a_output_exponent_steady : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_beat.sop |-> $stable(out_beat.exponent) && $stable(out_beat.desc));

  a_idle_empty : assert property (@(posedge clk) disable iff (!rst_n)
    !busy && !in_valid_q |-> meta_fill == '0 && rank_fill == '0);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
