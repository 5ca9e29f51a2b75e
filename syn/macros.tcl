# Placement of the register file macros

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $micron}]
set core_right [expr {double([$core xMax]) / $micron}]
set core_bottom [expr {double([$core yMin]) / $micron}]
set core_top [expr {double([$core yMax]) / $micron}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Macros by name, so rows of the data buffer stay in order. Their pins sit on
# M4 along one long edge. With the placer's own packing, pins that faced a
# neighbour 2 um away could not be reached without DRC faults.
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]

set master [[lindex $macros 0 1] getMaster]
set width [expr {double([$master getWidth]) / $micron}]
set height [expr {double([$master getHeight]) / $micron}]

# Every macro sits at the same offset from the M3 to M5 tracks, which repeat
# every 0.144 um. At some offsets the router reaches the pins with M4 that
# breaks spacing to the macro's own power straps, 0.024 um from the pins. At
# this one every pin was reached cleanly.
proc on_track {x} {
  set period 0.144
  set offset 0.094
  return [format %.3f [expr {floor(($x - $offset) / $period) * $period + $offset}]]
}

proc place {inst x y orientation} {
  place_macro -macro_name [$inst getName] -location [list [on_track $x] $y] -orientation $orientation
  $inst setPlacementStatus FIRM
}

# A few macros go in a row along the bottom and a row along the top
set per_row [expr {($count + 1) / 2}]
set gap [expr {($core_right - $core_left) / $per_row - $width}]
if {$gap >= 4 * $halo_x} {
  set index 0
  foreach entry $macros {
    set column [expr {$index % $per_row}]
    set x [expr {$core_left + $gap + $column * ($width + $gap)}]
    if {$index < $per_row} {
      place [lindex $entry 1] $x [expr {$core_bottom + $halo_y}] R0
    } else {
      place [lindex $entry 1] $x [expr {$core_top - $halo_y - $height}] MX
    }
    incr index
  }
  return
}

# Where two rows leave too little room, as for the full data buffer, the macros
# go in a grid of four quadrants. Each quadrant is filled column by column, so
# a column holds consecutive rows of the buffer and a quadrant a quarter of them.
set pitch_y [expr {$height + 2 * $halo_y}]
set rows [expr {int(($core_top - $core_bottom) / $pitch_y) / 2 * 2}]
set columns [expr {(($count + $rows - 1) / $rows + 1) / 2 * 2}]
set gap [expr {($core_right - $core_left) / $columns - $width}]
if {$count % 4 != 0 || $gap < 4 * $halo_x} {
  error "macros: no grid of quadrants holds $count macros with room for their pins"
}
set quarter [expr {$count / 4}]
set quadrant_rows [expr {$rows / 2}]
set quadrant_columns [expr {$columns / 2}]
set spare_y [expr {($core_top - $core_bottom) - $rows * $pitch_y}]

set index 0
foreach entry $macros {
  set quadrant [expr {$index / $quarter}]
  set offset [expr {$index % $quarter}]
  set column [expr {($quadrant % 2) * $quadrant_columns + $offset / $quadrant_rows}]
  set row [expr {($quadrant / 2) * $quadrant_rows + $offset % $quadrant_rows}]
  set x [expr {$core_left + $gap + $column * ($width + $gap)}]
  set y [expr {$core_bottom + $spare_y / 2 + $halo_y + $row * $pitch_y}]
  place [lindex $entry 1] $x $y R0
  incr index
}
