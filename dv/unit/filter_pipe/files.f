rtl/common/eh_pkg.sv
rtl/common/eh_secded_pkg.sv
rtl/common/eh_alloc_if.sv
rtl/common/eh_reissue_if.sv
rtl/common/eh_busy_if.sv
rtl/common/eh_f2_if.sv
rtl/common/eh_err_if.sv
rtl/common/eh_walk_if.sv
rtl/common/eh_inject_if.sv
rtl/filter/eh_walk_trk_if.sv
rtl/filter/eh_walk_pick_if.sv
rtl/common/eh_sram_1p.sv
rtl/common/eh_secded_enc.sv
rtl/common/eh_secded_dec.sv
rtl/filter/eh_filter_pkg.sv
rtl/filter/eh_filter_bank.sv
rtl/filter/eh_filter_init.sv
rtl/filter/eh_filter_decode.sv
rtl/filter/eh_filter_err_report.sv
rtl/filter/eh_filter_plru_victim.sv
rtl/filter/eh_filter_row_enc.sv
rtl/filter/eh_filter_plru_update.sv
rtl/filter/eh_filter_lookup.sv
rtl/filter/eh_filter_walk_sched.sv
rtl/filter/eh_filter_walk_rows.sv
rtl/filter/eh_filter_walk.sv
rtl/filter/eh_filter_pipe.sv
dv/sva/eh_filter_pipe_sva.sv
dv/unit/filter_pipe/tb_filter_pipe.sv
