`verilator_config
// Assertion macros sample the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET
// Testbench timing, stimulus arithmetic and model bookkeeping
lint_off -rule WIDTHTRUNC -file "*tb_cll_rx_reorder.sv"
lint_off -rule WIDTHEXPAND -file "*tb_cll_rx_reorder.sv"
lint_off -rule BLKSEQ -file "*tb_cll_rx_reorder.sv"
lint_off -rule INITIALDLY -file "*tb_cll_rx_reorder.sv"
lint_off -rule PROCASSINIT -file "*tb_cll_rx_reorder.sv"
// The RAM wrapper's macro threshold is unused in flop builds
lint_off -rule UNUSEDPARAM -file "*cll_ram_*.sv"
lint_off -rule WIDTHTRUNC -file "*tb_cll_tx_seq.sv"
lint_off -rule WIDTHEXPAND -file "*tb_cll_tx_seq.sv"
lint_off -rule BLKSEQ -file "*tb_cll_tx_seq.sv"
lint_off -rule PROCASSINIT -file "*tb_cll_tx_seq.sv"
