# filter blocks on the ring of a three by three grid, own logic in the middle cell, tap updates
# in a column to the right
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

set filters {}
set updates {}
foreach inst [$block getInsts] {
  set name [[$inst getMaster] getName]
  if { $name == "lds_skew_fir" } {
    lappend filters $inst
  } elseif { $name == "lds_skew_lms" } {
    lappend updates $inst
  }
}
set by_name {apply {{a b} { string compare [$a getName] [$b getName] }}}
set filters [lsort -command $by_name $filters]
set updates [lsort -command $by_name $updates]
if { [llength $filters] != 8 || [llength $updates] != 4 } {
  error "expected 8 filter and 4 tap update blocks"
}
set filter_w [[[lindex $filters 0] getMaster] getWidth]
set update_w [[[lindex $updates 0] getMaster] getWidth]

# equal channels between the columns and to the core edges
set gap [expr { ([$core dx] - 3 * $filter_w - $update_w) / 5 }]
set pitch [expr { $filter_w + $gap }]
set grid_y [expr { [$core yMin] + ([$core dy] - 3 * $filter_w - 2 * $gap) / 2 }]
set update_gap [expr { (3 * $filter_w + 2 * $gap - 4 * $update_w) / 3 }]
if { $gap < 10 * $dbu || $update_gap < 0 } {
  error "core too small for the blocks of lds_skew"
}

# An origin on a common multiple of the track pitches of M1 to M7 and of the site keeps the pins
# of every block on the tracks of the parent.
set step_x [expr { round(1.728 * $dbu) }]
set step_y [expr { round(8.640 * $dbu) }]
proc place_block { inst x y step_x step_y } {
  set x [expr { (($x + $step_x - 1) / $step_x) * $step_x }]
  set y [expr { (($y + $step_y - 1) / $step_y) * $step_y }]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
}

set cells {{0 0} {1 0} {2 0} {2 1} {2 2} {1 2} {0 2} {0 1}}
foreach inst $filters cell $cells {
  lassign $cell column row
  place_block $inst [expr { [$core xMin] + $gap + $column * $pitch }] \
    [expr { $grid_y + $row * $pitch }] $step_x $step_y
}

set index 0
foreach inst $updates {
  place_block $inst [expr { [$core xMin] + $gap + 3 * $pitch }] \
    [expr { $grid_y + $index * ($update_w + $update_gap) }] $step_x $step_y
  incr index
}
