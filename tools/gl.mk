# NETLIST SIMULATION
# The kit's cell models are read where they lie. Timing is off, and every register and UDP starts unknown.
GL_CELL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GL_CELLS    = -v $(GL_CELL_DIR)/sg13g2_udp.v -v $(GL_CELL_DIR)/sg13g2_stdcell.v

# GL_SIM_RUN: file list, netlist, top, seed, extra arguments
GL_SIM_RUN = poppy sim -nospecify +define+EH_GATE_LEVEL -f $(1) $(GL_CELLS) $(2) --top $(3) --seed $(4) \
  --cache $(BUILD)/gl-cache $(5)
