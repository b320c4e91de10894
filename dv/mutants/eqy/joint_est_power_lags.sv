// =============================================================================
// joint_est_power_lags.sv
// Power profile unit as the estimator reads it
// =============================================================================
module joint_est_power_lags
  import ks_pkg::*;
  import ks_joint_est_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 clear,
  input  logic                 in_valid,
  input  sample_t [ LANES-1:0] in_lanes,
  input  logic    [BEAT_W-1:0] in_beat,
  input  logic    [       3:0] log2n,
  output g_cplx_t [    LAGS:0] lag
);

  // The idle flag feeds only an assertion of the estimator, so it is left open
  ks_joint_est_power u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .in_valid(in_valid),
    .in_lanes(in_lanes),
    .in_beat (in_beat),
    .log2n   (log2n),
    .lag     (lag),
    .idle    ()
  );

endmodule
