rtl/common/eh_pkg.sv
rtl/common/eh_alloc_if.sv
rtl/common/eh_f2_if.sv
rtl/common/eh_trk_ctl_if.sv
rtl/common/eh_snp_if.sv
rtl/common/eh_upev_if.sv
rtl/common/eh_dnmsg_if.sv
rtl/common/eh_memreq_if.sv
rtl/common/eh_io_if.sv
rtl/common/eh_fence_if.sv
rtl/common/eh_walk_if.sv
rtl/common/eh_err_if.sv
rtl/common/eh_atomic_if.sv
rtl/common/eh_fifo.sv
rtl/err/eh_agent_timer.sv
rtl/engine/eh_pe_pkg.sv
rtl/engine/eh_pe_decide.sv
rtl/engine/eh_pe_tracker.sv
rtl/engine/eh_pe_timer.sv
rtl/engine/eh_pe_flow.sv
rtl/common/eh_rr_arb.sv
rtl/engine/eh_pe_issue.sv
rtl/engine/eh_protocol_engine.sv
rtl/snoop/eh_snp_collect.sv
rtl/snoop/eh_snoop_unit.sv
dv/sva/eh_protocol_engine_sva.sv
dv/sva/eh_snoop_unit_sva.sv
dv/unit/pe_flow/tb_pe_flow.sv
