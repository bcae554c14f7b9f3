# BUILD
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO    := $(abspath $(PNR_DIR)/../..)
CFG     ?= payload

export DESIGN_NAME     = eh_hn_$(CFG)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM        = ihp-sg13g2

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES ?= $(REPO)/build/synth/$(CFG)/$(DESIGN_NAME).v
export SDC_FILE             = $(REPO)/syn/eh_home_node.sdc

# SRAM MACROS
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
ifeq ($(CFG),payload_x2)
SRAM_MACROS = RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_512x8_c3_bm_bist RM_IHPSG13_2P_64x32_c2
else
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_1024x8_c2_bm_bist RM_IHPSG13_2P_64x32_c2
endif

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# CORNERS
export CORNERS = slow fast

# FLOORPLAN
# The filter banks sit in rows along the top and bottom edges, so the ports go on the left and right edges.
# The two-slice build places each slice in one half of a wider die, with a 1,400 um strip free of macros
# between the halves (slice_gap in macros.tcl). Every port of that build goes on the top and bottom edges of
# the strip, on Metal2 and Metal4, so that the split units sit between the slices and no slice's links
# cross the other half.
ifeq ($(CFG),payload_x2)
export DIE_AREA            = 0 0 9600 4200
export CORE_AREA           = 20 20 9580 4180
export PLACE_PINS_ARGS     = -exclude left:* -exclude right:* -exclude top:0-4100 -exclude top:5500-9600 \
                             -exclude bottom:0-4100 -exclude bottom:5500-9600
export IO_PLACER_V         = Metal2 Metal4
else
export DIE_AREA            = 0 0 4200 4000
export CORE_AREA           = 20 20 4180 3980
export PLACE_PINS_ARGS     = -exclude top:* -exclude bottom:*
endif
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macros.tcl
export PDN_TCL             = $(PNR_DIR)/pdn.tcl

# Recovery and removal are timed once placement has buffered the reset net.
export PRE_FLOORPLAN_TCL    = $(PNR_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_DIR)/data_pins_only.tcl

# PLACEMENT AND REPAIR
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# SIGN-OFF REPORT
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
