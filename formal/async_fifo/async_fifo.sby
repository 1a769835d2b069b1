# Async FIFO at DEPTH 4 with 16-bit tags and both clocks free. The traffic task
# resets both sides once at the start, the flush task adds flushes on either
# side at any time, and the reset task adds resets of either side at any time.
# The reset_deep task is the reset task run deeper, to 52 steps. The meta task
# is the reset task with a synchronizer model whose bits can resolve an edge
# apart, and adds that no torn pointer is used outside a hold. It also runs to
# 52 steps, because a pointer reset together with the request fails at step 44.
[tasks]
traffic
flush
reset
reset_deep
meta

[options]
mode bmc
multiclock on
traffic: depth 40
flush: depth 44
reset: depth 44
reset_deep: depth 52
meta: depth 52

[engines]
smtbmc bitwuzla

[script]
traffic: read_slang --no-synthesis-define -D FORMAL -I . cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
flush: read_slang --no-synthesis-define -D FORMAL -D FLUSHES -I . cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
reset: read_slang --no-synthesis-define -D FORMAL -D FLUSHES -D MIDRUN_RESETS -I . cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
reset_deep: read_slang --no-synthesis-define -D FORMAL -D FLUSHES -D MIDRUN_RESETS -I . cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
meta: read_verilog -formal cll_formal_gff.v cll_formal_any.v
meta: read_slang --no-synthesis-define -D FORMAL -D FLUSHES -D MIDRUN_RESETS -D META_SYNC -I . cll_pkg.sv cll_sync_meta.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
prep -top cll_async_fifo_props

[files]
../common/cll_formal_gff.v
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_sync.sv
../../rtl/cll_rst_sync.sv
../../rtl/cll_async_fifo.sv
cll_async_fifo_props.sv
cll_sync_meta.sv
cll_formal_any.v
