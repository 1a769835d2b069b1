# Reorder engine at REORDER_DEPTH 32 and MAX_LANES 8 (one beat per flit). Each
# task keeps only its own assertions, because the solver time grows with every
# assertion in the cone. Each step takes two to three times as long as the one
# before, and the depths stop where the last step takes over a minute. The
# renak task holds renak_interval at 1 and the width at x8, where a re-NAK
# comes soonest, and its depth leaves one step past the first at which a
# re-NAK one tick late fails.
[tasks]
order
nak
renak
unit

[options]
mode bmc
order: depth 12
nak: depth 10
renak: depth 17
unit: depth 8

[engines]
abc bmc3

[script]
~renak: read_slang --no-synthesis-define -D FORMAL -D CLL_MAX_LANES=8 -I . cll_pkg.sv cll_ram_1r1w.sv cll_rx_reorder_first.sv cll_rx_reorder_copy.sv cll_rx_reorder_nak.sv cll_rx_reorder.sv cll_rx_reorder_props.sv --top cll_rx_reorder_props
renak: read_slang --no-synthesis-define -D FORMAL -D RENAK_ONLY -D CLL_MAX_LANES=8 -I . cll_pkg.sv cll_ram_1r1w.sv cll_rx_reorder_first.sv cll_rx_reorder_copy.sv cll_rx_reorder_nak.sv cll_rx_reorder.sv cll_rx_reorder_props.sv --top cll_rx_reorder_props
prep -top cll_rx_reorder_props
order: chformal -assert -remove t:$check c:released_* c:held_* c:ack_lead_a c:window_a c:monotonic_a c:release_progress_a c:expected_not_held_a %u %u %u %u %u %u %d
nak: chformal -assert -remove t:$check c:nak_* c:renak_* %u %d
renak: chformal -assert -remove t:$check c:renak_progress_a %d
unit: chformal -assert -remove t:$check c:u_reorder.* %d

[files]
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_ram_1r1w.sv
../../rtl/cll_rx_reorder_first.sv
../../rtl/cll_rx_reorder_copy.sv
../../rtl/cll_rx_reorder_nak.sv
../../rtl/cll_rx_reorder.sv
cll_rx_reorder_props.sv
