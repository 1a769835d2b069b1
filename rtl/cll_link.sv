// Caddis-LL link layer top level. Messages from the AXI4-Stream slave ports are
// packed into flits, sequenced, protected by CRC and FEC and striped onto the
// lanes. Received lanes are aligned, decoded, reordered and unpacked onto the
// master ports. Feedback (ack, NAK, credit) rides in every flit's control word.

`include "cll_assert.svh"

module cll_link
  import cll_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH  = DEF_REPLAY_DEPTH,
    parameter int unsigned REORDER_DEPTH = DEF_REORDER_DEPTH,
    parameter int unsigned RX_VC_SLOTS   = DEF_RX_VC_SLOTS
) (
    // Clocks and resets
    input logic clk_i,
    input logic rst_ni,
    input logic lane_clk_i,
    input logic lane_rst_ni,

    // Message transmit, one AXI4-Stream slave per channel
    input  logic [NUM_VC-1:0]                  s_axis_tvalid_i,
    output logic [NUM_VC-1:0]                  s_axis_tready_o,
    input  logic [NUM_VC-1:0][AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [NUM_VC-1:0][AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic [NUM_VC-1:0]                  s_axis_tlast_i,

    // Message receive, one AXI4-Stream master per channel
    output logic [NUM_VC-1:0]                  m_axis_tvalid_o,
    input  logic [NUM_VC-1:0]                  m_axis_tready_i,
    output logic [NUM_VC-1:0][AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic [NUM_VC-1:0][AXIS_KEEP_W-1:0] m_axis_tkeep_o,
    output logic [NUM_VC-1:0]                  m_axis_tlast_o,

    // PHY, lane clock domain
    output logic [MAX_LANES-1:0][LANE_W-1:0] phy_tx_data_o,
    output logic [MAX_LANES-1:0]             phy_tx_valid_o,
    input  logic [MAX_LANES-1:0][LANE_W-1:0] phy_rx_data_i,
    input  logic [MAX_LANES-1:0]             phy_rx_valid_i,
    input  logic [MAX_LANES-1:0]             phy_lock_i,
    input  logic [MAX_LANES-1:0]             phy_sig_det_i,
    output logic [MAX_LANES-1:0]             phy_rst_req_o,
    input  logic [MAX_LANES-1:0]             phy_rst_ack_i,

    // APB4 control, core clock domain
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [           2:0] pprot_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  // Reset release and clock crossings
  logic core_rst_n;
  logic lane_rst_n;
  logic [MAX_LANES-1:0] phy_lock_sync;
  logic [MAX_LANES-1:0] phy_sig_det_sync;
  logic [MAX_LANES-1:0] phy_rst_ack_sync;
  logic [MAX_LANES-1:0] phy_rst_req_core;
  logic lane_in_reset;

  cll_link_sync u_sync (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lane_clk_i        (lane_clk_i),
      .lane_rst_ni       (lane_rst_ni),
      .core_rst_no       (core_rst_n),
      .lane_rst_no       (lane_rst_n),
      .lane_in_reset_o   (lane_in_reset),
      .phy_lock_i        (phy_lock_i),
      .phy_sig_det_i     (phy_sig_det_i),
      .phy_rst_ack_i     (phy_rst_ack_i),
      .phy_lock_sync_o   (phy_lock_sync),
      .phy_sig_det_sync_o(phy_sig_det_sync),
      .phy_rst_ack_sync_o(phy_rst_ack_sync),
      .phy_rst_req_i     (phy_rst_req_core),
      .phy_rst_req_o     (phy_rst_req_o)
  );

  // Shared control
  cll_cfg_t cfg;
  cll_link_ctrl_t link_ctrl;
  logic [MAX_LANES-1:0] lane_silent;
  cll_status_t status;

  cll_pk_events_t pk_events;
  cll_tx_events_t tx_events;
  cll_dec_events_t dec_events;
  cll_ro_events_t ro_events;
  cll_up_events_t up_events;
  cll_lt_events_t lt_events;

  // Packer to credit manager and sequencer
  logic [NUM_VC-1:0][SLOT_ACC_W-1:0] credit_avail;
  logic [NUM_VC-1:0][2:0] credit_take;
  logic pk_flit_valid;
  logic pk_flit_ready;
  cll_tx_flit_t pk_flit;

  // Receive feedback to the transmit side
  logic fb_valid;
  cll_feedback_t fb;
  logic [SEQ_W-1:0] rx_ack;
  logic [SEQ_W-1:0] rx_expected;
  logic nak_valid;
  logic nak_pop;
  cll_nak_t nak;
  cll_credit_field_t credit_field;
  logic credit_field_take;
  logic [NUM_VC-1:0][2:0] rx_freed;
  logic [NUM_VC-1:0][SLOT_ACC_W-1:0] rx_used;

  // Transmit beat pipeline
  logic seq_beat_valid;
  cll_beat_t seq_beat;
  logic crc_beat_valid;
  cll_beat_t crc_beat;
  logic fec_beat_valid;
  cll_beat_t fec_beat;
  logic fill_beat_valid;
  cll_beat_t fill_beat;
  logic tx_issue;
  logic tx_room;
  logic replay_retrain;
  logic [SEQ_W-1:0] tx_next_seq;
  logic [SEQ_W-1:0] tx_acked;

  // Training words
  logic train_mode;
  logic train_ready;
  logic [MAX_LANES-1:0][LANE_W-1:0] train_word;

  // Receive path
  logic [MAX_LANES-1:0] rx_word_valid;
  logic [MAX_LANES-1:0][LANE_W-1:0] rx_word;
  logic align_restart;
  logic [MAX_LANES-1:0] align_lanes;
  logic align_marker;
  logic [MAX_LANES-1:0] lane_locked;
  logic deskewed;
  logic ts_col;
  logic [MAX_LANES-1:0] ts_valid;
  cll_ts_word_t [MAX_LANES-1:0] ts_word;
  logic col_valid;
  logic col_first;
  logic col_train_seen;
  logic col_train_all;
  logic [MAX_LANES-1:0][LANE_W-1:0] col_words;
  logic rx_beat_valid;
  logic rx_beat_train_seen;
  logic rx_beat_train_all;
  cll_beat_t rx_beat;
  logic dec_valid;
  cll_rx_beat_t dec_beat;
  logic dec_train_all;
  logic rel_valid;
  cll_rx_beat_t rel_beat;

  // Transmit
  cll_tx_packer u_tx_packer (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .link_ctrl_i    (link_ctrl),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .credit_avail_i (credit_avail),
      .credit_take_o  (credit_take),
      .flit_valid_o   (pk_flit_valid),
      .flit_o         (pk_flit),
      .flit_ready_i   (pk_flit_ready),
      .events_o       (pk_events)
  );

  cll_credit_mgr #(
      .RX_VC_SLOTS(RX_VC_SLOTS)
  ) u_credit_mgr (
      .clk_i              (clk_i),
      .rst_ni             (core_rst_n),
      .link_ctrl_i        (link_ctrl),
      .credit_take_i      (credit_take),
      .credit_avail_o     (credit_avail),
      .fb_valid_i         (fb_valid),
      .fb_i               (fb),
      .rx_freed_i         (rx_freed),
      .rx_used_i          (rx_used),
      .credit_field_o     (credit_field),
      .credit_field_take_i(credit_field_take)
  );

  cll_tx_seq #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_tx_seq (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .cfg_i        (cfg),
      .link_ctrl_i  (link_ctrl),
      .flit_valid_i (pk_flit_valid),
      .flit_i       (pk_flit),
      .flit_ready_o (pk_flit_ready),
      .fb_valid_i   (fb_valid),
      .fb_i         (fb),
      .lane_room_i  (tx_room),
      .issue_o      (tx_issue),
      .beat_valid_o (seq_beat_valid),
      .beat_o       (seq_beat),
      .retrain_req_o(replay_retrain),
      .next_seq_o   (tx_next_seq),
      .acked_o      (tx_acked),
      .events_o     (tx_events)
  );

  // CRC and parity side by side, the encoder reading the still empty CRC bytes
  // as zero, and the control fill completes both
  cll_crc64_gen u_crc64_gen (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .flush_i     (link_ctrl.flush),
      .beat_valid_i(seq_beat_valid),
      .beat_i      (seq_beat),
      .beat_valid_o(crc_beat_valid),
      .beat_o      (crc_beat)
  );

  cll_fec_enc u_fec_enc (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .flush_i     (link_ctrl.flush),
      .beat_valid_i(seq_beat_valid),
      .beat_i      (seq_beat),
      .beat_valid_o(fec_beat_valid),
      .beat_o      (fec_beat)
  );

  cll_tx_ctrl_fill u_tx_ctrl_fill (
      .clk_i              (clk_i),
      .rst_ni             (core_rst_n),
      .flush_i            (link_ctrl.flush),
      .beat_valid_i       (crc_beat_valid),
      .beat_i             (crc_beat),
      .parity_valid_i     (fec_beat_valid),
      .parity_beat_i      (fec_beat),
      .rx_ack_i           (rx_ack),
      .nak_valid_i        (nak_valid),
      .nak_i              (nak),
      .nak_pop_o          (nak_pop),
      .credit_field_i     (credit_field),
      .credit_field_take_o(credit_field_take),
      .beat_valid_o       (fill_beat_valid),
      .beat_o             (fill_beat)
  );

  cll_lane_adapter_tx u_lane_adapter_tx (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .lane_clk_i    (lane_clk_i),
      .lane_rst_ni   (lane_rst_n),
      .link_ctrl_i   (link_ctrl),
      .lane_disable_i(lane_silent),
      .beat_valid_i  (fill_beat_valid),
      .beat_i        (fill_beat),
      .issue_i       (tx_issue),
      .room_o        (tx_room),
      .train_mode_i  (train_mode),
      .train_word_i  (train_word),
      .train_ready_o (train_ready),
      .phy_tx_data_o (phy_tx_data_o),
      .phy_tx_valid_o(phy_tx_valid_o)
  );

  // Receive
  cll_lane_adapter_rx u_lane_adapter_rx (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .lane_clk_i    (lane_clk_i),
      .lane_rst_ni   (lane_rst_n),
      .flush_i       (link_ctrl.flush),
      .phy_rx_data_i (phy_rx_data_i),
      .phy_rx_valid_i(phy_rx_valid_i),
      .word_valid_o  (rx_word_valid),
      .word_o        (rx_word)
  );

  cll_rx_aligner u_rx_aligner (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .link_ctrl_i     (link_ctrl),
      .restart_i       (align_restart),
      .lanes_i         (align_lanes),
      .take_marker_i   (align_marker),
      .word_valid_i    (rx_word_valid),
      .word_i          (rx_word),
      .lane_locked_o   (lane_locked),
      .deskewed_o      (deskewed),
      .ts_col_o        (ts_col),
      .ts_valid_o      (ts_valid),
      .ts_o            (ts_word),
      .col_valid_o     (col_valid),
      .col_first_o     (col_first),
      .col_train_seen_o(col_train_seen),
      .col_train_all_o (col_train_all),
      .col_words_o     (col_words)
  );

  cll_lane_destripe u_lane_destripe (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .link_ctrl_i      (link_ctrl),
      .col_valid_i      (col_valid),
      .col_first_i      (col_first),
      .col_train_seen_i (col_train_seen),
      .col_train_all_i  (col_train_all),
      .col_words_i      (col_words),
      .beat_valid_o     (rx_beat_valid),
      .beat_o           (rx_beat),
      .beat_train_seen_o(rx_beat_train_seen),
      .beat_train_all_o (rx_beat_train_all)
  );

  cll_rx_decode u_rx_decode (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .flush_i          (link_ctrl.flush),
      .beat_valid_i     (rx_beat_valid),
      .beat_i           (rx_beat),
      .beat_train_seen_i(rx_beat_train_seen),
      .beat_train_all_i (rx_beat_train_all),
      .out_valid_o      (dec_valid),
      .out_o            (dec_beat),
      .out_train_all_o  (dec_train_all),
      .events_o         (dec_events)
  );

  cll_rx_reorder #(
      .REORDER_DEPTH(REORDER_DEPTH)
  ) u_rx_reorder (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .cfg_i      (cfg),
      .link_ctrl_i(link_ctrl),
      .in_valid_i (dec_valid),
      .in_i       (dec_beat),
      .out_valid_o(rel_valid),
      .out_o      (rel_beat),
      .fb_valid_o (fb_valid),
      .fb_o       (fb),
      .ack_o      (rx_ack),
      .expected_o (rx_expected),
      .nak_valid_o(nak_valid),
      .nak_o      (nak),
      .nak_pop_i  (nak_pop),
      .flit_sent_i(credit_field_take),
      .events_o   (ro_events)
  );

  cll_rx_unpacker #(
      .RX_VC_SLOTS(RX_VC_SLOTS)
  ) u_rx_unpacker (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .link_ctrl_i    (link_ctrl),
      .in_valid_i     (rel_valid),
      .in_i           (rel_beat),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .freed_o        (rx_freed),
      .used_o         (rx_used),
      .events_o       (up_events)
  );

  // Training
  cll_ltssm #(
      .REPLAY_DEPTH (REPLAY_DEPTH),
      .REORDER_DEPTH(REORDER_DEPTH)
  ) u_ltssm (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .cfg_i           (cfg),
      .phy_lock_i      (phy_lock_sync),
      .phy_sig_det_i   (phy_sig_det_sync),
      .phy_rst_ack_i   (phy_rst_ack_sync),
      .phy_rst_req_o   (phy_rst_req_core),
      .lane_in_reset_i (lane_in_reset),
      .lane_locked_i   (lane_locked),
      .deskewed_i      (deskewed),
      .ts_col_i        (ts_col),
      .ts_valid_i      (ts_valid),
      .ts_i            (ts_word),
      .align_restart_o (align_restart),
      .align_lanes_o   (align_lanes),
      .align_marker_o  (align_marker),
      .train_mode_o    (train_mode),
      .train_word_o    (train_word),
      .train_ready_i   (train_ready),
      .lane_silent_o   (lane_silent),
      .dec_valid_i     (dec_valid),
      .dec_i           (dec_beat),
      .dec_train_all_i (dec_train_all),
      .replay_retrain_i(replay_retrain),
      .rx_expected_i   (rx_expected),
      .link_ctrl_o     (link_ctrl),
      .state_o         (status.state),
      .width_log2_o    (status.width_log2),
      .lanes_reversed_o(status.lanes_reversed),
      .events_o        (lt_events)
  );

  assign status.rx_lane_locked = lane_locked;
  assign status.tx_next_seq = tx_next_seq;
  assign status.tx_acked = tx_acked;
  assign status.rx_expected = rx_expected;

  // Registers
  cll_regs #(
      .REPLAY_DEPTH (REPLAY_DEPTH),
      .REORDER_DEPTH(REORDER_DEPTH),
      .RX_VC_SLOTS  (RX_VC_SLOTS)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pprot_i     (pprot_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .cfg_o       (cfg),
      .status_i    (status),
      .pk_events_i (pk_events),
      .tx_events_i (tx_events),
      .dec_events_i(dec_events),
      .ro_events_i (ro_events),
      .up_events_i (up_events),
      .lt_events_i (lt_events)
  );

  `CLL_ASSERT_KNOWN(link_ctrl_known_a, link_ctrl, clk_i, core_rst_n)
  `CLL_ASSERT_KNOWN(tx_valid_known_a, phy_tx_valid_o, lane_clk_i, lane_rst_n)

  // The flush comes two cycles after the resend that reached the replay limit
  // issued, so the sequencer drops that resend before its first beat leaves
  `CLL_ASSERT(limit_resend_flushed_a, (replay_retrain && link_ctrl.active) |=> link_ctrl.flush,
              clk_i, core_rst_n)

endmodule
