# Synthesis of one block at the slow corner, with its worst path per unit

lassign $argv top filelist sdc out threads dont_use
set libraries [lrange $argv 6 end]

# Sources of a -F list, nested lists included
proc list_files {path} {
  set folder [file dirname [file normalize $path]]
  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  close $channel
  set files {}
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F"} {
      incr i
      lappend files {*}[list_files [file join $folder [lindex $words $i]]]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "$path: option $word is not read here"
    } else {
      lappend files [file join $folder $word]
    }
  }
  return $files
}

# Libraries, macros last
set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}
set_dont_use $dont_use

# Design and constraints
read_rtl -top $top {*}[list_files $filelist]
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $sdc

synthesize
write_netlist $out/$top.v

# Reports
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt

# Registers and macros by unit
set units {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set unit [expr {[string first . $name] > 0 ? [lindex [split $name .] 0] : $top}]
  dict lappend units $unit $cell
}

# One line per endpoint group: unit, slack, endpoint and start
proc worst_line {label file args} {
  report_checks {*}$args -format end > $file
  set channel [open $file r]
  set text [read $channel]
  close $channel
  if {![regexp {Endpoint (\S+), slack (\S+), from (\S+)} $text -> endpoint slack start]} {
    error "no timed path for $label"
  }
  report_checks {*}$args >> $file
  return [format "%-14s %12s  %s <- %s" $label $slack $endpoint $start]
}

set summary [open $out/summary.txt w]
puts $summary "design $top, clock period [get_property [get_clocks clk] period] ps"
set macros [llength [get_cells -filter {is_macro == true} *]]
puts $summary "cells [llength [get_cells *]], of them $macros macros"
puts $summary "worst slack [format %.1f [worst_slack -as_given]] ps, total negative slack\
  [format %.1f [total_negative_slack -as_given]] ps (ideal clocks, wires by fan-out, before repair)"
puts $summary ""
puts $summary [format "%-14s %12s  %s" unit slack "endpoint <- start"]
foreach unit [lsort [dict keys $units]] {
  puts $summary [worst_line $unit $out/path_$unit.txt -to [dict get $units $unit]]
}
puts $summary [worst_line inputs $out/path_inputs.txt -from [all_inputs -no_clocks]]
puts $summary [worst_line outputs $out/path_outputs.txt -to [all_outputs]]
close $summary
