// =============================================================================
// power.f
// Testbench list, switching activity of the no-buffer build
// =============================================================================
+incdir+dv/top
rtl/common/ks_pkg.sv
dv/top/ks_tb_if.sv
dv/top/ks_tb_model_pkg.sv
dv/top/ks_tb_pkg.sv
dv/gate/tb_power.sv
