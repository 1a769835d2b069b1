+incdir+rtl
rtl/cll_pkg.sv
rtl/cll_gf_pkg.sv
rtl/cll_sync.sv
rtl/cll_rst_sync.sv
rtl/cll_clock_gate.sv
rtl/cll_ram_sp.sv
rtl/cll_ram_1r1w.sv
rtl/cll_async_fifo.sv
rtl/cll_tx_pack_lane.sv
rtl/cll_tx_packer.sv
rtl/cll_credit_mgr.sv
rtl/cll_lane_adapter_tx.sv
rtl/cll_lane_adapter_rx.sv
rtl/cll_rx_aligner.sv
rtl/cll_lane_destripe.sv
rtl/cll_rx_unpack_vc.sv
rtl/cll_rx_unpacker.sv
rtl/cll_ltssm_ts_crc.sv
rtl/cll_ltssm_ts_gen.sv
rtl/cll_ltssm_lane_map.sv
rtl/cll_ltssm.sv
rtl/cll_regs_log.sv
rtl/cll_regs.sv
rtl/cll_link.sv
