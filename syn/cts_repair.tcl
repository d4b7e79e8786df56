source [file join [file dirname [info script]] clock_arrival.tcl]

# earliest flop of the clock tree
set_propagated_clock [all_clocks]
set sinks [lds_clock_sinks]
set earliest [lds_earliest_flop $sinks]

# The SDC holds one delay for every corner, so the reference is a clock pin and an offset that
# puts it at the earliest flop at one corner and no later at the others. Of all clock pins the
# one that leaves the smallest gap at the other corners is taken.
set reference ""
foreach sink $sinks {
  lassign $sink pin times
  set offset ""
  foreach corner $::env(CORNERS) {
    set gap [expr { [dict get $earliest $corner] - [dict get $times $corner arrival] }]
    if { $offset == "" || $gap < $offset } {
      set offset $gap
    }
  }
  set residual 0
  foreach corner $::env(CORNERS) {
    set residual [expr { max($residual, [dict get $earliest $corner] - \
      [dict get $times $corner arrival] - $offset) }]
  }
  if { $reference == "" || $residual < $best_residual } {
    set reference $pin
    set best_offset $offset
    set best_residual $residual
    set best_times $times
  }
}
puts "port delays refer to [get_full_name $reference] plus [format %.1f $best_offset] ps"
foreach corner $::env(CORNERS) {
  puts [format "  %s: earliest flop at %.1f ps, reference at %.1f ps" $corner \
    [dict get $earliest $corner] [expr { [dict get $best_times $corner arrival] + $best_offset }]]
}

# port delays again, from the clock at that pin plus the offset
set ::lds_port_reference [get_full_name $reference]
set ::lds_port_offset $best_offset
# the flow drops SDC_FILE from the environment of this stage
read_sdc [file join [file dirname [info script]] constraints.sdc]
set_propagated_clock [all_clocks]

# stock repair, skipped in cts.tcl so that it sees the port delays above
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
