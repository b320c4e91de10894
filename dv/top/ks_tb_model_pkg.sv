// =============================================================================
// ks_tb_model_pkg.sv
// Transmitter, channel and reference receiver classes
// =============================================================================
package ks_tb_model_pkg;

  import ks_pkg::*;

  `include "ks_tb_math.svh"
  `include "ks_tb_config.svh"
  `include "ks_tb_tx.svh"
  `include "ks_tb_channel.svh"
  `include "ks_tb_ref_rx.svh"

endpackage
