// =============================================================================
// ks_front_end_control.sv
// Sample classes, blocks and packet freeze
// =============================================================================
module ks_front_end_control
  import ks_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     dc_train,
  input  logic                     agc_held,
  // verilator lint_off UNUSEDSIGNAL
  // Only the symbol size fields of the static settings are read here.
  input  static_set_t              static_set,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                     two_fp,
  input  logic                     det_valid,
  input  logic        [TIME_W-1:0] det_start,
  input  logic                     locked,
  input  logic                     framing,
  input  logic                     searching,
  input  logic                     false_alarm,
  input  logic                     det_dropped,
  input  logic                     power_step,
  input  logic                     power_wake,
  input  logic                     offset_wake,
  input  agc_state_e               agc_state,
  input  logic        [TIME_W-1:0] settle_stamp,
  input  logic                     out_valid,
  input  logic        [TIME_W-1:0] out_stamp,
  input  logic                     iq_apply,
  output logic                     idle,
  output logic                     block_end,
  output logic                     dc_commit,
  output logic                     dc_load,
  output logic                     iq_commit,
  output logic                     iq_load,
  output logic                     packet_frozen
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int MASK_SAMPLES = 256;
  localparam int SYMBOL_W = LOG2_NMAX + 3;
  localparam int DATA_GUARD = 16;

  typedef logic signed [TIME_W-1:0] elapsed_t;

  // ---------------------------------------------------------------------------
  // Data start of the confirmed packet
  // ---------------------------------------------------------------------------
  logic [SYMBOL_W-1:0] fft_len;
  logic [SYMBOL_W-1:0] prefix_len;
  logic [SYMBOL_W-1:0] data_offset;

  assign fft_len = SYMBOL_W'(1) << static_set.log2n;
  assign prefix_len = static_set.cp_quarter ? fft_len >> 2 : fft_len >> 3;
  // Data begin past the header's prefix, which the full-pilot symbol's
  // channel tail can reach, and past an early det_start
  assign data_offset = (two_fp ? (fft_len << 1) + (prefix_len << 1) : fft_len + prefix_len)
                     + SYMBOL_W'(DATA_GUARD);

  // ---------------------------------------------------------------------------
  // Packet freeze and data region
  // ---------------------------------------------------------------------------
  logic              framing_q;
  logic              searching_q;
  logic              frozen_q;
  logic              region_q;
  logic [TIME_W-1:0] data_start_q;
  logic              framing_end;
  logic              search_start;

  assign framing_end  = framing_q && !framing;
  assign search_start = searching && !searching_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_q    <= 1'b0;
      searching_q  <= 1'b0;
      frozen_q     <= 1'b0;
      region_q     <= 1'b0;
      data_start_q <= '0;
    end else begin
      framing_q   <= framing;
      searching_q <= searching;

      // A false alarm of a later search leaves a framed packet frozen
      if (det_valid) frozen_q <= 1'b1;
      else if (framing_end || (false_alarm && !framing) || power_step || det_dropped) begin
        frozen_q <= 1'b0;
      end

      if (det_valid) begin
        region_q     <= 1'b1;
        data_start_q <= det_start + TIME_W'(data_offset);
      end else if (framing_end || false_alarm || power_step || det_dropped || search_start) begin
        region_q <= 1'b0;
      end
    end
  end

  assign packet_frozen = frozen_q;

  // ---------------------------------------------------------------------------
  // Sample classes
  // ---------------------------------------------------------------------------
  logic agc_quiet;
  logic settled;
  logic quiet;
  logic offset;
  logic data_beat;
  logic dc_accept;
  logic iq_accept;

  assign agc_quiet = agc_state == AGC_OFF || agc_state == AGC_LISTEN || agc_held;
  assign settled   = elapsed_t'(out_stamp - settle_stamp) >= elapsed_t'(MASK_SAMPLES);
  // The DC loop does not wait for a low wake level, because an offset that is
  // not yet removed raises the level itself. The trigger keeps the training
  // out of its blocks instead.
  assign quiet     = !searching && !locked && !framing && agc_quiet && settled;
  // An offset large against the spread of the window triggers the lag-16
  // autocorrelation itself, so such beats are taken during a search too. A
  // training cannot raise its own mean that far.
  assign offset    = offset_wake && !locked && !framing && agc_quiet && settled;
  assign idle      = quiet && !power_wake;
  assign data_beat = region_q && elapsed_t'(out_stamp - data_start_q) >= 0;
  assign dc_accept = !frozen_q && (quiet || offset || dc_train);
  assign iq_accept = idle || data_beat;

  // ---------------------------------------------------------------------------
  // Blocks and look-ahead
  // ---------------------------------------------------------------------------
  // A clean block is held for one block and committed only if the block
  // after it is clean too, because the wake level and a trigger lag the first
  // samples of a training.
  logic block_first;
  logic dc_clean_q;
  logic iq_clean_q;
  logic dc_held_q;
  logic iq_held_q;
  logic dc_clean;
  logic iq_clean;

  assign block_first = out_stamp[7:2] == '0;
  assign block_end   = out_valid && out_stamp[7:2] == '1;
  assign dc_clean    = (block_first || dc_clean_q) && dc_accept;
  assign iq_clean    = (block_first || iq_clean_q) && iq_accept && !iq_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_clean_q <= 1'b0;
      iq_clean_q <= 1'b0;
      dc_held_q  <= 1'b0;
      iq_held_q  <= 1'b0;
    end else begin
      if (out_valid) begin
        dc_clean_q <= dc_clean;
        iq_clean_q <= iq_clean;
      end else if (iq_apply) begin
        iq_clean_q <= 1'b0;
      end

      if (block_end) begin
        dc_held_q <= dc_clean;
        iq_held_q <= iq_clean;
      end else if (iq_apply) begin
        iq_held_q <= 1'b0;
      end
    end
  end

  assign dc_commit = block_end && dc_held_q && dc_clean;
  assign dc_load   = block_end && dc_clean;
  assign iq_commit = block_end && iq_held_q && iq_clean;
  assign iq_load   = block_end && iq_clean;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
  // verilator lint_off SYNCASYNCNET
  // The disable conditions read the asynchronous reset as a sampled signal.
  a_commit_needs_load : assert property (@(posedge clk) disable iff (!rst_n)
    (dc_commit |-> dc_load) and (iq_commit |-> iq_load));

  a_no_commit_frozen : assert property (@(posedge clk) disable iff (!rst_n)
    frozen_q && out_valid |-> !dc_commit);

  a_idle_not_packet : assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> quiet && !locked && !framing && !power_wake);
  // verilator lint_on SYNCASYNCNET
  // verilog_format: on

endmodule
