# =============================================================================
# port_check.tcl
# Registered and unregistered ports of one unit
# =============================================================================

foreach name {PORTS_TOP PORTS_NETLIST PORTS_LIBS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
}

foreach path $::env(PORTS_LIBS) {
  read_liberty $path
}
read_verilog $::env(PORTS_NETLIST)
link_design $::env(PORTS_TOP)

# Buffers and inverters count as wire
proc is_wire {cell} {
  string match {sg13g2_[bi][un][fv]_*} [get_property $cell ref_name]
}

# Cells of the cone other than its registers and its buffers
proc cone_logic {cells ends} {
  set registers {}
  foreach pin $ends {
    set name [get_full_name $pin]
    if {[string first / $name] >= 0} {
      dict set registers [string range $name 0 [expr {[string last / $name] - 1}]] 1
    }
  }
  set logic 0
  foreach cell $cells {
    set name [get_full_name $cell]
    if {$name eq "" || [dict exists $registers $name] || [is_wire $cell]} {
      continue
    }
    incr logic
  }
  return $logic
}

proc port_base {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} base
  return $base
}

# -----------------------------------------------------------------------------
# Bits
# -----------------------------------------------------------------------------
# An output is registered when only buffers lie between it and registers or
# macros. An input is read by registers alone when only buffers lie between
# it and register or macro pins. Clock, reset and test inputs are left out.
set skipped {clk clk_core rst_n test_mode}
set bits [dict create]
set examples [dict create]

# The first bit of a port that is not registered, with a start or end of its
# cone, for the reason
proc note_example {key port kind points} {
  global examples
  if {$kind in {logic through} && ![dict exists $examples $key]} {
    set names [lsort [lmap point $points {get_full_name $point}]]
    set ports [lsearch -all -inline -not $names */*]
    if {$kind eq "through" && [llength $ports] > 0} {
      set names $ports
    }
    dict set examples $key "[get_full_name $port] [lindex $names 0]"
  }
}

# A tie cell has no start, so the cone of a constant output begins at an
# output port
set outputs [dict create]
foreach port [get_ports -filter "direction == output"] {
  dict set outputs [get_full_name $port] 1
}

foreach port [get_ports -filter "direction == output"] {
  set starts {}
  foreach start [get_fanin -to $port -flat -startpoints_only] {
    if {![dict exists $outputs [get_full_name $start]]} {
      lappend starts $start
    }
  }
  set kind registered
  if {[llength $starts] == 0} {
    set kind constant
  } else {
    foreach start $starts {
      if {[string first / [get_full_name $start]] < 0} {
        set kind through
      }
    }
    if {$kind eq "registered" && [cone_logic [get_fanin -to $port -flat -only_cells] $starts] > 0} {
      set kind logic
    }
  }
  dict lappend bits "output [port_base $port]" $kind
  note_example "output [port_base $port]" $port $kind $starts
}

foreach port [get_ports -filter "direction == input"] {
  if {[get_full_name $port] in $skipped} {
    continue
  }
  set ends [get_fanout -from $port -flat -endpoints_only]
  set kind registered
  if {[llength $ends] == 0} {
    set kind unread
  } else {
    foreach end $ends {
      if {[string first / [get_full_name $end]] < 0} {
        set kind through
      }
    }
    if {$kind eq "registered" && [cone_logic [get_fanout -from $port -flat -only_cells] $ends] > 0} {
      set kind logic
    }
  }
  dict lappend bits "input [port_base $port]" $kind
  note_example "input [port_base $port]" $port $kind $ends
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# One line a port: direction, name, width, then the bits of each kind
dict for {key kinds} $bits {
  set counts {}
  foreach kind {registered constant unread logic through} {
    set count [llength [lsearch -all -exact $kinds $kind]]
    if {$count > 0} {
      lappend counts "$kind=$count"
    }
  }
  puts "port $key [llength $kinds] [join $counts { }]"
  if {[dict exists $examples $key]} {
    puts "example $key [dict get $examples $key]"
  }
}
