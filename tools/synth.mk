SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT  ?= high
SYNTH_SDC     := syn/eh_home_node.sdc
# late derate of cell delays while building, cleared before the reports; the two-slice build takes more,
# because hold repair across its 9.6 mm die lengthens its input paths
SYNTH_DERATE    ?= 1.06
SYNTH_DERATE_X2 ?= 1.10

# SYNTH_RUN: top, file list, output folder; the stages for the equivalence check go to its folder stages
SYNTH_RUN = gatesyn tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(3) $(SYNTH_THREADS) $(SYNTH_EFFORT) $(3)/stages \
  $$(case $(1) in *_x2) echo $(SYNTH_DERATE_X2) ;; *) echo $(SYNTH_DERATE) ;; esac)

# STA_RUN: top, netlist, output folder
STA_RUN = STA_TOP=$(1) STA_NETLIST=$(2) STA_SDC=$(SYNTH_SDC) STA_REPORT_DIR=$(3) laypnr -exit syn/sta.tcl

TOOLS_USED += laypnr
