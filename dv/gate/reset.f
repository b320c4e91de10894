// =============================================================================
// reset.f
// Testbench list, netlist reset from unknown state
// =============================================================================
rtl/common/ks_pkg.sv
dv/top/ks_tb_if.sv
dv/gate/tb_gate_reset.sv
