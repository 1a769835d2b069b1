+incdir+rtl
rtl/cll_pkg.sv
rtl/cll_gf_pkg.sv
rtl/cll_sync.sv
rtl/cll_rst_sync.sv
rtl/cll_clock_gate.sv
rtl/cll_ram_sp.sv
rtl/cll_ram_1r1w.sv
rtl/cll_tx_pack_lane.sv
rtl/cll_tx_packer.sv
rtl/cll_credit_mgr.sv
rtl/cll_link.sv
