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
# Clock insertion budget
# -----------------------------------------------------------------------------
# Every unit is laid out for a clock tree of 0.50 to 1.50 ns from its clock
# pin, and the registers of its neighbours are taken anywhere in that range.
# The budget sits on a virtual clock as a source latency, because a network
# latency on it is dropped once the real clock is propagated. The real clock
# takes the middle of the budget until its own tree is built.
set insertion_min 0.50
set insertion_max 1.50

create_clock -name clk_ext -period $clk_period
set_clock_latency -source -min $insertion_min [get_clocks clk_ext]
set_clock_latency -source -max $insertion_max [get_clocks clk_ext]
set_clock_latency [expr {($insertion_min + $insertion_max) / 2.0}] [get_clocks clk]
set_clock_uncertainty -setup 0.10 [get_clocks clk_ext]
set_clock_uncertainty -hold 0.05 [get_clocks clk_ext]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The neighbours of a unit are not known here, so every port gets the same
# budget against the neighbour's clock
set input_max  [expr {0.30 * $clk_period}]
set input_min  0.40
set output_max [expr {0.30 * $clk_period}]
set output_min -0.20

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk_ext $data_inputs
set_input_delay -min $input_min -clock clk_ext $data_inputs
set_output_delay -max $output_max -clock clk_ext [all_outputs]
set_output_delay -min $output_min -clock clk_ext [all_outputs]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]
