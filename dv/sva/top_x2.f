dv/sva/eh_link_up_buffer_sva.sv
dv/sva/eh_link_down_merge_sva.sv
dv/sva/eh_link_split_sva.sv
dv/sva/eh_io_split_sva.sv
dv/sva/eh_mem_merge_sva.sv
dv/sva/eh_split_binds.sv
