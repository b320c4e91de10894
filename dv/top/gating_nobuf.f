// =============================================================================
// gating_nobuf.f
// Source list, gating comparison bench, no-buffer build
// =============================================================================
-f rtl/ks_ofdm_rx_nobuf.f
+incdir+dv/top
dv/top/ks_tb_if.sv
dv/top/ks_tb_model_pkg.sv
dv/top/ks_tb_pkg.sv
dv/top/tb_gating.sv
