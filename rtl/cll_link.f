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
rtl/cll_tx_pack_grant.sv
rtl/cll_tx_packer.sv
rtl/cll_credit_mgr.sv
rtl/cll_tx_seq.sv
rtl/cll_crc64_gen.sv
rtl/cll_fec_enc.sv
rtl/cll_tx_ctrl_fill.sv
rtl/cll_lane_tx_core.sv
rtl/cll_lane_tx_phy.sv
rtl/cll_lane_adapter_tx.sv
rtl/cll_lane_adapter_rx.sv
rtl/cll_rx_deskew.sv
rtl/cll_rx_aligner.sv
rtl/cll_lane_destripe.sv
rtl/cll_crc64_chk.sv
rtl/cll_fec_syndrome.sv
rtl/cll_fec_solver.sv
rtl/cll_fec_chien.sv
rtl/cll_fec_forney.sv
rtl/cll_fec_err_beat.sv
rtl/cll_fec_dec.sv
rtl/cll_rx_decode_core.sv
rtl/cll_rx_decode.sv
rtl/cll_rx_reorder_first.sv
rtl/cll_rx_reorder_copy.sv
rtl/cll_rx_reorder_nak.sv
rtl/cll_rx_reorder.sv
rtl/cll_rx_unpack_vc.sv
rtl/cll_rx_unpacker.sv
rtl/cll_ltssm_ts_crc.sv
rtl/cll_ltssm_ts_gen.sv
rtl/cll_ltssm_lane_map.sv
rtl/cll_ltssm_phy_reset.sv
rtl/cll_ltssm_select.sv
rtl/cll_ltssm_causes.sv
rtl/cll_ltssm.sv
rtl/cll_regs_log.sv
rtl/cll_regs.sv
rtl/cll_link_sync.sv
rtl/cll_link.sv
