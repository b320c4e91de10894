# =============================================================================
# route_check.tcl
# Flow hook after detailed routing
# =============================================================================

# The router's own wiring check finds opens by metal alone, which the DRC
# count of the detailed router does not show
set faults [check_wiring]

set handle [open $::env(REPORTS_DIR)/5_route_wiring.rpt w]
puts $handle "wiring_faults $faults"
close $handle
