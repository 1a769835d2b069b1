+incdir+rtl
rtl/cll_pkg.sv
rtl/cll_sync.sv
rtl/cll_rst_sync.sv
rtl/cll_clock_gate.sv
rtl/cll_ram_sp.sv
rtl/cll_ram_1r1w.sv
rtl/cll_link.sv
