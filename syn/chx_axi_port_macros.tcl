# Accelerator port macro placement

# Every signal pin of the register file macros lies on M4 along the west edge, so each macro
# is placed unturned and the columns stand side by side with a channel of cells west of each.

set block [ord::get_db_block]
set core [$block getCoreArea]

# Grid of the M4 and M5 tracks, which the macro origins must keep so every pin sits on a track
set track_grid [ord::microns_to_dbu 0.048]

# Leave 0.8 um between stacked macros whose height is not a whole number of tracks. Rounding
# the pitch up to the grid alone left the write buffer macros 0.032 um apart, and the router
# flagged M4 spacing between their obstructions.
set stack_gap [ord::microns_to_dbu 0.8]

proc macro_pitch {master} {
  global track_grid stack_gap
  set height [$master getHeight]
  if {$height % $track_grid == 0} {
    return $height
  }
  return [expr {(($height + $stack_gap + $track_grid - 1) / $track_grid) * $track_grid}]
}

# Strip between the macro edge and its M4 obstruction, which holds the pins
set pin_strip [ord::microns_to_dbu 0.1]
set via_layer [[$block getTech] findLayer M5]

# Sort the macros into columns, west to east, each listed from the bottom up. The read buffer
# halves alternate so the two banks' copies of a 64-bit slice stand side by side.
set columns [lrepeat 6 {}]
foreach inst [$block getInsts] {
  set name [$inst getName]
  set master [[$inst getMaster] getName]
  if {![string match fakeregfile_* $master]} {
    continue
  }
  if {![regexp {gen_column\\?\[(\d+)\\?\]} $name -> slice]} {
    error "macro $name has no column index"
  }
  if {[regexp {^u_rdb\.gen_ram\\?\[(\d)\\?\]} $name -> bank]} {
    set column [expr {2 * ($slice / 4) + $bank}]
    set position [expr {$slice % 4}]
  } elseif {[string match u_wdb.* $name]} {
    set column [expr {4 + $slice / 5}]
    set position [expr {$slice % 5}]
  } else {
    error "macro $name belongs to no known buffer"
  }
  set members [lindex $columns $column]
  lappend members [list $position $inst]
  lset columns $column $members
}

# Check that every macro was found
set count 0
foreach members $columns {
  incr count [llength $members]
}
if {$count != 25} {
  error "expected 25 register file macros, found $count"
}

# Space the columns evenly, with a channel east of the last one as well
set column_width 0
foreach members $columns {
  foreach member $members {
    set width [[[lindex $member 1] getMaster] getWidth]
    set column_width [expr {max($column_width, $width)}]
  }
}
set column_count [llength $columns]
set channel [expr {([$core dx] - $column_count * $column_width) / ($column_count + 1)}]
puts "Macro columns: $column_count, channel [ord::dbu_to_microns $channel] um wide"

# Place each column centred on the core height
set index 0
foreach members $columns {
  set members [lsort -integer -index 0 $members]
  set x [expr {[$core xMin] + ($index + 1) * $channel + $index * $column_width}]
  set x [expr {($x / $track_grid) * $track_grid}]

  # Sum the pitches of the column
  set height 0
  foreach member $members {
    incr height [macro_pitch [[lindex $member 1] getMaster]]
  }
  set y [expr {[$core yMin] + ([$core dy] - $height) / 2}]
  set y [expr {($y / $track_grid) * $track_grid}]
  set bottom $y

  foreach member $members {
    set inst [lindex $member 1]
    set master [$inst getMaster]
    place_macro -macro_name [$inst getName] \
      -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]] -orientation R0 -exact
    incr y [macro_pitch $master]
  }
  # Keep M5 off the pin strip so every pin is reached along M4 from the west. With an M5 track
  # over the pins the router dropped a via onto each pin, and the vias shorted on that track
  # and crowded the wide M4 obstruction behind the pins.
  odb::dbObstruction_create $block $via_layer $x $bottom [expr {$x + $pin_strip}] $y

  puts "Column $index at x [ord::dbu_to_microns $x] um, y [ord::dbu_to_microns $bottom] to\
    [ord::dbu_to_microns $y] um, [llength $members] macros"
  incr index
}
