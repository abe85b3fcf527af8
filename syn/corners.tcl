# Timing per corner and routing state of a finished layout

set results $::env(PNR_RESULTS)

# Read both corners, the routed database and its extracted parasitics
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Write the worst paths, then the worst slack of each corner
set report $::env(PNR_CORNERS_REPORT)
set out [open $report w]
file delete $report.paths
foreach corner {WC BC} {
  report_clock_latency -scenes $corner -digits 1 >> $report.paths
  report_checks -corner $corner -path_delay max -digits 1 >> $report.paths
  report_checks -corner $corner -path_delay min -digits 1 >> $report.paths
}
foreach corner {WC BC} {
  puts $out "corner $corner setup [format %.2f [worst_slack -corner $corner -max]]"
  puts $out "corner $corner hold [format %.2f [worst_slack -corner $corner -min]]"
}

# Count the cells and their area, leaving out fill, decap and tap cells
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type == "BLOCK"} {
    incr macros
  } elseif {$type ni {CORE CORE_TIEHIGH CORE_TIELOW}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "area [format %.2f $area]"

# Count signal nets of two or more pins that have no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
close $out
