# Credit managers of both ends at NUM_VC 2 and RX_VC_SLOTS 32, and at 512, where
# the window is half the 1024-slot count space. The unit's own assertions use
# |-> and are read out with SYNTHESIS; they run in simulation.
[tasks]
main
main_512
fresh_field

[options]
main: mode prove
main: depth 8
main_512: mode prove
main_512: depth 8
fresh_field: mode bmc
fresh_field: depth 16

[engines]
smtbmc bitwuzla

[script]
main: read_slang -D FORMAL -D CLL_NUM_VC=2 -I . cll_pkg.sv cll_credit_mgr.sv cll_credit_mgr_props.sv --top cll_credit_mgr_props
main_512: read_slang -D FORMAL -D CLL_NUM_VC=2 -I . cll_pkg.sv cll_credit_mgr.sv cll_credit_mgr_props.sv --top cll_credit_mgr_props -G RX_VC_SLOTS=512
fresh_field: read_slang -D FORMAL -D FRESH_FIELD -D CLL_NUM_VC=2 -I . cll_pkg.sv cll_credit_mgr.sv cll_credit_mgr_props.sv --top cll_credit_mgr_props
prep -top cll_credit_mgr_props

[files]
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_credit_mgr.sv
cll_credit_mgr_props.sv
