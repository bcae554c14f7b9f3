[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang eh_pkg.sv eh_pe_pkg.sv eh_snp_if.sv eh_upev_if.sv eh_fence_if.sv eh_fifo.sv eh_agent_timer.sv eh_snp_collect.sv eh_snoop_unit.sv eh_snoop_unit_props.sv --top eh_snoop_unit_props
prep -top eh_snoop_unit_props

[files]
../../rtl/common/eh_pkg.sv
../../rtl/engine/eh_pe_pkg.sv
../../rtl/common/eh_snp_if.sv
../../rtl/common/eh_upev_if.sv
../../rtl/common/eh_fence_if.sv
../../rtl/common/eh_fifo.sv
../../rtl/err/eh_agent_timer.sv
../../rtl/snoop/eh_snp_collect.sv
../../rtl/snoop/eh_snoop_unit.sv
eh_snoop_unit_props.sv
