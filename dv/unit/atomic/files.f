rtl/common/eh_pkg.sv
rtl/common/eh_secded_pkg.sv
rtl/common/eh_lb_wr_if.sv
rtl/common/eh_lb_rd_if.sv
rtl/common/eh_err_if.sv
rtl/common/eh_inject_if.sv
rtl/common/eh_upev_if.sv
rtl/common/eh_atomic_if.sv
rtl/common/eh_sram_2p.sv
rtl/common/eh_secded_enc.sv
rtl/common/eh_secded_dec.sv
rtl/common/eh_rr_arb.sv
rtl/common/eh_fifo.sv
rtl/engine/eh_pe_pkg.sv
rtl/data/eh_lb_bank.sv
rtl/data/eh_line_buffer.sv
rtl/atomic/eh_atomic_alu.sv
rtl/atomic/eh_atomic_unit.sv
dv/sva/eh_line_buffer_sva.sv
dv/sva/eh_atomic_unit_sva.sv
dv/unit/atomic/tb_atomic.sv
dv/unit/atomic/atomic_ops.c
