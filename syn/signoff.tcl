# Figures of the routed design at each corner, for the summary of the layout

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack by corner, in picoseconds
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_worst %.2f setup_tns %.2f hold_worst %.2f hold_tns %.2f" \
    $corner \
    [worst_slack -max -corner $corner] \
    [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] \
    [total_negative_slack -min -corner $corner]]
}

# Nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets unrouted $unrouted"

# Cells, macros and area against the core, fill and decap cells left out
set micron [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($micron * $micron)}]
puts $report [format "cells %d macros %d area %.1f core %.1f utilization %.1f" \
  $cells $macros $area $core_area [expr {100.0 * $area / $core_area}]]

close $report
