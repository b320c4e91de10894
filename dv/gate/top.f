// =============================================================================
// top.f
// Testbench list, top-level test on a netlist
// =============================================================================
+incdir+dv/top
rtl/common/ks_pkg.sv
dv/top/ks_tb_if.sv
dv/top/ks_tb_model_pkg.sv
dv/top/ks_tb_pkg.sv
dv/top/tb_top.sv
