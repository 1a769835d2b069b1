# Sequencer against mutant m16 at REPLAY_DEPTH 32 and MAX_LANES 4, 2 and 8, and
# a cover run at MAX_LANES 4 that reaches the fault and a beat after it. The
# payload is cut to one bit per beat before the proof, and the replay RAM keeps
# only the row bits that are not always written zero, which opt_mem drops once
# the beat select is mapped to gates. The data registers that have no reset
# start at zero in both copies, and the replay rows start equal. The steps of
# prep are spelled out without its check pass, which took about 100 s on the
# full-width rows. sby runs check on the reduced model. SYNTHESIS is defined to
# leave out the unit's resend filter checks, which use |=> and which read_slang
# cannot take. The unit assertions are removed from both copies anyway.
[tasks]
prove proofs lanes4
prove_lanes2 proofs
prove_lanes8 proofs
cover lanes4

[options]
proofs: mode prove
proofs: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
lanes4: read_slang --single-unit --no-synthesis-define -D SYNTHESIS -D FORMAL -I . cll_assert_formal.svh cll_pkg.sv cll_ram_sp.sv cll_tx_seq.sv cll_tx_seq_m16.sv cll_tx_seq_m16_miter.sv --top cll_tx_seq_m16_miter
prove_lanes2: read_slang --single-unit --no-synthesis-define -D SYNTHESIS -D FORMAL -D CLL_MAX_LANES=2 -I . cll_assert_formal.svh cll_pkg.sv cll_ram_sp.sv cll_tx_seq.sv cll_tx_seq_m16.sv cll_tx_seq_m16_miter.sv --top cll_tx_seq_m16_miter
prove_lanes8: read_slang --single-unit --no-synthesis-define -D SYNTHESIS -D FORMAL -D CLL_MAX_LANES=8 -I . cll_assert_formal.svh cll_pkg.sv cll_ram_sp.sv cll_tx_seq.sv cll_tx_seq_m16.sv cll_tx_seq_m16_miter.sv --top cll_tx_seq_m16_miter
hierarchy -check -top cll_tx_seq_m16_miter
proc
future
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast
chformal -assert -remove c:u_gold.* c:u_mutant.*
techmap t:$shiftx t:$shift t:$bmux t:$pmux
opt -full
opt_mem
opt_clean
zinit -all
opt -full

[files]
../common/cll_assert_formal.svh
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_ram_sp.sv
../../rtl/cll_tx_seq.sv
cll_tx_seq_m16.sv
cll_tx_seq_m16_miter.sv
