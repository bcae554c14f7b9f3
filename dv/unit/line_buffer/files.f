rtl/common/eh_pkg.sv
rtl/common/eh_csr_pkg.sv
rtl/common/eh_secded_pkg.sv
rtl/common/eh_lb_wr_if.sv
rtl/common/eh_lb_rd_if.sv
rtl/common/eh_err_if.sv
rtl/common/eh_inject_if.sv
rtl/common/eh_csr_if.sv
rtl/common/eh_sram_2p.sv
rtl/common/eh_secded_enc.sv
rtl/common/eh_secded_dec.sv
rtl/common/eh_rr_arb.sv
rtl/data/eh_lb_bank.sv
rtl/data/eh_line_buffer.sv
rtl/err/eh_err_mgr.sv
dv/sva/eh_line_buffer_sva.sv
dv/sva/eh_sram_2p_sva.sv
dv/sva/eh_err_mgr_sva.sv
dv/unit/line_buffer/tb_line_buffer.sv
