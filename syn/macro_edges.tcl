# Register-file macros in columns along the west and east core edges, pins toward the core

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]

# Macro corners go on a 2.16 um grid in y, where the M4 tracks of the pins (0.048 um) and the rows
# (0.27 um) line up, and each pin column is centred on an M5 track
set row_grid [expr {round(2.16 * $dbu)}]
set track [expr {round(0.048 * $dbu)}]
set pin_width [expr {round(0.024 * $dbu)}]
set gap [expr {round(2.16 * $dbu)}]
set channel [expr {round(12.0 * $dbu)}]

proc snap_up {value grid} {
  return [expr {(($value + $grid - 1) / $grid) * $grid}]
}

proc snap_down {value grid} {
  return [expr {($value / $grid) * $grid}]
}

# Macros in name order, so that the tiles of one RAM stay together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lmap entry [lsort -dictionary -index 0 $macros] { lindex $entry 1 }]

if {[llength $macros] > 0} {
  set master [[lindex $macros 0] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set core_bottom [snap_up [$core yMin] $row_grid]
  set core_top [$core yMax]

  # Macros stack at a pitch on the same grid, so that every one of them has its pins on tracks
  set pitch [snap_up [expr {$height + $gap}] $row_grid]
  set per_column [expr {($core_top - $core_bottom + $pitch - $height) / $pitch}]
  if {$per_column < 1} {
    error "macro_edges: the core is lower than one macro"
  }

  # Columns alternate east and west, outer ones first. An inner column stands a channel's width
  # inside the outer one, whose pins reach the core over it on M5 and M6.
  set columns [expr {([llength $macros] + $per_column - 1) / $per_column}]
  set index 0
  for {set column 0} {$column < $columns} {incr column} {
    set depth [expr {$column / 2}]
    set east [expr {$column % 2 == 0}]
    set count [expr {min($per_column, [llength $macros] - $index)}]
    set stack [expr {($count - 1) * $pitch + $height}]
    set y [snap_down [expr {$core_bottom + ($core_top - $core_bottom - $stack) / 2}] $row_grid]
    set y [expr {max($y, $core_bottom)}]
    if {$east} {
      # R0 has the pin face on the west side
      set x [expr {[$core xMax] - $width - $depth * ($width + $channel)}]
      set x [snap_down $x $track]
      set orientation R0
    } else {
      # MY has it on the east side, at x + width
      set x [expr {[$core xMin] + $depth * ($width + $channel)}]
      set face [expr {$x + $width - $pin_width}]
      set x [expr {$x + (($track - ($face % $track)) % $track)}]
      set orientation MY
    }
    for {set slot 0} {$slot < $count} {incr slot} {
      set inst [lindex $macros $index]
      $inst setOrient $orientation
      $inst setLocation $x [expr {$y + $slot * $pitch}]
      $inst setPlacementStatus LOCKED
      incr index
    }
  }
  puts "macro_edges: [llength $macros] macros in $columns columns of up to $per_column"
}
