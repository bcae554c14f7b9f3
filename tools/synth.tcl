lassign $argv top file_list sdc out_dir threads effort stages_dir derate

set ref_dir $env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_dir $ref_dir/sg13g2_stdcell
set sram_dir $ref_dir/sg13g2_sram
set macros {
  RM_IHPSG13_1P_1024x64_c2_bm_bist
  RM_IHPSG13_1P_1024x8_c2_bm_bist
  RM_IHPSG13_1P_512x64_c2_bm_bist
  RM_IHPSG13_1P_512x8_c3_bm_bist
  RM_IHPSG13_2P_64x32_c2
}

# LIBRARIES, slow corner
# The cell library comes first because it sets the units.
read_liberty $cell_dir/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro $macros {
  read_liberty $sram_dir/lib/${macro}_slow_1p08V_125C.lib
}
set_dont_use {sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_sighold sg13g2_dfrbp_2}

# Wires are estimated from the technology LEF, not from the library's wire load table.
read_lef $cell_dir/lef/sg13g2_tech.lef
read_lef $cell_dir/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $sram_dir/lef/$macro.lef
}

# SOURCES
# A +define+NAME line of the file list applies to the whole compile, as in the simulator.
set sources {}
set defines {-define EH_SRAM_MACROS}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {[regexp {^\+define\+(\S+)$} $line -> name]} {
    lappend defines -define $name
  } elseif {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file
read_rtl -top $top {*}$defines $sources

set_thread_count $threads
set_design_rules -same_polarity -no_loops
read_sdc $sdc

# MARGIN
# gatesyn trades every spare picosecond for area until its layout estimate just meets the clock, so the
# netlist's own figure lands anywhere within about half a nanosecond of the period. A late derate while
# building asks for room; it is cleared again before the reports, which time against the SDC alone.
if {$derate ne "" && $derate != 1.0} {
  set_timing_derate -late $derate
}

# SYNTHESIS
# The stages guide the equivalence checker and leave the netlist as it is.
if {$stages_dir ne ""} {
  synthesize -effort $effort -stages $stages_dir
} else {
  synthesize -effort $effort
}
unset_timing_derate
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/limits.rpt
report_checks -path_count 10 > $out_dir/setup_slow_paths.rpt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/setup_slow_violations.rpt

# TEN WORST PATHS
# Logic levels are the cells after the launching register.
proc path_table {report_file} {
  set rows {}
  set channel [open $report_file r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end_pin slack]} {
      set cells -1
    } elseif {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start_pin]} {
    } elseif {[regexp {\S+ -> \S+ \(} $line]} {
      incr cells
    } elseif {[regexp {^\s+(\S+)\s+arrival at} $line -> arrival]} {
      lappend rows [format "%9.3f %9.3f %6d  %s -> %s" $slack $arrival $cells $start_pin $end_pin]
    }
  }
  close $channel
  return $rows
}

proc count_lines {report_file pattern} {
  set channel [open $report_file r]
  set count [llength [lsearch -all -regexp [split [read $channel] "\n"] $pattern]]
  close $channel
  return $count
}

# SUMMARY
set cells [get_cells *]
set macro_cells [get_cells -filter "is_macro == true" *]
set latch_cells [all_registers -level_sensitive -cells]
set flop_cells [get_cells -filter "is_macro == false" [all_registers -edge_triggered -cells]]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
set macro_area 0.0
foreach cell $macro_cells {
  set macro_area [expr {$macro_area + [get_property $cell area]}]
}

# The layout estimate is the least slack among the paths of report_estimate.
set estimate_slack ""
set channel [open $out_dir/estimate.rpt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from .* slack (\S+)$} $line -> slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
    }
  }
}
close $channel

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "cells [llength $cells]"
puts $summary "area_um2 [format %.0f $area]"
puts $summary "macros [llength $macro_cells]"
puts $summary "macro_area_um2 [format %.0f $macro_area]"
puts $summary "registers [llength $flop_cells]"
puts $summary "latches [llength $latch_cells]"
puts $summary "setup_wns_slow_ns [format %.3f [worst_slack -max]]"
puts $summary "setup_tns_slow_ns [format %.3f [total_negative_slack -max]]"
puts $summary "setup_violations_slow [count_lines $out_dir/setup_slow_violations.rpt {^Endpoint }]"
puts $summary "setup_estimate_slow_ns $estimate_slack"
puts $summary "build_derate_late [expr {$derate eq "" ? 1.0 : $derate}]"
puts $summary ""
puts $summary "    slack   arrival levels  path"
foreach row [path_table $out_dir/setup_slow_paths.rpt] {
  puts $summary $row
}
puts $summary ""
foreach cell $macro_cells {
  puts $summary "macro [get_full_name $cell] [get_property $cell ref_name]"
}
foreach cell $latch_cells {
  puts $summary "latch [get_full_name $cell]"
}
close $summary
