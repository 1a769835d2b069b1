// One link end for the training bench: LTSSM, lane adapters, aligner and
// de-striping, with a flit source standing in for the transmit pipeline

`include "cll_assert.svh"

module cll_train_side_tb
  import cll_pkg::*;
#(
    // Core cycles from a flit's issue to its first beat at the lane adapter
    parameter int unsigned SOURCE_DELAY   = 3,
    parameter int unsigned FILL_THRESHOLD = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lane_clk_i,
    input logic lane_rst_ni,

    input logic                 link_enable_i,
    input logic [MAX_LANES-1:0] lane_disable_i,
    input logic [         19:0] train_timeout_i,
    input logic                 retrain_req_i,
    input logic [          3:0] retrain_bad_flits_i,

    output logic [MAX_LANES-1:0][LANE_W-1:0] phy_tx_data_o,
    output logic [MAX_LANES-1:0]             phy_tx_valid_o,
    input  logic [MAX_LANES-1:0][LANE_W-1:0] phy_rx_data_i,
    input  logic [MAX_LANES-1:0]             phy_rx_valid_i,
    input  logic [MAX_LANES-1:0]             phy_lock_i,
    input  logic [MAX_LANES-1:0]             phy_sig_det_i,
    output logic [MAX_LANES-1:0]             phy_rst_req_o,
    input  logic [MAX_LANES-1:0]             phy_rst_ack_i,

    output logic [2:0] state_o,
    output logic [WIDTH_LOG_W-1:0] width_log2_o,
    output logic reversed_o,
    output logic [5:0] events_o,
    output logic resume_o,
    output logic partner_fresh_o,
    output logic [31:0] flits_sent_o,

    output logic                 rx_beat_valid_o,
    output logic                 rx_beat_first_o,
    output logic                 rx_beat_last_o,
    output logic                 rx_beat_bad_o,
    output logic [BEAT_BITS-1:0] rx_beat_data_o
);

  logic core_rst_n;
  logic lane_rst_n;

  cll_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  cll_rst_sync u_lane_rst_sync (
      .clk_i (lane_clk_i),
      .rst_ni(lane_rst_ni),
      .rst_no(lane_rst_n)
  );

  logic [MAX_LANES-1:0] lock_sync;
  logic [MAX_LANES-1:0] sig_det_sync;
  logic [MAX_LANES-1:0] rst_ack_sync;
  logic [MAX_LANES-1:0] rst_req_core;
  logic lane_rst_core_n;

  // Synchronizers as in cll_link
  cll_sync #(
      .WIDTH(2 * MAX_LANES)
  ) u_status_sync (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .d_i   ({phy_lock_i, phy_sig_det_i}),
      .q_o   ({lock_sync, sig_det_sync})
  );

  cll_sync #(
      .WIDTH      (MAX_LANES),
      .RESET_VALUE('1)
  ) u_rst_ack_sync (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .d_i   (phy_rst_ack_i),
      .q_o   (rst_ack_sync)
  );

  cll_sync #(
      .WIDTH(1)
  ) u_lane_rst_core_sync (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .d_i   (lane_rst_ni),
      .q_o   (lane_rst_core_n)
  );

  cll_sync #(
      .WIDTH(MAX_LANES)
  ) u_rst_req_sync (
      .clk_i (lane_clk_i),
      .rst_ni(lane_rst_n),
      .d_i   (rst_req_core),
      .q_o   (phy_rst_req_o)
  );

  cll_cfg_t cfg;

  always_comb begin
    cfg                   = '0;
    cfg.link_enable       = link_enable_i;
    cfg.retrain_req       = retrain_req_i;
    cfg.lane_disable      = lane_disable_i;
    cfg.train_timeout     = train_timeout_i;
    cfg.retrain_bad_flits = retrain_bad_flits_i;
  end

  cll_link_ctrl_t link_ctrl;
  cll_lt_state_e state;
  cll_lt_events_t events;
  logic train_mode;
  logic train_ready;
  logic [MAX_LANES-1:0][LANE_W-1:0] train_word;
  logic lane_room;
  logic [MAX_LANES-1:0] lane_silent;

  // Flit source: word 0 of a flit is its number, word j is a hash of both
  logic [31:0] flit_q;
  logic [BEAT_IDX_W-1:0] beat_q;
  logic sending_q;
  logic issue;
  logic [SOURCE_DELAY-1:0] pipe_valid_q;
  cll_beat_t pipe_beat_q[SOURCE_DELAY];
  cll_beat_t new_beat;

  assign issue = link_ctrl.active && !link_ctrl.flush && (sending_q || lane_room);

  always_comb begin
    new_beat.first = (beat_q == '0);
    new_beat.last  = (32'(beat_q) == BEATS_PER_FLIT - 1);
    for (int j = 0; j < BEAT_BITS / 32; j++) begin
      logic [31:0] index;
      index = 32'(beat_q) * (BEAT_BITS / 32) + 32'(j);
      new_beat.data[32*j+:32] = (index == 0) ? flit_q : (flit_q * 32'h9E37_79B1) ^ (index * 32'h85EB_CA6B);
    end
  end

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flit_q       <= '0;
      beat_q       <= '0;
      sending_q    <= 1'b0;
      pipe_valid_q <= '0;
    end else if (link_ctrl.flush) begin
      beat_q       <= '0;
      sending_q    <= 1'b0;
      pipe_valid_q <= '0;
    end else begin
      if (issue) begin
        sending_q <= !new_beat.last;
        beat_q    <= new_beat.last ? '0 : beat_q + 1'b1;
        if (new_beat.last) begin
          flit_q <= flit_q + 1;
        end
      end
      pipe_valid_q <= {pipe_valid_q[SOURCE_DELAY-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_beat_q[0] <= new_beat;
    for (int i = 1; i < SOURCE_DELAY; i++) begin
      pipe_beat_q[i] <= pipe_beat_q[i-1];
    end
  end

  cll_lane_adapter_tx #(
      .FILL_THRESHOLD(FILL_THRESHOLD)
  ) u_lane_adapter_tx (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .lane_clk_i    (lane_clk_i),
      .lane_rst_ni   (lane_rst_n),
      .link_ctrl_i   (link_ctrl),
      .lane_disable_i(lane_silent),
      .beat_valid_i  (pipe_valid_q[SOURCE_DELAY-1]),
      .beat_i        (pipe_beat_q[SOURCE_DELAY-1]),
      .issue_i       (issue && !sending_q),
      .room_o        (lane_room),
      .train_mode_i  (train_mode),
      .train_word_i  (train_word),
      .train_ready_o (train_ready),
      .phy_tx_data_o (phy_tx_data_o),
      .phy_tx_valid_o(phy_tx_valid_o)
  );

  logic [MAX_LANES-1:0] rx_word_valid;
  logic [MAX_LANES-1:0][LANE_W-1:0] rx_word;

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
  cll_beat_t rx_beat;
  logic rx_beat_train_seen;
  logic rx_beat_train_all;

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
      .beat_valid_o     (rx_beat_valid_o),
      .beat_o           (rx_beat),
      .beat_train_seen_o(rx_beat_train_seen),
      .beat_train_all_o (rx_beat_train_all)
  );

  // Stand-in for the decode section: a flit that carried a training word is
  // reported bad, as its CRC would fail
  logic flit_seen_q;
  logic flit_all_q;
  logic dec_valid;
  cll_rx_beat_t dec;
  logic dec_train_all;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flit_seen_q <= 1'b0;
      flit_all_q  <= 1'b0;
    end else if (rx_beat_valid_o) begin
      flit_seen_q <= !rx_beat.last && (flit_seen_q || rx_beat_train_seen);
      flit_all_q  <= !rx_beat.last && (flit_all_q || rx_beat.first) && rx_beat_train_all;
    end
  end

  always_comb begin
    dec                   = '0;
    dec.last              = 1'b1;
    dec.status.train_seen = flit_seen_q || rx_beat_train_seen;
    dec.status.good       = !dec.status.train_seen;
    dec_valid             = rx_beat_valid_o && rx_beat.last;
  end

  assign dec_train_all = (flit_all_q || rx_beat.first) && rx_beat_train_all;

  cll_ltssm u_ltssm (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .cfg_i           (cfg),
      .phy_lock_i      (lock_sync),
      .phy_sig_det_i   (sig_det_sync),
      .phy_rst_ack_i   (rst_ack_sync),
      .phy_rst_req_o   (rst_req_core),
      .lane_in_reset_i (!lane_rst_core_n),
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
      .dec_i           (dec),
      .dec_train_all_i (dec_train_all),
      .replay_retrain_i(1'b0),
      .rx_expected_i   ('0),
      .link_ctrl_o     (link_ctrl),
      .state_o         (state),
      .width_log2_o    (width_log2_o),
      .lanes_reversed_o(reversed_o),
      .events_o        (events)
  );

  // Link control rules the sequencer and de-striper rely on. A column stream
  // opens with a first column after reset, flush or restart, and resume comes
  // only after active has been low for longer than any flit takes in stage A
  // of the sequencer.
  logic stream_open_q;
  logic [BEATS_PER_FLIT:0] active_history_q;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      stream_open_q    <= 1'b0;
      active_history_q <= '0;
    end else begin
      if (link_ctrl.flush || align_restart) begin
        stream_open_q <= 1'b0;
      end else if (col_valid && col_first) begin
        stream_open_q <= 1'b1;
      end
      active_history_q <= {active_history_q[BEATS_PER_FLIT-1:0], link_ctrl.active};
    end
  end

  `CLL_ASSERT(stream_opens_with_first_a,
              col_valid && !link_ctrl.flush && !stream_open_q |-> col_first, clk_i, core_rst_n)
  `CLL_ASSERT(resume_after_idle_a, link_ctrl.resume |-> active_history_q == '0, clk_i, core_rst_n)

  assign state_o = state;
  assign events_o = events;
  assign resume_o = link_ctrl.resume;
  assign partner_fresh_o = link_ctrl.partner_fresh;
  assign flits_sent_o = flit_q;
  assign rx_beat_first_o = rx_beat.first;
  assign rx_beat_last_o = rx_beat.last;
  assign rx_beat_data_o = rx_beat.data;
  assign rx_beat_bad_o = dec.status.train_seen;

endmodule
