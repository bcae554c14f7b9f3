# Core grid of the platform, then a grid over the SRAM macros
source $::env(PLATFORM_DIR)/pdn.tcl

# MACRO SUPPLIES
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# MACRO GRID
# The macros bring their supplies up on vertical Metal4 straps. Horizontal Metal5 stripes join these
# and reach the TopMetal1 stripes of the core grid.
set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend sram_masters [[$inst getMaster] getName]
  }
}
define_pdn_grid -macro -name {sram} -voltage_domains {CORE} -halo {2 2} -cells [lsort -unique $sram_masters]
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {20.0} -offset {5.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
