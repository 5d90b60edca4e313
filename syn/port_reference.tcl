# Port delays after clock tree synthesis

# Keep the path of the constraints, because the flow drops SDC_FILE from
# the environment of the clock tree step
set ::shn_constraint_file [file join [file dirname [file normalize [info script]]] constraint.sdc]

# Pick the flop of median latency at the slow corner and count every port
# delay from the clock at its clock pin. Macros are left out, because their
# clock pins sit on a separate branch of the tree.
proc shn_set_port_reference {} {
  set latencies {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_property [get_cells -of_objects $pin] ref_name]
    if {[string match DFF* $cell]} {
      lappend latencies [list [get_property $pin arrival_max_rise] $pin]
    }
  }
  if {[llength $latencies] == 0} {
    error "port_reference: no flop clock pins found"
  }
  set latencies [lsort -real -index 0 $latencies]
  set count [llength $latencies]
  set median [lindex $latencies [expr {$count / 2}]]
  set ::shn_port_reference [lindex $median 1]
  puts [format "port_reference: %s, latency %.1f ps (flops %d, %.1f to %.1f ps)" \
    [get_full_name $::shn_port_reference] [lindex $median 0] $count \
    [lindex $latencies 0 0] [lindex $latencies end 0]]

  # Read the constraints again with the reference, then propagate the clock
  # again to be safe, because the file defines it anew
  read_sdc $::shn_constraint_file
  set_propagated_clock [all_clocks]
}

# Set the reference now if the tree is built, or else just before the
# repair that follows clock tree synthesis
set propagated 0
foreach clock [all_clocks] {
  if {[get_property $clock is_propagated]} {
    set propagated 1
  }
}
if {$propagated} {
  if {![info exists ::shn_port_reference]} {
    shn_set_port_reference
  }
} elseif {![llength [info commands shn_repair_timing_before_reference]]} {
  rename repair_timing_helper shn_repair_timing_before_reference
  proc repair_timing_helper {args} {
    if {![info exists ::shn_port_reference]} {
      shn_set_port_reference
    }
    shn_repair_timing_before_reference {*}$args
  }
}
