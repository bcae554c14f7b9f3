[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang eh_pkg.sv eh_alloc_if.sv eh_trk_ctl_if.sv eh_dnmsg_if.sv eh_fence_if.sv eh_io_if.sv eh_fifo.sv eh_agent_timer.sv eh_age_matrix.sv eh_oldest_pick.sv eh_req_ingress.sv eh_req_ingress_props.sv --top eh_req_ingress_props
prep -top eh_req_ingress_props

[files]
../../rtl/common/eh_pkg.sv
../../rtl/common/eh_alloc_if.sv
../../rtl/common/eh_trk_ctl_if.sv
../../rtl/common/eh_dnmsg_if.sv
../../rtl/common/eh_fence_if.sv
../../rtl/common/eh_io_if.sv
../../rtl/common/eh_fifo.sv
../../rtl/err/eh_agent_timer.sv
../../rtl/ingress/eh_age_matrix.sv
../../rtl/ingress/eh_oldest_pick.sv
../../rtl/ingress/eh_req_ingress.sv
eh_req_ingress_props.sv
