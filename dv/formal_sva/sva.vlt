`verilator_config
// Tracking state and bench signals start from their declared values
lint_off -rule PROCASSINIT -file "*formal/*"
lint_off -rule PROCASSINIT -file "*dv/formal_sva/*"
// Activation counters are bumped in place inside clocked blocks
lint_off -rule BLKSEQ -file "*formal/*"
lint_off -rule BLKSEQ -file "*dv/formal_sva/*"
