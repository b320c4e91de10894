# =============================================================================
# ks_unit.sdc
# Constraints of one unit laid out alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# A gated unit takes its gated clock port as the clock. The framer has both
# clk and clk_core, which are one clock at the top.
set clk_period 10.4167

set clock_ports [get_ports -quiet {clk clk_core}]

create_clock -name clk -period $clk_period $clock_ports
set_clock_uncertainty -setup 0.10 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The neighbours of a unit are not known here, so every port gets the same
# budget and the paths across units are timed in the whole design
set input_max  [expr {0.30 * $clk_period}]
set input_min  0.40
set output_max [expr {0.30 * $clk_period}]
set output_min -0.20

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]
