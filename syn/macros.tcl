# Register file macros in a row along the bottom and a row along the top of
# the core. Their pins sit on M4 at one short edge, so each macro faces its
# pins into an open gap of its own. With the placer's own packing, pins that
# faced a neighbour 2 um away could not be reached without DRC faults.

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $micron}]
set core_right [expr {double([$core xMax]) / $micron}]
set core_bottom [expr {double([$core yMin]) / $micron}]
set core_top [expr {double([$core yMax]) / $micron}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Macros by name, so rows of the data buffer stay in order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
set per_row [expr {($count + 1) / 2}]

# Even gaps, each on the pin side of its macro
set master [[lindex $macros 0 1] getMaster]
set width [expr {double([$master getWidth]) / $micron}]
set height [expr {double([$master getHeight]) / $micron}]
set gap [expr {($core_right - $core_left) / $per_row - $width}]
if {$gap < 4 * $halo_x} {
  error "macros: gaps of $gap um leave no room for the pins of $count macros"
}

# Every macro sits at the same offset from the M3 to M5 tracks, which repeat
# every 0.144 um. At some offsets the router reaches the pins with M4 that
# breaks spacing to the macro's own power straps, 0.024 um from the pins. At
# this one every pin was reached cleanly.
set track_period 0.144
set track_offset 0.094

set index 0
foreach entry $macros {
  lassign $entry name inst
  set column [expr {$index % $per_row}]
  set x [expr {$core_left + $gap + $column * ($width + $gap)}]
  set x [format %.3f [expr {floor(($x - $track_offset) / $track_period) * $track_period + $track_offset}]]
  if {$index < $per_row} {
    set y [expr {$core_bottom + $halo_y}]
    set orientation R0
  } else {
    set y [expr {$core_top - $halo_y - $height}]
    set orientation MX
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  incr index
}
