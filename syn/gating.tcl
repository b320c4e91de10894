# =============================================================================
# gating.tcl
# Clock-gate enable checks at both corners
# =============================================================================

foreach name {GATING_TOP GATING_NETLIST GATING_SDC GATING_SLOW_LIBS GATING_FAST_LIBS GATING_CELL} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
}

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
define_corners slow fast
foreach path $::env(GATING_SLOW_LIBS) {
  read_liberty -corner slow $path
}
foreach path $::env(GATING_FAST_LIBS) {
  read_liberty -corner fast $path
}
read_verilog $::env(GATING_NETLIST)
link_design $::env(GATING_TOP)
read_sdc $::env(GATING_SDC)

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
# The enable pin of the integrated gate carries a setup and a hold arc to its
# clock pin, so the gating check is an ordinary path end. The test enable is
# a false path by the constraints.
set gates [get_cells * -filter "ref_name == $::env(GATING_CELL)"]
puts "gates [llength $gates]"
foreach gate $gates {
  set pin [get_pins [get_full_name $gate]/GATE]
  foreach corner {slow fast} {
    foreach delay {max min} {
      puts "check [get_full_name $gate] $corner $delay"
      report_checks -to $pin -path_delay $delay -corner $corner -format end
    }
  }
}
