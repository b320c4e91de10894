// =============================================================================
// lint/verilator.vlt
// Lint waivers for Verilator
// =============================================================================
`verilator_config

// The package holds the sizes and types of every unit, and a build need not use each one
lint_off -rule UNUSEDPARAM -file "*rtl/common/ks_pkg.sv"

// The synchronizer's last flop is the asynchronous reset of the design it serves
lint_off -rule SYNCASYNCNET -file "*rtl/common/ks_reset_sync.sv"

// The flop limit is used only by units that instantiate a RAM wrapper
lint_off -rule UNUSEDPARAM -file "*rtl/common/ks_ram_pkg.sv" -match "*FLOP_BITS*"
