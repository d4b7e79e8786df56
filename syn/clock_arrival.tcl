# clock arrival at a register pin at one corner
proc lds_clock_arrival { pin corner } {
  sta::redirect_string_begin
  set failed [catch { report_arrival -scene $corner -digits 3 $pin } message]
  set text [sta::redirect_string_end]
  if { $failed } {
    error "no arrival at [get_full_name $pin]: $message"
  }
  if { ![regexp {\(clk \^\) r (\S+):} $text -> arrival] || ![string is double -strict $arrival] } {
    error "no rising clock arrival at [get_full_name $pin] at $corner: $text"
  }
  return $arrival
}

# Each clock pin of the unit with its arrival at every corner and the delay behind it to a flop.
# A routed block's flops sit further down its own clock tree, so its pin counts with the delay to
# its earliest flop that the block's own run measured (LDS_CLOCK_DELAYS, lines of module, corner
# and ps).
proc lds_clock_sinks { } {
  set delays [dict create]
  if { [info exists ::env(LDS_CLOCK_DELAYS)] && $::env(LDS_CLOCK_DELAYS) != "" } {
    set file [open $::env(LDS_CLOCK_DELAYS)]
    foreach line [split [read $file] "\n"] {
      if { [string trim $line] == "" } {
        continue
      }
      if { [llength $line] != 3 || ![string is double -strict [lindex $line 2]] } {
        error "unparsed line in $::env(LDS_CLOCK_DELAYS): $line"
      }
      dict set delays [lindex $line 0] [lindex $line 1] [lindex $line 2]
    }
    close $file
  }
  set blocks {}
  if { [info exists ::env(LDS_ABSTRACTS)] } {
    set blocks [split [string trim $::env(LDS_ABSTRACTS)]]
  }

  set sinks {}
  set clocked [dict create]
  foreach pin [all_registers -clock_pins] {
    set cell [get_cells -of_objects $pin]
    set master [get_property $cell ref_name]
    set block [expr { [lsearch -exact $blocks $master] >= 0 }]
    dict set clocked [get_full_name $cell] 1
    set times [dict create]
    foreach corner $::env(CORNERS) {
      set delay 0
      if { $block } {
        if { ![dict exists $delays $master $corner] } {
          error "no clock delay of block $master at $corner"
        }
        set delay [dict get $delays $master $corner]
      }
      dict set times $corner arrival [lds_clock_arrival $pin $corner]
      dict set times $corner flop [expr { [dict get $times $corner arrival] + $delay }]
    }
    lappend sinks [list $pin $times]
  }
  if { [llength $sinks] == 0 } {
    error "no clocked register pin"
  }

  # a block model without a clock-to-output arc would drop out of the list above unseen
  foreach cell [get_cells *] {
    if { [lsearch -exact $blocks [get_property $cell ref_name]] >= 0
      && ![dict exists $clocked [get_full_name $cell]] } {
      error "routed block [get_full_name $cell] has no register clock pin"
    }
  }
  return $sinks
}

# clock arrival at the earliest flop of the unit, at every corner
proc lds_earliest_flop { sinks } {
  set earliest [dict create]
  foreach sink $sinks {
    set times [lindex $sink 1]
    foreach corner $::env(CORNERS) {
      set flop [dict get $times $corner flop]
      if { ![dict exists $earliest $corner] || $flop < [dict get $earliest $corner] } {
        dict set earliest $corner $flop
      }
    }
  }
  return $earliest
}
