rtl/common/eh_pkg.sv
rtl/common/eh_alloc_if.sv
rtl/common/eh_reissue_if.sv
rtl/common/eh_busy_if.sv
rtl/common/eh_trk_ctl_if.sv
rtl/filter/eh_walk_trk_if.sv
rtl/tracker/eh_trk_reissue_arb.sv
rtl/tracker/eh_tracker_table.sv
dv/sva/eh_tracker_table_sva.sv
dv/unit/tracker_table/tb_tracker_table.sv
