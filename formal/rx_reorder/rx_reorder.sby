# Reorder engine at REORDER_DEPTH 32 and MAX_LANES 8 (one beat per flit). Each
# task keeps only its own assertions, because the solver time grows with every
# assertion in the cone. Each step takes two to three times as long as the one
# before, and the depths stop where the last step takes over a minute. The
# renak task holds renak_interval at 1 and the width at x8, where a re-NAK
# comes soonest, and its depth leaves one step past the first at which a
# re-NAK one tick late fails. The arrival tasks check that the NAK tracker's
# match on an arriving seq agrees with a match on the write stage's fill, at x8
# and at MAX_LANES 4 (two beats per flit), with a partner restart in any cycle.
# A copy's own flit can arrive at step 12 at x8 and at step 13 at x4 at the
# earliest, so within its depth arrive_x4 checks the head case only. The
# arrive_cover task shows that arrive reaches each case it is meant to check.
[tasks]
order main
nak main
renak
unit main
arrive arrival
arrive_x4 arrival
arrive_cover arrival arrive

[options]
~arrive_cover: mode bmc
arrive_cover: mode cover
order: depth 12
nak: depth 10
renak: depth 17
unit: depth 8
arrive: depth 13
arrive_x4: depth 12

[engines]
~arrive_cover: abc bmc3
arrive_cover: smtbmc yices

[script]
main: read_slang --no-synthesis-define -D FORMAL -D CLL_MAX_LANES=8 -I . cll_pkg.sv cll_ram_1r1w.sv cll_rx_reorder_first.sv cll_rx_reorder_copy.sv cll_rx_reorder_nak.sv cll_rx_reorder.sv cll_rx_reorder_props.sv --top cll_rx_reorder_props
arrive: read_slang --no-synthesis-define -D FORMAL -D ANY_RESTART -D CLL_MAX_LANES=8 -I . cll_pkg.sv cll_ram_1r1w.sv cll_rx_reorder_first.sv cll_rx_reorder_copy.sv cll_rx_reorder_nak.sv cll_rx_reorder.sv cll_rx_reorder_props.sv cll_rx_reorder_nak_agree.sv --top cll_rx_reorder_props
arrive_x4: read_slang --no-synthesis-define -D FORMAL -D ANY_RESTART -D CLL_MAX_LANES=4 -I . cll_pkg.sv cll_ram_1r1w.sv cll_rx_reorder_first.sv cll_rx_reorder_copy.sv cll_rx_reorder_nak.sv cll_rx_reorder.sv cll_rx_reorder_props.sv cll_rx_reorder_nak_agree.sv --top cll_rx_reorder_props
renak: read_slang --no-synthesis-define -D FORMAL -D RENAK_ONLY -D CLL_MAX_LANES=8 -I . cll_pkg.sv cll_ram_1r1w.sv cll_rx_reorder_first.sv cll_rx_reorder_copy.sv cll_rx_reorder_nak.sv cll_rx_reorder.sv cll_rx_reorder_props.sv --top cll_rx_reorder_props
prep -top cll_rx_reorder_props
order: chformal -assert -remove t:$check c:released_* c:held_* c:ack_lead_a c:window_a c:monotonic_a c:release_progress_a c:expected_not_held_a %u %u %u %u %u %u %d
nak: chformal -assert -remove t:$check c:nak_* c:renak_* %u %d
renak: chformal -assert -remove t:$check c:renak_progress_a %d
unit: chformal -assert -remove t:$check c:u_reorder.* %d
arrival: chformal -assert -remove t:$check c:u_reorder.u_nak.fill_arrives_a c:u_reorder.u_nak.head_arrival_fills_a c:u_reorder.u_nak.copy_arrival_fills_a c:u_reorder.u_nak.u_agree.* %u %u %u %d

[files]
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_ram_1r1w.sv
../../rtl/cll_rx_reorder_first.sv
../../rtl/cll_rx_reorder_copy.sv
../../rtl/cll_rx_reorder_nak.sv
../../rtl/cll_rx_reorder.sv
cll_rx_reorder_props.sv
cll_rx_reorder_nak_agree.sv
