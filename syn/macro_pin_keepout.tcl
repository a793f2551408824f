# M5 kept off the pin column of each macro

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDefUnits]
set via_layer [$tech findLayer M5]

# The register files' M4 power rails end 24 nm inside their pin column. A via dropped onto a pin
# from M5 gets an M4 landing pad that reaches into the rails' end-of-line spacing, which the router
# could not clear, so M5 is blocked over the pin column and each pin is reached by a short M4 stub.
# Outside the face two tracks are closed, so the nearest via lands clear of the pins. Inside it the
# strip reaches well over the macro, because a narrower one let the router run clock pin stubs
# inward to a via over the macro.
set outside [expr {round(0.060 * $dbu)}]
set inside [expr {round(0.5 * $dbu)}]

set count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Extent of the signal pins
  set first 1
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {$first} {
      lassign [list [$pin xMin] [$pin yMin] [$pin xMax] [$pin yMax]] left bottom right top
      set first 0
    } else {
      set left [expr {min($left, [$pin xMin])}]
      set bottom [expr {min($bottom, [$pin yMin])}]
      set right [expr {max($right, [$pin xMax])}]
      set top [expr {max($top, [$pin yMax])}]
    }
  }
  if {$first} {
    continue
  }

  # Pins on the west or the east face, as the macro is turned. A macro with pins across its width
  # is left alone, because the strip would then cover all of it.
  set box [$inst getBBox]
  if {$right - $left > [$box dx] / 4} {
    puts "macro_pin_keepout: [$inst getName] has pins across its width, no strip"
    continue
  }
  if {$left - [$box xMin] <= [$box xMax] - $right} {
    set from [expr {$left - $outside}]
    set to [expr {$right + $inside}]
  } else {
    set from [expr {$left - $inside}]
    set to [expr {$right + $outside}]
  }
  odb::dbObstruction_create $block $via_layer $from $bottom $to $top
  incr count
}
puts "macro_pin_keepout: M5 kept off the pins of $count macros"
