rtl/common/eh_pkg.sv
rtl/common/eh_csr_pkg.sv
rtl/common/eh_err_if.sv
rtl/common/eh_csr_if.sv
rtl/common/eh_walk_if.sv
rtl/common/eh_fence_if.sv
rtl/common/eh_inject_if.sv
rtl/common/eh_alloc_if.sv
rtl/common/eh_trk_ctl_if.sv
rtl/common/eh_snp_if.sv
rtl/common/eh_dnmsg_if.sv
rtl/common/eh_upev_if.sv
rtl/common/eh_memreq_if.sv
rtl/err/eh_err_mgr.sv
rtl/regs/eh_regs.sv
rtl/regs/eh_event_counters.sv
dv/sva/eh_err_mgr_sva.sv
dv/sva/eh_regs_sva.sv
dv/sva/eh_event_counters_sva.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_map.c
