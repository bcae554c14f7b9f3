+define+EH_TWO_SLICE
rtl/common/eh_pkg.sv
rtl/common/eh_fifo.sv
rtl/common/eh_rr_arb.sv
rtl/ingress/eh_age_matrix.sv
rtl/ingress/eh_oldest_pick.sv
rtl/split/eh_link_up_buffer.sv
rtl/split/eh_link_down_merge.sv
rtl/split/eh_link_split.sv
rtl/split/eh_io_split.sv
rtl/split/eh_mem_merge.sv
dv/sva/eh_fifo_sva.sv
dv/sva/eh_link_up_buffer_sva.sv
dv/sva/eh_link_down_merge_sva.sv
dv/sva/eh_link_split_sva.sv
dv/sva/eh_io_split_sva.sv
dv/sva/eh_mem_merge_sva.sv
dv/sva/eh_split_binds.sv
dv/unit/mem_merge/tb_mem_merge.sv
