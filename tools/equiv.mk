# EQUIVALENCE OF A NETLIST WITH ITS RTL
# The reference is the RTL with the SRAM macros as Liberty cells, so that the checker compares them at their pins.
EQUIV_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref
EQUIV_LIBS    = $(EQUIV_LIB_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(EQUIV_LIB_DIR)/sg13g2_sram/lib/RM_IHPSG13_1P_1024x64_c2_bm_bist_slow_1p08V_125C.lib \
  $(EQUIV_LIB_DIR)/sg13g2_sram/lib/RM_IHPSG13_1P_1024x8_c2_bm_bist_slow_1p08V_125C.lib \
  $(EQUIV_LIB_DIR)/sg13g2_sram/lib/RM_IHPSG13_1P_512x64_c2_bm_bist_slow_1p08V_125C.lib \
  $(EQUIV_LIB_DIR)/sg13g2_sram/lib/RM_IHPSG13_1P_512x8_c3_bm_bist_slow_1p08V_125C.lib \
  $(EQUIV_LIB_DIR)/sg13g2_sram/lib/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib
EQUIV_BUDGET_S ?= 3600
EQUIV_THREADS  ?= 4

# EQUIV_REF: top, file list, reference file (its findings go beside it)
EQUIV_REF = gatesyn ref --top $(1) $(addprefix --lib ,$(EQUIV_LIBS)) -D EH_SRAM_MACROS -f $(2) \
  --findings $(3).findings -o $(3)

# EQUIV_JOB: top, hints folder, job file; paths in the job count from the job's folder
EQUIV_JOB = sed -e 's|@TOP@|$(1)|g' -e 's|@LIBS@|$(EQUIV_LIB_LIST)|' -e 's|@HINTS@|[$(2)]|' \
  -e 's|@BUDGET@|$(EQUIV_BUDGET_S)|' -e 's|@THREADS@|$(EQUIV_THREADS)|' tools/equiv_job.yaml > $(3)

# EQUIV_PAIR_JOB: top, job file; the laid-out netlist against the synthesized one, register by register
EQUIV_PAIR_JOB = sed -e 's|@TOP@|$(1)|g' -e 's|@LIBS@|$(EQUIV_LIB_LIST)|' \
  -e 's|@BUDGET@|$(EQUIV_BUDGET_S)|' -e 's|@THREADS@|$(EQUIV_THREADS)|' tools/equiv_pair_job.yaml > $(2)

# EQUIV_RUN: working folder holding job.yaml, with every input one folder below it
EQUIV_RUN = cd $(1) && eqcheck --config job.yaml

empty :=
space := $(empty) $(empty)
comma := ,
EQUIV_LIB_LIST = $(subst $(space),$(comma)$(space),$(strip $(EQUIV_LIBS)))
TOOLS_USED += eqcheck
