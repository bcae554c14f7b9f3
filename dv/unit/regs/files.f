rtl/common/eh_pkg.sv
rtl/common/eh_csr_pkg.sv
rtl/common/eh_err_if.sv
rtl/common/eh_csr_if.sv
rtl/err/eh_err_mgr.sv
rtl/regs/eh_regs.sv
dv/sva/eh_err_mgr_sva.sv
dv/sva/eh_regs_sva.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_map.c
