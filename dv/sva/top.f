dv/sva/eh_apb_sva.sv
dv/sva/eh_atomic_unit_sva.sv
dv/sva/eh_axi_sva.sv
dv/sva/eh_err_mgr_sva.sv
dv/sva/eh_fifo_sva.sv
dv/sva/eh_filter_pipe_sva.sv
dv/sva/eh_io_bridge_sva.sv
dv/sva/eh_line_buffer_sva.sv
dv/sva/eh_sram_2p_sva.sv
dv/sva/eh_link_sva.sv
dv/sva/eh_mem_if_sva.sv
dv/sva/eh_protocol_engine_sva.sv
dv/sva/eh_regs_sva.sv
dv/sva/eh_event_counters_sva.sv
dv/sva/eh_fence_ctl_sva.sv
dv/sva/eh_req_ingress_sva.sv
dv/sva/eh_rsp_router_sva.sv
dv/sva/eh_snoop_unit_sva.sv
dv/sva/eh_slice_sva.sv
dv/sva/eh_tracker_table_sva.sv
dv/sva/eh_top_binds.sv
