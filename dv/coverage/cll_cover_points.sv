// Test plan cover points, bound into the link for the coverage build only

`include "cll_assert.svh"

module cll_cover_link
  import cll_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input cll_status_t     status,
    input cll_pk_events_t  pk_events,
    input cll_tx_events_t  tx_events,
    input cll_ro_events_t  ro_events,
    input cll_up_events_t  up_events,
    input cll_lt_events_t  lt_events,
    input logic            lane_in_reset,
    input logic            rx_beat_train_seen,
    input logic            psel_i,
    input logic            penable_i,
    input logic            pready_o,
    input logic            pslverr_o,
    input logic            irq_o
);

  logic active;
  logic lane_reset_active_q;

  assign active = status.state == LT_ACTIVE;

  // A lane reset that reaches an active link, held until the retrain it causes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_reset_active_q <= 1'b0;
    end else if (lane_in_reset && active) begin
      lane_reset_active_q <= 1'b1;
    end else if (lt_events.retrain) begin
      lane_reset_active_q <= 1'b0;
    end
  end

  // Training and width
  `CLL_COVER(cp_active, active, clk_i, rst_ni)
  `CLL_COVER(cp_active_x4, active && status.width_log2 == 2, clk_i, rst_ni)
  `CLL_COVER(cp_active_x2, active && status.width_log2 == 1, clk_i, rst_ni)
  `CLL_COVER(cp_active_x1, active && status.width_log2 == 0, clk_i, rst_ni)
  `CLL_COVER(cp_degrade_x4_x2, status.width_log2 == 1 && $past(status.width_log2) == 2, clk_i,
             rst_ni)
  `CLL_COVER(cp_link_down, lt_events.link_down, clk_i, rst_ni)
  `CLL_COVER(cp_reversed_x4, active && status.lanes_reversed && status.width_log2 == 2, clk_i,
             rst_ni)
  `CLL_COVER(cp_reversed_degraded, active && status.lanes_reversed && status.width_log2 < 2, clk_i,
             rst_ni)
  `CLL_COVER(cp_train_word_in_flit, active && rx_beat_train_seen, clk_i, rst_ni)
  `CLL_COVER(cp_lane_reset_retrain, lt_events.retrain && lane_reset_active_q, clk_i, rst_ni)

  // Replay and reorder
  `CLL_COVER(cp_replay_timeout, tx_events.replay_timeout, clk_i, rst_ni)
  `CLL_COVER(cp_renak, ro_events.renak, clk_i, rst_ni)
  `CLL_COVER(cp_reorder_overflow, ro_events.overflow_gbn, clk_i, rst_ni)
  `CLL_COVER(cp_go_back_n_rx, tx_events.gbn_rx, clk_i, rst_ni)

  // Packer and unpacker
  `CLL_COVER(cp_empty_message, pk_events.msg_empty, clk_i, rst_ni)
  `CLL_COVER(cp_packer_rest_dropped, pk_events.msg_dropped_fresh, clk_i, rst_ni)
  `CLL_COVER(cp_message_truncated, |up_events.msg_truncated, clk_i, rst_ni)

  // Registers
  `CLL_COVER(cp_pslverr, psel_i && penable_i && pready_o && pslverr_o, clk_i, rst_ni)
  `CLL_COVER(cp_irq_cleared, $fell(irq_o), clk_i, rst_ni)

endmodule

module cll_cover_tx_seq
  import cll_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flit_valid_i,
    input cll_link_ctrl_t   link_ctrl_i,
    input logic [SEQ_W-1:0] next_seq_q,
    input logic [SEQ_W-1:0] oldest,
    input logic [SEQ_W-1:0] outstanding,
    input logic [SEQ_W-1:0] depth,
    input logic             nak_head_live,
    input logic             can_issue,
    input logic             fb_valid_i,
    input cll_feedback_t    fb_i,
    input logic [SEQ_W-1:0] acked_q,
    input logic             ack_moves
);

  logic selective_resend;
  logic ack_behind;
  logic resumed_q;

  assign selective_resend = nak_head_live && can_issue;
  assign ack_behind = fb_valid_i && ((fb_i.ack - acked_q) >= SEQ_W'(SEQ_HALF));

  // Resumed after a retrain, until the first ack that moves the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resumed_q <= 1'b0;
    end else if (link_ctrl_i.resume) begin
      resumed_q <= !link_ctrl_i.partner_fresh;
    end else if (ack_moves || link_ctrl_i.flush) begin
      resumed_q <= 1'b0;
    end
  end

  `CLL_COVER(cp_window_full, flit_valid_i && outstanding == depth, clk_i, rst_ni)
  `CLL_COVER(cp_selective_replay, selective_resend, clk_i, rst_ni)
  `CLL_COVER(cp_selective_replay_wrap, selective_resend && next_seq_q < oldest, clk_i, rst_ni)
  `CLL_COVER(cp_window_full_wrap, flit_valid_i && outstanding == depth && next_seq_q < oldest, clk_i, rst_ni)
  `CLL_COVER(cp_retrain_outstanding, link_ctrl_i.flush && outstanding != '0, clk_i, rst_ni)
  `CLL_COVER(cp_ack_behind_after_resume, resumed_q && ack_behind, clk_i, rst_ni)

endmodule

module cll_cover_packer
  import cll_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              grant_valid_q,
    input logic              take,
    input logic              flush,
    input logic [NUM_VC-1:0] next_eligible,
    input logic [NUM_VC-1:0] next_open
);

  logic regrant;

  assign regrant = (!grant_valid_q || take) && !flush;

  `CLL_COVER(cp_grant_full, regrant && next_eligible != '0, clk_i, rst_ni)
  `CLL_COVER(cp_grant_open, regrant && next_eligible == '0 && next_open != '0, clk_i, rst_ni)

