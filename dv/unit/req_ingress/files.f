rtl/common/eh_pkg.sv
rtl/common/eh_alloc_if.sv
rtl/common/eh_io_if.sv
rtl/common/eh_dnmsg_if.sv
rtl/common/eh_trk_ctl_if.sv
rtl/common/eh_fence_if.sv
rtl/common/eh_fifo.sv
rtl/err/eh_agent_timer.sv
rtl/ingress/eh_age_matrix.sv
rtl/ingress/eh_oldest_pick.sv
rtl/ingress/eh_req_ingress.sv
dv/sva/eh_fifo_sva.sv
dv/sva/eh_req_ingress_sva.sv
dv/unit/req_ingress/tb_req_ingress_env.sv
dv/unit/req_ingress/tb_req_ingress.sv
