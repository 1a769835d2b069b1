# Sequencer at REPLAY_DEPTH 32 and MAX_LANES 8 (one beat per flit). Each further
# step roughly doubles the run time, so the proof stops at 14. SYNTHESIS is
# defined to leave out the unit's resend filter checks, which use |=> and
# which read_slang cannot take. The other unit assertions stay in.
[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang --single-unit --no-synthesis-define -D SYNTHESIS -D FORMAL -D CLL_MAX_LANES=8 -I . cll_assert_formal.svh cll_pkg.sv cll_ram_sp.sv cll_tx_seq.sv cll_tx_seq_props.sv --top cll_tx_seq_props
prep -top cll_tx_seq_props

[files]
../common/cll_assert_formal.svh
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_ram_sp.sv
../../rtl/cll_tx_seq.sv
cll_tx_seq_props.sv
