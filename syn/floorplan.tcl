# =============================================================================
# floorplan.tcl
# Timing settings before placement
# =============================================================================

# Reset nets stay unbuffered until placement, so the timing repair of the
# floorplan step times data pins only
set ::sta_recovery_removal_checks_enabled 0
