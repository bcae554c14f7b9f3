`verilator_config

// Poison travels with each beat in the slot; the per-read summary is left for the error counters.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/eh_memreq_if.sv" -match "*'rd_done_poison'*"

// The requester's decided way holds the victim's way busy, so the tracker table needs no copy of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/eh_trk_ctl_if.sv" -match "*'victim_way'*"

// Read only by the bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/eh_trk_ctl_if.sv" -match "*'open'*"

// A snooped cluster's kept-copy bit is implied by the snoop kind for every flow built so far.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/eh_upev_if.sv" -match "*'rsp'*"

// Sizes of the two-slice top, read only by its own units in the one-slice builds.
lint_off -rule UNUSEDPARAM -file "*rtl/common/eh_pkg.sv" -match "*'NUM_SLICES'*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/eh_pkg.sv" -match "*'TOP_*_W'*"
