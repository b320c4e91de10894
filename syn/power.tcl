# =============================================================================
# power.tcl
# Power of a netlist from simulated switching activity
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
foreach name {POWER_TOP POWER_NETLIST POWER_SDC POWER_LIBS POWER_VCD POWER_SCOPE POWER_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
}
set out $::env(POWER_OUT)

foreach path $::env(POWER_LIBS) {
  read_liberty $path
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

# -----------------------------------------------------------------------------
# Activity
# -----------------------------------------------------------------------------
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)
report_activity_annotation > $out/annotation.txt

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_power > $out/power.txt
report_power -highest_power_instances 25 > $out/highest.txt

# Registers and macros carry their source names, so power is summed by the
# unit that a name starts with. Cells that synthesis named itself are counted
# apart, because their unit cannot be told from the name.
set scene [sta::cmd_scene]
set sums [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[regexp {^u_rx\.(u_[A-Za-z0-9_]+)} $name -> unit]} {
  } elseif {[string match {_*_} $name]} {
    set unit "(unnamed)"
  } else {
    set unit "(top)"
  }
  lassign [sta::instance_power $cell $scene] internal switching leakage total
  if {![dict exists $sums $unit]} {
    dict set sums $unit {0 0.0 0.0 0.0 0.0}
  }
  lassign [dict get $sums $unit] count sum_internal sum_switching sum_leakage sum_total
  dict set sums $unit [list [expr {$count + 1}] [expr {$sum_internal + $internal}] \
    [expr {$sum_switching + $switching}] [expr {$sum_leakage + $leakage}] \
    [expr {$sum_total + $total}]]
}

set handle [open $out/units.txt w]
puts $handle [format "%-24s %9s %12s %12s %12s %12s" unit cells internal switching leakage total]
foreach unit [lsort [dict keys $sums]] {
  lassign [dict get $sums $unit] count internal switching leakage total
  puts $handle [format "%-24s %9d %12.4e %12.4e %12.4e %12.4e" $unit $count $internal \
    $switching $leakage $total]
}
close $handle