endmodule

module cll_cover_reorder
  import cll_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input cll_link_ctrl_t   link_ctrl_i,
    input logic             in_beat_valid,
    input cll_rx_beat_t     in_i,
    input logic [SEQ_W-1:0] ahead,
    input logic             is_ahead,
    input logic             class_pass,
    input logic             class_store,
    input logic             read_enable,
    input cll_cfg_t         cfg_i,
    input cll_nak_t         nak_o,
    input logic             renak
);

  logic arrival;
  logic behind;
  logic [1:0] since_arrival_q;

  assign arrival = in_beat_valid && in_i.first && in_i.lcw.is_data;
  assign behind = (ahead != '0) && !is_ahead;

  logic renak_seen_q;
  logic [SEQ_W-1:0] renak_seq_q;
  logic [15:0] since_renak_q;

  // The last number NAKed again, and core cycles since, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      renak_seen_q  <= 1'b0;
      renak_seq_q   <= '0;
      since_renak_q <= '0;
    end else if (renak) begin
      renak_seen_q  <= 1'b1;
      renak_seq_q   <= nak_o.seq;
      since_renak_q <= '0;
    end else if (since_renak_q != '1) begin
      since_renak_q <= since_renak_q + 16'd1;
    end
  end

  // Core cycles since the last data flit arrived, saturating at 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_arrival_q <= 2'd3;
    end else if (arrival) begin
      since_arrival_q <= 2'd1;
    end else if (since_arrival_q != 2'd3) begin
      since_arrival_q <= since_arrival_q + 2'd1;
    end
  end

  `CLL_COVER(cp_reorder_pass, class_pass, clk_i, rst_ni)
  `CLL_COVER(cp_stale_replay_old, arrival && behind, clk_i, rst_ni)
  // A flit every 1.44 cycles at x8 comes one or two cycles after the last
  `CLL_COVER(cp_release_x8_arrivals,
             read_enable && arrival && class_store && since_arrival_q <= 2'd2 &&
                 int'(link_ctrl_i.width_log2) == 3, clk_i, rst_ni)
  `CLL_COVER(cp_renak_two_numbers,
             renak && renak_seen_q && nak_o.seq != renak_seq_q &&
                 since_renak_q < cfg_i.renak_interval, clk_i, rst_ni)

endmodule

module cll_cover_ltssm
  import cll_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           fresh_q,
    input cll_lt_events_t events_q
);

  `CLL_COVER(cp_fresh_over_failed_training, events_q.train_fail && fresh_q && $past(fresh_q), clk_i,
             rst_ni)

endmodule

module cll_cover_unpack_vc (
    input logic clk_i,
    input logic rst_ni,
    input logic bypass
);

  `CLL_COVER(cp_unpack_pass, bypass, clk_i, rst_ni)

endmodule

bind cll_link cll_cover_link cover_link (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .status            (status),
    .pk_events         (pk_events),
    .tx_events         (tx_events),
    .ro_events         (ro_events),
    .up_events         (up_events),
    .lt_events         (lt_events),
    .lane_in_reset     (lane_in_reset),
    .rx_beat_train_seen(rx_beat_train_seen),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .irq_o             (irq_o)
);

bind cll_tx_seq cll_cover_tx_seq cover_tx_seq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flit_valid_i (flit_valid_i),
    .link_ctrl_i  (link_ctrl_i),
    .next_seq_q   (next_seq_q),
    .oldest       (oldest),
    .outstanding  (outstanding),
    .depth        (DEPTH_SEQ),
    .nak_head_live(nak_head_live),
    .can_issue    (can_issue),
    .fb_valid_i   (fb_valid_i),
    .fb_i         (fb_i),
    .acked_q      (acked_q),
    .ack_moves    (ack_moves)
);

bind cll_tx_pack_grant cll_cover_packer cover_packer (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .grant_valid_q(grant_valid_q),
    .take         (take),
    .flush        (flush_i),
    .next_eligible(next_eligible_i),
    .next_open    (next_open_i)
);

bind cll_rx_reorder cll_cover_reorder cover_reorder (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .link_ctrl_i  (link_ctrl_i),
    .in_beat_valid(in_beat_valid),
    .in_i         (in_i),
    .ahead        (ahead),
    .is_ahead     (is_ahead),
    .class_pass   (class_pass),
    .class_store  (class_store),
    .read_enable  (read_enable),
    .cfg_i        (cfg_i),
    .nak_o        (nak_o),
    .renak        (renak)
);

bind cll_ltssm cll_cover_ltssm cover_ltssm (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .fresh_q (fresh_q),
    .events_q(events_q)
);

bind cll_rx_unpack_vc cll_cover_unpack_vc cover_unpack_vc (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .bypass(bypass)
);
