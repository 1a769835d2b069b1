# Async FIFO at DEPTH 4 with 16-bit tags and both clocks free. The traffic task
# resets both sides once at the start, the flush task adds flushes on either
# side at any time, and the reset task adds resets of either side at any time.
# The reset_deep task is the reset task run deeper, to 52 steps.
[tasks]
traffic
flush
reset
reset_deep

[options]
mode bmc
multiclock on
traffic: depth 40
flush: depth 44
reset: depth 44
reset_deep: depth 52

[engines]
smtbmc bitwuzla

[script]
traffic: read_slang --no-synthesis-define -D FORMAL -I . cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
flush: read_slang --no-synthesis-define -D FORMAL -D FLUSHES -I . cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
reset: read_slang --no-synthesis-define -D FORMAL -D FLUSHES -D MIDRUN_RESETS -I . cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
reset_deep: read_slang --no-synthesis-define -D FORMAL -D FLUSHES -D MIDRUN_RESETS -I . cll_pkg.sv cll_sync.sv cll_rst_sync.sv cll_async_fifo.sv cll_async_fifo_props.sv --top cll_async_fifo_props
prep -top cll_async_fifo_props

[files]
../../rtl/cll_assert.svh
../../rtl/cll_pkg.sv
../../rtl/cll_sync.sv
../../rtl/cll_rst_sync.sv
../../rtl/cll_async_fifo.sv
cll_async_fifo_props.sv
