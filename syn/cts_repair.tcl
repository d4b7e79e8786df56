# earliest flop of the clock tree
set_propagated_clock [all_clocks]
set reference ""
set earliest ""
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if { [string is double -strict $arrival] && ($earliest == "" || $arrival < $earliest) } {
    set earliest $arrival
    set reference $pin
  }
}
if { $reference == "" } {
  error "no clocked register pin to refer the port delays to"
}
puts "port delays refer to [get_full_name $reference] at $earliest ps"

# port delays again, from the clock at that pin
set ::lds_port_reference [get_full_name $reference]
# the flow drops SDC_FILE from the environment of this stage
read_sdc [file join [file dirname [info script]] constraints.sdc]
set_propagated_clock [all_clocks]

# stock repair, skipped in cts.tcl so that it sees the port delays above
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
