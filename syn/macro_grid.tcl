# routed blocks of a parent on a regular grid, in the order of their instance names
set block [ord::get_db_block]
set core [$block getCoreArea]
set masters [split [string trim $::env(LDS_ABSTRACTS)]]

set insts {}
foreach inst [$block getInsts] {
  if { [lsearch -exact $masters [[$inst getMaster] getName]] >= 0 } {
    lappend insts $inst
  }
}
set insts [lsort -dictionary -command {apply {{a b} {
  string compare -nocase [$a getName] [$b getName]
}}} $insts]
set count [llength $insts]
if { $count == 0 } {
  error "no routed block to place"
}

set columns [expr {int(ceil(sqrt($count)))}]
set rows [expr {int(ceil(double($count) / $columns))}]
set width 0
set height 0
foreach inst $insts {
  set width [expr {max($width, [[$inst getMaster] getWidth])}]
  set height [expr {max($height, [[$inst getMaster] getHeight])}]
}

# An origin on a common multiple of the track pitches of M1 to M7 and of the site keeps the pins
# of every block on the tracks of the parent.
set dbu [$block getDbUnitsPerMicron]
set step_x [expr {round(1.728 * $dbu)}]
set step_y [expr {round(8.640 * $dbu)}]
set gap_x [expr {([$core dx] - $columns * $width) / ($columns + 1)}]
set gap_y [expr {([$core dy] - $rows * $height) / ($rows + 1)}]
if { $gap_x < $step_x || $gap_y < $step_y } {
  error "core too small for $columns x $rows blocks"
}

set index 0
foreach inst $insts {
  set column [expr {$index % $columns}]
  set row [expr {$index / $columns}]
  set x [expr {[$core xMin] + $gap_x + $column * ($width + $gap_x)}]
  set y [expr {[$core yMin] + $gap_y + $row * ($height + $gap_y)}]
  set x [expr {(($x + $step_x - 1) / $step_x) * $step_x}]
  set y [expr {(($y + $step_y - 1) / $step_y) * $step_y}]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  puts "block [$inst getName] at [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]"
  incr index
}
