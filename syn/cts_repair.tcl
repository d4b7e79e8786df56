# earliest flop of the clock tree
set_propagated_clock [all_clocks]
set reference ""
set earliest ""
# The clock pin of a routed block is left out, because the flops behind it sit further down its
# own clock tree, whose latency lies inside the block's timing model.
set blocks [split [string trim [expr { [info exists ::env(LDS_ABSTRACTS)] ? $::env(LDS_ABSTRACTS) : "" }]]]
foreach pin [all_registers -clock_pins] {
  if { [lsearch -exact $blocks [get_property [get_cells -of_objects $pin] ref_name]] >= 0 } {
    continue
  }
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
