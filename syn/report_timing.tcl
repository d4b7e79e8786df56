source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] clock_arrival.tcl]
load_design $::env(LDS_STAGE).odb $::env(LDS_STAGE).sdc

proc corner_slack { delay corner } {
  set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
  if { [llength $ends] == 0 } {
    return "unconstrained"
  }
  return [sta::format_time [[lindex $ends 0] slack] 1]
}

# parasitics
set routed [string match "6_*" $::env(LDS_STAGE)]
if { $routed } {
  set_propagated_clock [all_clocks]
  if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    estimate_parasitics -placement
  }
} else {
  # the reset net has no buffers before placement, so only data pins are timed here
  sta::set_recovery_removal_checks_enabled 0
}

# worst setup path at the signoff corner
set path_end [lindex [find_timing_paths -path_delay max -corner $::env(CORNER) \
  -group_path_count 1 -sort_by_slack] 0]
set start_pin "-"
set end_pin "-"
set slack "unconstrained"
set levels 0

if { $path_end != "" } {
  set slack [sta::format_time [$path_end slack] 1]
  set end_pin [get_full_name [$path_end pin]]
  set start_pin [get_full_name [get_property $path_end startpoint]]

  # pins run from the endpoint back to the startpoint and then along the clock tree
  set instances [dict create]
  foreach pin [[$path_end path] pins] {
    if { [get_full_name $pin] == $start_pin } {
      break
    }
    set instance [$pin instance]
    if { $instance != "NULL" && [get_full_name $instance] != "" } {
      dict set instances [get_full_name $instance] 1
    }
  }
  foreach name [dict keys $instances] {
    set prefix "$name/"
    set length [string length $prefix]
    if { ![string equal -length $length $prefix $start_pin]
      && ![string equal -length $length $prefix $end_pin] } {
      incr levels
    }
  }
}

# cells and area without fill, decap and tap cells
set block [ord::get_db_block]
set cells 0
set flops 0
set macros 0
set area 0.0
set abstracts [dict create]
foreach module [split [string trim [expr { [info exists ::env(LDS_ABSTRACTS)] ? $::env(LDS_ABSTRACTS) : "" }]]] {
  if { $module != "" } {
    dict set abstracts $module 0
  }
}

foreach instance [$block getInsts] {
  set master [$instance getMaster]
  set name [$master getName]
  if { [$master isFiller] || [string match "TAPCELL*" $name] || [string match "DECAP*" $name] } {
    continue
  }

  # blocks synthesized on their own are counted by their own runs
  if { [dict exists $abstracts $name] } {
    dict incr abstracts $name
    continue
  }
  incr cells
  if { [string match "DFF*" $name] } {
    incr flops
  }
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] * \
    [ord::dbu_to_microns [$master getHeight]] }]
}

# signal nets with two or more pins and no wire
set unrouted 0
if { $routed } {
  foreach net [$block getNets] {
    set pin_count [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { [$net getSigType] == "SIGNAL" && $pin_count > 1 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
}

set report [open $::env(LDS_REPORT) w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "stage $::env(LDS_STAGE)"
puts $report "corner $::env(CORNER)"
puts $report "period_ps [sta::format_time [[get_clocks clk] period] 1]"
puts $report "worst_setup_slack_ps $slack"
puts $report "startpoint $start_pin"
puts $report "endpoint $end_pin"
puts $report "logic_levels $levels"
foreach name $::env(CORNERS) {
  puts $report "setup_slack_ps_$name [corner_slack max $name]"
  puts $report "hold_slack_ps_$name [corner_slack min $name]"
}
puts $report "cells $cells"
puts $report "flops $flops"
puts $report "macros $macros"
puts $report "area_um2 [format %.1f $area]"
dict for {module count} $abstracts {
  puts $report "abstract $module $count"
}
if { $routed } {
  puts $report "unrouted_nets $unrouted"

  # the parent of a routed block refers its port delays to this flop
  dict for {corner flop} [lds_earliest_flop [lds_clock_sinks]] {
    puts $report "earliest_flop_ps_$corner [format %.1f $flop]"
  }

  # every shape of each supply, the pins of routed blocks and macros among them, joins the grid
  foreach net {VDD VSS} {
    if { [catch { check_power_grid -net $net } connected] } {
      set connected error
    }
    puts $report "power_grid_$net $connected"
  }
}
close $report

report_checks -path_delay max -corner $::env(CORNER) -group_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $::env(LDS_PATHS)
report_checks -path_delay min -corner $::env(CORNER) -group_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $::env(LDS_PATHS)
report_tns -digits 1 >> $::env(LDS_PATHS)
