# Reorder engine at REORDER_DEPTH 32 and MAX_LANES 8 (one beat per flit). With
# the NAK front logic a depth of 9 did not finish within seven minutes, so the
# proof stops at 8.
[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang --no-synthesis-define -D FORMAL -D CLL_MAX_LANES=8 -I . cll_pkg.sv cll_ram_1r1w.sv cll_rx_reorder_first.sv cll_rx_reorder_nak.sv cll_rx_reorder.sv cll_rx_reorder_props.sv --top cll_rx_reorder_props
prep -top cll_rx_reorder_props

[files]
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_ram_1r1w.sv
../../rtl/cll_rx_reorder_first.sv
../../rtl/cll_rx_reorder_nak.sv
../../rtl/cll_rx_reorder.sv
cll_rx_reorder_props.sv
