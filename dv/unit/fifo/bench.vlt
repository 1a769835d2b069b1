`verilator_config
// Bench counters and tracking state start from their declared values
lint_off -rule PROCASSINIT -file "*dv/unit/fifo/*"
// Counters and time stamps are updated in place inside clocked blocks
lint_off -rule BLKSEQ -file "*dv/unit/fifo/*"
// The phase bin is an int index of which only the low bits matter
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/fifo/*" -match "*'bin'*"
// The metastability model settles its first flop 1 ps after the edge, in a
// block apart from its asynchronous reset
lint_off -rule MULTIDRIVEN -file "*dv/unit/fifo/cll_sync_meta.sv"
