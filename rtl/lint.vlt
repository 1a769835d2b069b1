`verilator_config
// Package constants are shared by all units; not every build uses every one
lint_off -rule UNUSEDPARAM -file "*cll_pkg.sv"
// Assertions sample the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET
