set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $report_file w]

# TIMING
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  if {$scene eq "NULL"} {
    puts $out "corner $corner missing"
    continue
  }
  puts $out "corner $corner setup_wns [sta::format_time [sta::worst_slack_scene $scene max] 4]"
  puts $out "corner $corner hold_wns [sta::format_time [sta::worst_slack_scene $scene min] 4]"
}

# ROUTING
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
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
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"

# AREA
# Fill and decap cells (class CORE SPACER) are left out of the cell count and the cell area.
set dbu [$block getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] ne "CORE_SPACER"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die  [$block getDieArea]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out [format "die_um %.2f %.2f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $out [format "core_um %.2f %.2f" [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}]]
puts $out "cells $cells"
puts $out [format "cell_area_um2 %.0f" $cell_area]
puts $out [format "macro_area_um2 %.0f" $macro_area]
puts $out [format "utilization %.4f" [expr {($cell_area + $macro_area) / $core_area}]]
puts $out [format "cell_utilization %.4f" [expr {$cell_area / ($core_area - $macro_area)}]]
close $out

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 5 -fields {slew cap fanout} \
    -digits 3 > $::env(REPORTS_DIR)/6_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 5 -fields {slew cap fanout} \
    -digits 3 > $::env(REPORTS_DIR)/6_hold_$corner.rpt
}
