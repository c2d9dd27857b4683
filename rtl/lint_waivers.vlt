`verilator_config

// the package holds constants for every unit and build, so each build leaves some unread
lint_off -rule UNUSEDPARAM -file "*rtl/pcp_pkg.sv"

// the synchronizer's first stage feeds its second stage, whose output is the async reset of the block
lint_off -rule SYNCASYNCNET -file "*rtl/common/pcp_reset_sync.sv" -match "*sync_q*"

// only the reset synchronizer's assertion samples the raw reset on the clock
lint_off -rule SYNCASYNCNET -file "*rtl/pcp_top.sv" -match "*'rst_ni'*"
