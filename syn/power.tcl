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
report_power -digits 4 > $out/power.txt

# Registers and macros keep their source names, so their power is summed by
# the unit that a name starts with. Cells that synthesis named itself cannot
# be assigned to a unit, and the group table of power.txt holds them.
set scene [sta::cmd_scene]
set sums [dict create]
set blocks [dict create]
# all_registers also returns the macros, which have clock pins, so each cell
# is taken once by its name
set seen [dict create]
foreach cell [all_registers -cells] {
  dict set seen [get_full_name $cell] $cell
}
foreach cell [get_cells * -filter "ref_name =~ RM_IHPSG13_*"] {
  dict set seen [get_full_name $cell] $cell
}
dict for {name cell} $seen {
  if {![regexp {^u_rx\.(u_[A-Za-z0-9_]+)} $name -> unit]} {
    set unit "(top)"
  }
  if {[string match RM_IHPSG13_* [get_property $cell ref_name]]} {
    set kind macros
  } else {
    set kind registers
  }
  set key "$unit $kind"
  lassign [sta::instance_power $cell $scene] internal switching leakage total

  # One level further down, for the largest consumers within a unit
  if {![regexp {^u_rx\.u_[A-Za-z0-9_]+\.([ug]_[^.]+)\.} $name -> block]} {
    set block "(own)"
  }
  set block_key "$unit $block"
  if {![dict exists $blocks $block_key]} {
    dict set blocks $block_key {0 0.0}
  }
  lassign [dict get $blocks $block_key] count sum_total
  dict set blocks $block_key [list [expr {$count + 1}] [expr {$sum_total + $total}]]

  if {![dict exists $sums $key]} {
    dict set sums $key {0 0.0 0.0 0.0 0.0}
  }
  lassign [dict get $sums $key] count sum_internal sum_switching sum_leakage sum_total
  dict set sums $key [list [expr {$count + 1}] [expr {$sum_internal + $internal}] \
    [expr {$sum_switching + $switching}] [expr {$sum_leakage + $leakage}] \
    [expr {$sum_total + $total}]]
}

set handle [open $out/units.txt w]
puts $handle [format "%-20s %-10s %9s %12s %12s %12s %12s" unit kind cells internal switching \
  leakage total]
foreach key [lsort [dict keys $sums]] {
  lassign $key unit kind
  lassign [dict get $sums $key] count internal switching leakage total
  puts $handle [format "%-20s %-10s %9d %12.4e %12.4e %12.4e %12.4e" $unit $kind $count \
    $internal $switching $leakage $total]
}
close $handle

set handle [open $out/blocks.txt w]
puts $handle [format "%-20s %-32s %9s %12s" unit block cells total]
foreach key [lsort [dict keys $blocks]] {
  lassign $key unit block
  lassign [dict get $blocks $key] count total
  puts $handle [format "%-20s %-32s %9d %12.4e" $unit $block $count $total]
}
close $handle
