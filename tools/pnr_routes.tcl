source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_place.odb 3_place.sdc
source $::env(FASTROUTE_TCL)

# A trial global route of a copy; the placed design is left as it was
if {![check_routability -report_file $::env(REPORTS_DIR)/3_routes.rpt]} {
  exit 1
}
