# =============================================================================
# ks_ofdm_rx.sdc
# Receiver constraints at 96 MHz
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 10.4167

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.10 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The ADC interface, the APB master and the FEC block each keep 30% of the
# period on their side of a port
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

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# rst_n only clears the two reset synchronizer flops, and its release is
# retimed to clk by them, so its own recovery and removal are not timed
set_false_path -from [get_ports rst_n]

# test_mode is held while the clock runs and only forces the clock gates open
# for scan, so it has no functional path to time
set_false_path -from [get_ports test_mode]
