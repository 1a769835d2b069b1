// Aligner and de-striping under test, with the link control brought out as plain ports

`include "cll_assert.svh"

module cll_aligner_tb
  import cll_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [WIDTH_LOG_W-1:0] width_log2_i,
    input logic [MAX_LANES-1:0][LANE_IDX_W-1:0] rx_lane_map_i,
    input logic flush_i,
    input logic restart_i,
    input logic [MAX_LANES-1:0] lanes_i,

    input logic [MAX_LANES-1:0]             word_valid_i,
    input logic [MAX_LANES-1:0][LANE_W-1:0] word_i,

    output logic [MAX_LANES-1:0]             lane_locked_o,
    output logic                             deskewed_o,
    output logic [MAX_LANES-1:0]             ts_valid_o,
    output logic [MAX_LANES-1:0][LANE_W-1:0] ts_o,
    output logic                             col_valid_o,
    output logic                             col_first_o,
    output logic                             col_train_seen_o,

    output logic                 beat_valid_o,
    output logic                 beat_first_o,
    output logic                 beat_last_o,
    output logic [BEAT_BITS-1:0] beat_data_o,
    output logic                 beat_train_seen_o,
    output logic                 beat_train_all_o
);

  logic col_train_all;
  cll_link_ctrl_t link_ctrl;
  cll_ts_word_t [MAX_LANES-1:0] ts;
  logic [MAX_LANES-1:0][LANE_W-1:0] col_words;
  cll_beat_t beat;

  always_comb begin
    link_ctrl             = '0;
    link_ctrl.flush       = flush_i;
    link_ctrl.width_log2  = width_log2_i;
    link_ctrl.rx_lane_map = rx_lane_map_i;
    for (int l = 0; l < MAX_LANES; l++) begin
      link_ctrl.tx_lane_map[l] = LANE_IDX_W'(l);
    end
  end

  cll_rx_aligner u_aligner (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_ctrl_i     (link_ctrl),
      .restart_i       (restart_i),
      .lanes_i         (lanes_i),
      .take_marker_i   (1'b1),
      .word_valid_i    (word_valid_i),
      .word_i          (word_i),
      .lane_locked_o   (lane_locked_o),
      .deskewed_o      (deskewed_o),
      .ts_col_o        (),
      .ts_valid_o      (ts_valid_o),
      .ts_o            (ts),
      .col_valid_o     (col_valid_o),
      .col_first_o     (col_first_o),
      .col_train_seen_o(col_train_seen_o),
      .col_train_all_o (col_train_all),
      .col_words_o     (col_words)
  );

  cll_lane_destripe u_destripe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_ctrl_i      (link_ctrl),
      .col_valid_i      (col_valid_o),
      .col_first_i      (col_first_o),
      .col_train_seen_i (col_train_seen_o),
      .col_train_all_i  (col_train_all),
      .col_words_i      (col_words),
      .beat_valid_o     (beat_valid_o),
      .beat_o           (beat),
      .beat_train_seen_o(beat_train_seen_o),
      .beat_train_all_o (beat_train_all_o)
  );

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_ts
    assign ts_o[p] = LANE_W'(ts[p]);
  end

  // A column stream opens with a first column after reset, flush or restart
  logic stream_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q <= 1'b0;
    end else if (flush_i || restart_i) begin
      stream_open_q <= 1'b0;
    end else if (col_valid_o && col_first_o) begin
      stream_open_q <= 1'b1;
    end
  end

  `CLL_ASSERT(stream_opens_with_first_a, col_valid_o && !flush_i && !stream_open_q |-> col_first_o,
              clk_i, rst_ni)

  assign beat_first_o = beat.first;
  assign beat_last_o  = beat.last;
  assign beat_data_o  = beat.data;

endmodule
