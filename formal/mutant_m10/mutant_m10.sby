# De-striper against mutant m10 at MAX_LANES 4. The lane words are cut to one
# bit before the proof, and the uninitialized data registers start at zero in
# both copies.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --single-unit --no-synthesis-define -D FORMAL -I . cll_assert_formal.svh cll_pkg.sv cll_lane_destripe.sv cll_lane_destripe_m10.sv cll_lane_destripe_m10_miter.sv --top cll_lane_destripe_m10_miter
prep -top cll_lane_destripe_m10_miter
zinit -all
techmap
opt -full
opt_dff -sat
opt -full

[files]
../common/cll_assert_formal.svh
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_lane_destripe.sv
cll_lane_destripe_m10.sv
cll_lane_destripe_m10_miter.sv
