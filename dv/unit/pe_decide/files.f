rtl/common/eh_pkg.sv
rtl/engine/eh_pe_pkg.sv
rtl/engine/eh_pe_decide.sv
dv/unit/pe_decide/tb_pe_decide.sv
