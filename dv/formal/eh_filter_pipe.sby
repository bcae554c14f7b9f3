[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
# The reader lacks $onehot, so the copy of the walker gets the equivalent count of ones.
exec -expect-return 0 -- sed -i -e 's/[$]onehot(\([A-Za-z_0-9]*\))/(1==$countones(\1))/g' eh_filter_walk_rows.sv
read_slang eh_pkg.sv eh_secded_pkg.sv eh_alloc_if.sv eh_reissue_if.sv eh_busy_if.sv eh_f2_if.sv eh_err_if.sv eh_walk_if.sv eh_inject_if.sv eh_walk_trk_if.sv eh_walk_pick_if.sv eh_sram_1p_free.sv eh_filter_init_free.sv eh_secded_enc.sv eh_secded_dec.sv eh_filter_pkg.sv eh_filter_bank.sv eh_filter_decode.sv eh_filter_err_report.sv eh_filter_plru_victim.sv eh_filter_row_enc.sv eh_filter_plru_update.sv eh_filter_lookup.sv eh_filter_walk_sched.sv eh_filter_walk_rows.sv eh_filter_walk.sv eh_filter_pipe.sv eh_filter_pipe_props.sv --top eh_filter_pipe_props
# The reader drives the stand-ins' free values with x, which later passes may fold, so they get free
# drivers before anything else runs.
setundef -anyseq w:*.any_data w:*.init_end %ci1
prep -top eh_filter_pipe_props

[files]
../../rtl/common/eh_pkg.sv
../../rtl/common/eh_secded_pkg.sv
../../rtl/common/eh_alloc_if.sv
../../rtl/common/eh_reissue_if.sv
../../rtl/common/eh_busy_if.sv
../../rtl/common/eh_f2_if.sv
../../rtl/common/eh_err_if.sv
../../rtl/common/eh_walk_if.sv
../../rtl/common/eh_inject_if.sv
../../rtl/filter/eh_walk_trk_if.sv
../../rtl/filter/eh_walk_pick_if.sv
eh_sram_1p_free.sv
eh_filter_init_free.sv
../../rtl/common/eh_secded_enc.sv
../../rtl/common/eh_secded_dec.sv
../../rtl/filter/eh_filter_pkg.sv
../../rtl/filter/eh_filter_bank.sv
../../rtl/filter/eh_filter_decode.sv
../../rtl/filter/eh_filter_err_report.sv
../../rtl/filter/eh_filter_plru_victim.sv
../../rtl/filter/eh_filter_row_enc.sv
../../rtl/filter/eh_filter_plru_update.sv
../../rtl/filter/eh_filter_lookup.sv
../../rtl/filter/eh_filter_walk_sched.sv
../../rtl/filter/eh_filter_walk_rows.sv
../../rtl/filter/eh_filter_walk.sv
../../rtl/filter/eh_filter_pipe.sv
eh_filter_pipe_props.sv
