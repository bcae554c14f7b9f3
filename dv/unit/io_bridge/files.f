rtl/common/eh_pkg.sv
rtl/io/eh_io_pkg.sv
rtl/common/eh_fifo.sv
rtl/common/eh_alloc_if.sv
rtl/common/eh_io_if.sv
rtl/common/eh_lb_wr_if.sv
rtl/common/eh_lb_rd_if.sv
rtl/common/eh_upev_if.sv
rtl/common/eh_mask_if.sv
rtl/io/eh_io_rr_arb.sv
rtl/io/eh_io_burst.sv
rtl/io/eh_io_cmd.sv
rtl/io/eh_io_mask.sv
rtl/io/eh_io_wr.sv
rtl/io/eh_io_rd.sv
rtl/io/eh_io_port.sv
rtl/io/eh_io_bridge.sv
dv/sva/eh_io_bridge_sva.sv
dv/unit/io_bridge/tb_io_bridge.sv
