// =============================================================================
// gating_buf.f
// Source list, gating comparison bench, buffered build
// =============================================================================
-f rtl/ks_ofdm_rx_buf.f
+define+KS_TB_BUFFERED
+incdir+dv/top
dv/top/ks_tb_if.sv
dv/top/ks_tb_model_pkg.sv
dv/top/ks_tb_pkg.sv
dv/top/tb_gating.sv
