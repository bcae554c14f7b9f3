[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D EH_TWO_SLICE eh_pkg.sv eh_rr_arb.sv eh_fifo.sv eh_age_matrix.sv eh_oldest_pick.sv eh_link_up_buffer.sv eh_link_down_merge.sv eh_link_split.sv eh_link_split_props.sv --top eh_link_split_props
cover: read_slang -D EH_TWO_SLICE eh_pkg.sv eh_rr_arb.sv eh_fifo.sv eh_age_matrix.sv eh_oldest_pick.sv eh_link_up_buffer.sv eh_link_down_merge.sv eh_link_split.sv eh_link_split_props.sv --top eh_link_split_props -G INVARIANTS=0
prep -top eh_link_split_props

[files]
../../rtl/common/eh_pkg.sv
../../rtl/common/eh_rr_arb.sv
../../rtl/common/eh_fifo.sv
../../rtl/ingress/eh_age_matrix.sv
../../rtl/ingress/eh_oldest_pick.sv
../../rtl/split/eh_link_up_buffer.sv
../../rtl/split/eh_link_down_merge.sv
../../rtl/split/eh_link_split.sv
eh_link_split_props.sv
