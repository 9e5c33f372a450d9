# ============================================================================
# centre_pins.tcl : clock and reset pins at the die centre
# ============================================================================
# Sourced after the floorplan, before the other pins are placed.

set block  [ord::get_db_block]
set die    [$block getDieArea]
set micron [$block getDbUnitsPerMicron]
set layer  [[ord::get_db_tech] findLayer M7]
set tracks [$block findTrackGrid $layer]

# Nearest track of a list of track positions (database units)
proc nearest_track {positions target} {
  set best [lindex $positions 0]
  foreach position $positions {
    if {abs($position - $target) < abs($best - $target)} {
      set best $position
    }
  }
  return $best
}

set columns [$tracks getGridX]
set rows    [$tracks getGridY]
set centre_x [expr {([$die xMin] + [$die xMax]) / 2}]
set centre_y [expr {([$die yMin] + [$die yMax]) / 2}]

# Pins on tracks of the top routing layer, of its least width and a length
# over its least area. A square pin off the tracks broke its width table and
# on-grid rules.
set pin_size [list [expr {[$layer getWidth] / double($micron)}] 0.128]
set pin_y    [expr {[nearest_track $rows $centre_y] / double($micron)}]
foreach {pin offset} {clk 0 rst_n 4} {
  set pin_x [nearest_track $columns [expr {$centre_x + $offset * $micron}]]
  place_pin -pin_name $pin -layer M7 -location [list [expr {$pin_x / double($micron)}] $pin_y] \
    -pin_size $pin_size
}
