[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D EH_TWO_SLICE eh_pkg.sv eh_rr_arb.sv eh_fifo.sv eh_io_split.sv eh_io_split_props.sv --top eh_io_split_props
prep -top eh_io_split_props

[files]
../../rtl/common/eh_pkg.sv
../../rtl/common/eh_rr_arb.sv
../../rtl/common/eh_fifo.sv
../../rtl/split/eh_io_split.sv
eh_io_split_props.sv
