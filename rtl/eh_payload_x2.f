+define+EH_TWO_SLICE
rtl/common/eh_pkg.sv
rtl/common/eh_secded_pkg.sv
rtl/common/eh_csr_pkg.sv
rtl/filter/eh_filter_pkg.sv
rtl/engine/eh_pe_pkg.sv
rtl/io/eh_io_pkg.sv
rtl/common/eh_alloc_if.sv
rtl/common/eh_atomic_if.sv
rtl/common/eh_busy_if.sv
rtl/common/eh_csr_if.sv
rtl/common/eh_dnmsg_if.sv
rtl/common/eh_err_if.sv
rtl/common/eh_fence_if.sv
rtl/common/eh_walk_if.sv
rtl/common/eh_inject_if.sv
rtl/common/eh_f2_if.sv
rtl/common/eh_io_if.sv
rtl/common/eh_lb_rd_if.sv
rtl/common/eh_lb_wr_if.sv
rtl/common/eh_memreq_if.sv
rtl/common/eh_mask_if.sv
rtl/common/eh_reissue_if.sv
rtl/common/eh_snp_if.sv
rtl/common/eh_trk_ctl_if.sv
rtl/common/eh_upev_if.sv
rtl/filter/eh_walk_trk_if.sv
rtl/filter/eh_walk_pick_if.sv
rtl/common/eh_fifo.sv
rtl/common/eh_secded_dec.sv
rtl/common/eh_secded_enc.sv
rtl/common/eh_sram_1p.sv
rtl/common/eh_sram_2p.sv
rtl/err/eh_agent_timer.sv
rtl/ingress/eh_age_matrix.sv
rtl/ingress/eh_oldest_pick.sv
rtl/ingress/eh_req_ingress.sv
rtl/tracker/eh_tracker_table.sv
rtl/tracker/eh_trk_reissue_arb.sv
rtl/filter/eh_filter_bank.sv
rtl/filter/eh_filter_decode.sv
rtl/filter/eh_filter_err_report.sv
rtl/filter/eh_filter_init.sv
rtl/filter/eh_filter_lookup.sv
rtl/filter/eh_filter_pipe.sv
rtl/filter/eh_filter_plru_update.sv
rtl/filter/eh_filter_plru_victim.sv
rtl/filter/eh_filter_row_enc.sv
rtl/filter/eh_filter_walk_sched.sv
rtl/filter/eh_filter_walk_rows.sv
rtl/filter/eh_filter_walk.sv
rtl/engine/eh_pe_decide.sv
rtl/engine/eh_pe_flow.sv
rtl/engine/eh_pe_issue.sv
rtl/common/eh_rr_arb.sv
rtl/engine/eh_pe_tracker.sv
rtl/engine/eh_pe_timer.sv
rtl/engine/eh_protocol_engine.sv
rtl/snoop/eh_snoop_unit.sv
rtl/snoop/eh_snp_collect.sv
rtl/data/eh_credit_return.sv
rtl/data/eh_lb_bank.sv
rtl/data/eh_line_buffer.sv
rtl/data/eh_router_dn.sv
rtl/data/eh_router_up.sv
rtl/data/eh_rsp_router.sv
rtl/atomic/eh_atomic_alu.sv
rtl/atomic/eh_atomic_unit.sv
rtl/mem/eh_mem_if.sv
rtl/mem/eh_mem_rd.sv
rtl/mem/eh_mem_wr.sv
rtl/io/eh_io_bridge.sv
rtl/io/eh_io_burst.sv
rtl/io/eh_io_cmd.sv
rtl/io/eh_io_mask.sv
rtl/io/eh_io_port.sv
rtl/io/eh_io_rd.sv
rtl/io/eh_io_rr_arb.sv
rtl/io/eh_io_wr.sv
rtl/err/eh_fence_ctl.sv
rtl/err/eh_err_mgr.sv
rtl/regs/eh_regs.sv
rtl/regs/eh_event_counters.sv
rtl/top/eh_home_node.sv
rtl/split/eh_link_up_buffer.sv
rtl/split/eh_link_down_merge.sv
rtl/split/eh_link_split.sv
rtl/split/eh_io_split.sv
rtl/split/eh_mem_merge.sv
rtl/split/eh_apb_split.sv
rtl/top/eh_hn_payload_x2.sv
