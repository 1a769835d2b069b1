# Transmit lane adapter against mutant m32 at MAX_LANES 4, both clocks free
# within the ratio of 360 MHz to 250 MHz. Lane words are cut to one bit before
# the proof, and the uninitialized data registers start at zero in both
# copies. The original task proves that the original's torn flag never meets
# a ready lane FIFO, assuming the lane FIFO's own assertions and that it is
# never full outside a clear. The miter task proves equal outputs given that.
[tasks]
original
miter

[options]
mode prove
original: depth 24
miter: depth 4
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal cll_formal_gff.v
original: read_slang --single-unit --no-synthesis-define -D FORMAL -D GOLD_ONLY -I . cll_assert_formal.svh cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_lane_tx_core.sv cll_lane_tx_phy.sv cll_lane_adapter_tx.sv cll_lane_tx_core_m32.sv cll_lane_adapter_tx_m32.sv cll_lane_adapter_tx_m32_miter.sv --top cll_lane_adapter_tx_m32_miter
miter: read_slang --single-unit --no-synthesis-define -D FORMAL -I . cll_assert_formal.svh cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_lane_tx_core.sv cll_lane_tx_phy.sv cll_lane_adapter_tx.sv cll_lane_tx_core_m32.sv cll_lane_adapter_tx_m32.sv cll_lane_adapter_tx_m32_miter.sv --top cll_lane_adapter_tx_m32_miter
prep -top cll_lane_adapter_tx_m32_miter
chformal -assert -remove c:u_mutant.*
original: chformal -assert2assume c:u_gold.g_lane*
chformal -assert -remove c:u_gold.*
memory_map
opt -full
zinit -all
techmap
opt -full
opt_dff -sat
opt -full

[files]
../common/cll_formal_gff.v
../common/cll_assert_formal.svh
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_sync.sv
../../rtl/cll_rst_sync.sv
../../rtl/cll_async_fifo.sv
../../rtl/cll_lane_tx_core.sv
../../rtl/cll_lane_tx_phy.sv
../../rtl/cll_lane_adapter_tx.sv
cll_lane_tx_core_m32.sv
cll_lane_adapter_tx_m32.sv
cll_lane_adapter_tx_m32_miter.sv
