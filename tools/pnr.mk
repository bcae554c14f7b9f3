# Layout under OpenROAD-flow-scripts, with laypnr in place of openroad
PNR_CORES  ?= 4
PNR_TARGET ?= finish
PNR_EXE    := $(shell command -v laypnr)

# PNR_RUN: build, netlist (absolute), work folder (absolute)
PNR_RUN = cd $(3) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) CFG=$(1) SYNTH_NETLIST_FILES=$(2) WORK_HOME=$(3) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(PNR_TARGET)

# PNR_ROUTES: as PNR_RUN, a trial global route of the placed design in the work folder
PNR_ROUTES = cd $(3) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) CFG=$(1) SYNTH_NETLIST_FILES=$(2) WORK_HOME=$(3) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) run RUN_SCRIPT=$(abspath tools/pnr_routes.tcl) \
  RUN_LOG_NAME_STEM=3_routes

TOOLS_USED += laypnr
