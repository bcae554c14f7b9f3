# LIBRARIES
set ref_dir $env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_dir $ref_dir/sg13g2_stdcell
set sram_dir $ref_dir/sg13g2_sram
set report_dir $env(STA_REPORT_DIR)
set macros {
  RM_IHPSG13_1P_1024x64_c2_bm_bist
  RM_IHPSG13_1P_1024x8_c2_bm_bist
  RM_IHPSG13_1P_512x64_c2_bm_bist
  RM_IHPSG13_1P_512x8_c3_bm_bist
  RM_IHPSG13_2P_64x32_c2
}

# TIMING CORNERS
define_corners slow fast
read_liberty -corner slow $cell_dir/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $cell_dir/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach macro $macros {
  read_liberty -corner slow $sram_dir/lib/${macro}_slow_1p08V_125C.lib
  read_liberty -corner fast $sram_dir/lib/${macro}_fast_1p32V_m55C.lib
}

read_lef $cell_dir/lef/sg13g2_tech.lef
read_lef $cell_dir/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $sram_dir/lef/$macro.lef
}

# DESIGN
read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

# REPORTS
# The netlist has no placement yet, so clocks are ideal and wires carry no load.
report_checks -corner slow -path_delay max -group_path_count 10 \
  -fields {fanout capacitance slew} -digits 3 > $report_dir/sta_setup_slow.rpt
report_checks -corner fast -path_delay max -group_path_count 10 \
  -digits 3 > $report_dir/sta_setup_fast.rpt
report_checks -corner fast -path_delay min -group_path_count 10 \
  -fields {fanout capacitance slew} -digits 3 > $report_dir/sta_hold_fast.rpt
report_checks -corner slow -path_delay min -group_path_count 10 \
  -digits 3 > $report_dir/sta_hold_slow.rpt
report_checks -corner fast -path_delay min -group_path_count 100000 -slack_max 0 \
  -format end -digits 3 > $report_dir/sta_hold_fast_violations.rpt

set summary [open $report_dir/sta_summary.txt w]
foreach corner {slow fast} {
  puts $summary "sta_setup_wns_${corner}_ns [format %.3f [worst_slack -max -corner $corner]]"
  puts $summary "sta_hold_wns_${corner}_ns [format %.3f [worst_slack -min -corner $corner]]"
}
close $summary
