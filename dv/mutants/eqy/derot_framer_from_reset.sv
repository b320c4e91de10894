// =============================================================================
// derot_framer_from_reset.sv
// Framer held in reset for its first cycle
// =============================================================================
module derot_framer_from_reset
  import ks_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  static_set_t              static_set,
  input  logic                     in_valid,
  input  fe_beat_t                 in_beat,
  input  logic                     start,
  input  logic        [ CTX_W-1:0] start_ctx,
  input  sync_det_t                start_det,
  input  logic                     start_two_fp,
  input  logic                     stop,
  input  logic                     nsym_valid,
  input  logic        [NSYM_W-1:0] nsym,
  output logic                     framing,
  output logic                     out_valid,
  output frame_beat_t              out_beat
);

  // Both designs start from an arbitrary state, so the first cycle resets them
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  ks_derot_framer #(
    .CFG(CFG_NOBUF)
  ) u_dut (
    .clk         (clk),
    .clk_core    (clk),
    .rst_n       (rst_n && started),
    .test_mode   (1'b1),
    .corr_active (1'b1),
    .static_set  (static_set),
    .in_valid    (in_valid),
    .in_beat     (in_beat),
    .start       (start),
    .start_ctx   (start_ctx),
    .start_det   (start_det),
    .start_two_fp(start_two_fp),
    .stop        (stop),
    .nsym_valid  (nsym_valid),
    .nsym        (nsym),
    .framing     (framing),
    .out_valid   (out_valid),
    .out_beat    (out_beat)
  );

endmodule
