// =============================================================================
// loopback.f
// Source list, model loopback
// =============================================================================
rtl/common/ks_pkg.sv
+incdir+dv/top
dv/top/ks_tb_model_pkg.sv
dv/top/tb_loopback.sv
