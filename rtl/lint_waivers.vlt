`verilator_config

// the package holds constants for every unit and build, so each build leaves some unread
lint_off -rule UNUSEDPARAM -file "*rtl/pcp_pkg.sv"

// the block reset is the asynchronous reset of every flop, and it is also sampled by the
// assertions' disable iff, by the reset synchronizer's own stages and by the response readies
lint_off -rule SYNCASYNCNET -file "*rtl/*"
