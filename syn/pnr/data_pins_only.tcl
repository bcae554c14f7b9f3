# The reset net drives every register unbuffered until repair_design, so its recovery and removal
# checks would steer the early repairs. They come back in the next step, which starts afresh.
set ::sta_recovery_removal_checks_enabled 0
