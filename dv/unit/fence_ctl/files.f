rtl/common/eh_pkg.sv
rtl/common/eh_fence_if.sv
rtl/common/eh_walk_if.sv
rtl/common/eh_err_if.sv
rtl/common/eh_trk_ctl_if.sv
rtl/err/eh_fence_ctl.sv
rtl/err/eh_agent_timer.sv
dv/sva/eh_fence_ctl_sva.sv
dv/unit/fence_ctl/tb_fence_ctl.sv
