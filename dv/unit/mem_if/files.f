rtl/common/eh_pkg.sv
rtl/common/eh_alloc_if.sv
rtl/common/eh_memreq_if.sv
rtl/common/eh_mask_if.sv
rtl/common/eh_lb_wr_if.sv
rtl/common/eh_lb_rd_if.sv
rtl/common/eh_err_if.sv
rtl/common/eh_fifo.sv
rtl/mem/eh_mem_rd.sv
rtl/mem/eh_mem_wr.sv
rtl/mem/eh_mem_if.sv
dv/sva/eh_fifo_sva.sv
dv/sva/eh_mem_if_sva.sv
dv/unit/mem_if/tb_mem_if.sv
