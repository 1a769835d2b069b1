// Link training state machine. Detect resets the PHY lanes and waits for
// them to come up, lock sends TS_LOCK until the aligner has locked and deskewed
// the lanes, and configure exchanges lane masks and parameters in TS_CONFIG,
// picks the width and lane maps and ends with a four-column start marker.
// From active, any retrain cause flushes the pipes and starts again at detect,
// and a step that times out lowers the width cap until the link goes down.
// The PHY reset handshakes, the retrain causes and the lane selection are
// submodules.

`include "cll_assert.svh"

module cll_ltssm
  import cll_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH  = DEF_REPLAY_DEPTH,
    parameter int unsigned REORDER_DEPTH = DEF_REORDER_DEPTH,
    // Cycles in retrain before detect, enough for the lane FIFO clear handshake
    parameter int unsigned RETRAIN_WAIT  = 24,
    // Training columns in active, each missing a word on some lane of the
    // width, after which the partner's marker is taken as lost
    parameter int unsigned MARKER_WAIT   = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input cll_cfg_t cfg_i,

    // PHY handshake, synchronized into the core
    input  logic [MAX_LANES-1:0] phy_lock_i,
    input  logic [MAX_LANES-1:0] phy_sig_det_i,
    input  logic [MAX_LANES-1:0] phy_rst_ack_i,
    output logic [MAX_LANES-1:0] phy_rst_req_o,
    input  logic                 lane_in_reset_i,

    // Aligner
    input  logic         [MAX_LANES-1:0] lane_locked_i,
    input  logic                         deskewed_i,
    input  logic                         ts_col_i,
    input  logic         [MAX_LANES-1:0] ts_valid_i,
    input  cll_ts_word_t [MAX_LANES-1:0] ts_i,
    output logic                         align_restart_o,
    output logic         [MAX_LANES-1:0] align_lanes_o,
    output logic                         align_marker_o,

    // Training columns to the transmit lane adapter
    output logic                             train_mode_o,
    output logic [MAX_LANES-1:0][LANE_W-1:0] train_word_o,
    input  logic                             train_ready_i,
    output logic [MAX_LANES-1:0]             lane_silent_o,

    // Retrain causes and receive state
    input logic                     dec_valid_i,
    input cll_rx_beat_t             dec_i,
    input logic                     dec_train_all_i,
    input logic                     replay_retrain_i,
    input logic         [SEQ_W-1:0] rx_expected_i,

    output cll_link_ctrl_t link_ctrl_o,
    output cll_lt_state_e state_o,
    output logic [WIDTH_LOG_W-1:0] width_log2_o,
    output logic lanes_reversed_o,
    output cll_lt_events_t events_o
);

  localparam logic [WIDTH_LOG_W-1:0] FULL_WIDTH_LOG2 = WIDTH_LOG_W'($clog2(MAX_LANES));
  localparam int unsigned TIMER_W = $bits(cfg_i.train_timeout);

  // State
  cll_lt_state_e state_q, state_d;
  logic [TIMER_W-1:0] timer_q, timer_d;
  logic [WIDTH_LOG_W-1:0] cap_q, cap_d;
  logic [WIDTH_LOG_W-1:0] last_width_q, last_width_d;
  logic fresh_q, fresh_d;
  logic seen_fresh_q, seen_fresh_d;
  logic [MAX_LANES-1:0] align_lanes_q, align_lanes_d;
  logic narrowed_q, narrowed_d;
  logic restart_q, restart_d;
  logic [15:0] index_q, index_d;
  logic start_q, start_d;
  logic [MAX_LANES-1:0] final_mask_q, final_mask_d;

  // Link control and events
  logic active_q, active_d;
  logic flush_q, flush_d;
  logic resume_q, resume_d;
  logic partner_fresh_q, partner_fresh_d;
  cll_lt_events_t events_q, events_d;

  // Step events for the submodules
  logic detect_start;
  logic lock_start;
  logic configure_start;
  logic active_start;
  logic drop_ready;
  logic link_off;

  logic timeout;
  logic detect_timeout;
  logic in_step;

  assign timeout = (cfg_i.train_timeout != '0) && (timer_q >= cfg_i.train_timeout);
  // Lanes that are slow to come up are left behind early, so the partner's
  // later steps do not time out while we wait for them
  assign detect_timeout = (cfg_i.train_timeout != '0) && (timer_q >= (cfg_i.train_timeout >> 3));
  assign in_step = (state_q == LT_LOCK) || (state_q == LT_CONFIGURE);

  // PHY reset handshakes
  logic [MAX_LANES-1:0] lanes_up;
  logic detect_done;

  cll_ltssm_phy_reset u_phy_reset (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .link_enable_i   (cfg_i.link_enable),
      .lane_disable_i  (cfg_i.lane_disable),
      .timeout_off_i   (cfg_i.train_timeout == '0),
      .detect_timeout_i(detect_timeout),
      .detect_start_i  (detect_start),
      .link_off_i      (link_off),
      .phy_lock_i      (phy_lock_i),
      .phy_sig_det_i   (phy_sig_det_i),
      .phy_rst_ack_i   (phy_rst_ack_i),
      .phy_rst_req_o   (phy_rst_req_o),
      .lanes_up_o      (lanes_up),
      .detect_done_o   (detect_done)
  );

  // Partner words and lane selection
  logic any_fresh;
  logic any_fresh_ack;
  logic any_lock_word;
  logic any_unready_word;
  logic partner_relock;
  logic partner_early_start;
  logic partner_stale_start;
  logic partner_ready;
  logic [MAX_LANES-1:0] field_ok;
  logic [SEQ_W-1:0] partner_expected;
  logic choose;
  logic [MAX_LANES-1:0] choice_lanes;
  logic rx_ready;
  logic [7:0] width_lanes;
  logic [WIDTH_LOG_W-1:0] width_log2;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] tx_map;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] rx_map;
  logic reversed;
  logic step_restart;

  cll_ltssm_select u_select (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .state_i              (state_q),
      .cap_i                (cap_q),
      .align_lanes_i        (align_lanes_q),
      .final_mask_i         (final_mask_q),
      .ts_valid_i           (ts_valid_i),
      .ts_i                 (ts_i),
      .lock_start_i         (lock_start),
      .configure_start_i    (configure_start),
      .step_restart_i       (step_restart),
      .drop_ready_i         (drop_ready),
      .any_fresh_o          (any_fresh),
      .any_fresh_ack_o      (any_fresh_ack),
      .any_lock_word_o      (any_lock_word),
      .any_unready_word_o   (any_unready_word),
      .partner_relock_o     (partner_relock),
      .partner_early_start_o(partner_early_start),
      .partner_stale_start_o(partner_stale_start),
      .partner_ready_o      (partner_ready),
      .field_ok_o           (field_ok),
      .partner_expected_o   (partner_expected),
      .choose_o             (choose),
      .choice_lanes_o       (choice_lanes),
      .rx_ready_o           (rx_ready),
      .width_lanes_o        (width_lanes),
      .width_log2_o         (width_log2),
      .tx_map_o             (tx_map),
      .rx_map_o             (rx_map),
      .reversed_o           (reversed)
  );

  // Retrain causes and lane loss in training
  logic retrain_cause;
  logic lock_lost;
  logic partner_withdrawn;
  logic marker_lost;
  logic partner_training;
  logic deskew_lost;
  logic step_lane_drop;
  logic [MAX_LANES-1:0] lane_silent;

  cll_ltssm_causes #(
      .MARKER_WAIT(MARKER_WAIT)
  ) u_causes (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .state_i            (state_q),
      .timeout_i          (timeout),
      .lock_start_i       (lock_start),
      .active_start_i     (active_start),
      .link_off_i         (link_off),
      .align_lanes_i      (align_lanes_q),
      .final_mask_i       (final_mask_q),
      .phy_lock_i         (phy_lock_i),
      .phy_sig_det_i      (phy_sig_det_i),
      .lane_in_reset_i    (lane_in_reset_i),
      .deskewed_i         (deskewed_i),
      .ts_col_i           (ts_col_i),
      .ts_valid_i         (ts_valid_i),
      .partner_lock_i     (any_lock_word),
      .partner_unready_i  (any_unready_word),
      .dec_valid_i        (dec_valid_i),
      .dec_i              (dec_i),
      .dec_train_all_i    (dec_train_all_i),
      .replay_retrain_i   (replay_retrain_i),
      .retrain_cause_o    (retrain_cause),
      .lock_lost_o        (lock_lost),
      .partner_withdrawn_o(partner_withdrawn),
      .marker_lost_o      (marker_lost),
      .partner_training_o (partner_training),
      .deskew_lost_o      (deskew_lost),
      .step_lane_drop_o   (step_lane_drop),
      .lane_silent_o      (lane_silent)
  );

  // Training columns
  logic [MAX_LANES-1:0] locked_lanes;
  logic start_ok;
  logic start_now;
  cll_ts_type_e ts_type;
  logic [7:0] rx_mask_field;
  logic [7:0] flags;
  logic [15:0] expected_field;

  assign locked_lanes = align_lanes_q & lane_locked_i;
  assign start_ok = (state_q == LT_CONFIGURE) && rx_ready && partner_ready && !fresh_q;
  assign start_now = start_ok && !start_q && (index_q[1:0] == 2'd0);
  // A start column written in the same cycle wins, and the partner's later
  // TS_LOCK columns then retrain us from active
  assign step_restart = (state_q == LT_CONFIGURE) &&
      (partner_relock || partner_early_start || partner_stale_start) && !(start_now && train_ready_i);

  always_comb begin
    if (state_q == LT_LOCK) begin
      ts_type = TS_LOCK;
    end else if (start_q || start_now) begin
      ts_type = TS_START;
    end else begin
      ts_type = TS_CONFIG;
    end
    rx_mask_field = '0;
    rx_mask_field[MAX_LANES-1:0] = (state_q == LT_LOCK) ? locked_lanes : final_mask_q;
    flags = '0;
    flags[TS_FLAG_FRESH] = fresh_q;
    flags[TS_FLAG_FRESH_ACK] = seen_fresh_q;
    flags[TS_FLAG_RX_READY] = rx_ready;
    // After seeing fresh we restart our receiver, so we advertise E = 0
    expected_field = seen_fresh_q ? '0 : 16'(rx_expected_i);
  end

  assign train_mode_o = (state_q == LT_LOCK) || (state_q == LT_CONFIGURE) ||
      ((state_q == LT_ACTIVE) && start_q);

  cll_ltssm_ts_gen #(
      .REPLAY_DEPTH (REPLAY_DEPTH),
      .REORDER_DEPTH(REORDER_DEPTH)
  ) u_ts_gen (
      .ts_type_i     (ts_type),
      .index_i       (index_q),
      .rx_lane_mask_i(rx_mask_field),
      .flags_i       (flags),
      .expected_seq_i(expected_field),
      .width_i       (width_lanes),
      .silent_i      (lane_silent),
      .word_o        (train_word_o)
  );

  logic lock_done;
  assign lock_done = !restart_q && (align_lanes_q != '0) && (locked_lanes == align_lanes_q) && deskewed_i &&
      ((align_lanes_q & ~field_ok) == '0);

  // Next state
  always_comb begin
    state_d         = state_q;
    timer_d         = (timer_q == '1) ? timer_q : timer_q + 1'b1;
    cap_d           = cap_q;
    last_width_d    = last_width_q;
    fresh_d         = fresh_q;
    seen_fresh_d    = seen_fresh_q;
    align_lanes_d   = align_lanes_q;
    narrowed_d      = narrowed_q;
    restart_d       = 1'b0;
    index_d         = index_q;
    start_d         = start_q;
    final_mask_d    = final_mask_q;
    active_d        = active_q;
    flush_d         = 1'b0;
    resume_d        = 1'b0;
    partner_fresh_d = 1'b0;
    events_d        = '0;
    detect_start    = 1'b0;
    lock_start      = 1'b0;
    configure_start = 1'b0;
    active_start    = 1'b0;
    drop_ready      = 1'b0;
    link_off        = 1'b0;

    // Fresh handshake, carried across failed trainings
    if (train_mode_o) begin
      if (any_fresh_ack) begin
        fresh_d = 1'b0;
      end
      if (any_fresh) begin
        seen_fresh_d = 1'b1;
      end
    end

    // Column written
    if (train_mode_o && train_ready_i) begin
      index_d = index_q + 16'd1;
      if (start_q && (index_q[1:0] == 2'd3)) begin
        start_d = 1'b0;
        seen_fresh_d = 1'b0;
      end
    end

    unique case (state_q)
      LT_RESET: begin
        if (cfg_i.link_enable) begin
          state_d      = LT_DETECT;
          timer_d      = '0;
          detect_start = 1'b1;
        end
      end

      LT_DETECT: begin
        if (detect_done) begin
          state_d       = LT_LOCK;
          timer_d       = '0;
          lock_start    = 1'b1;
          restart_d     = 1'b1;
          align_lanes_d = lanes_up;
          narrowed_d    = 1'b0;
        end else if (detect_timeout) begin
          timer_d = '0;
        end
      end

      LT_LOCK: begin
        if (partner_early_start) begin
          restart_d = 1'b1;
        end

        if (lane_in_reset_i || step_lane_drop) begin
          state_d = LT_RETRAIN;
          timer_d = '0;
          flush_d = 1'b1;
        end else if (lock_done) begin
          state_d         = LT_CONFIGURE;
          timer_d         = '0;
          final_mask_d    = align_lanes_q;
          configure_start = 1'b1;
          start_d         = 1'b0;
        end else if (timeout) begin
          // Lanes that did not lock are dropped once, the rest get a new timeout
          if (!narrowed_q && (locked_lanes != '0) && (locked_lanes != align_lanes_q)) begin
            align_lanes_d = locked_lanes;
            narrowed_d    = 1'b1;
            timer_d       = '0;
          end else if (cap_q != '0) begin
            cap_d               = cap_q - 1'b1;
            state_d             = LT_RETRAIN;
            timer_d             = '0;
            flush_d             = 1'b1;
            events_d.train_fail = 1'b1;
          end else begin
            state_d             = LT_DOWN;
            flush_d             = 1'b1;
            events_d.link_down  = 1'b1;
            events_d.train_fail = 1'b1;
          end
        end
      end

      LT_CONFIGURE: begin
        // The partner still locking is progress, not a failure of this step
        if (any_lock_word) begin
          timer_d = '0;
        end

        if (choose) begin
          align_lanes_d = choice_lanes;
        end

        // Restart of the step
        if (step_restart) begin
          restart_d     = 1'b1;
          align_lanes_d = final_mask_q;
        end

        if (start_now && train_ready_i) begin
          state_d                = LT_ACTIVE;
          start_d                = 1'b1;
          active_d               = 1'b1;
          resume_d               = 1'b1;
          partner_fresh_d        = seen_fresh_q;
          events_d.partner_fresh = seen_fresh_q;
          events_d.degrade       = width_log2 < last_width_q;
          last_width_d           = width_log2;
          timer_d                = '0;
          active_start           = 1'b1;
        end else if (lane_in_reset_i || step_lane_drop) begin
          state_d    = LT_RETRAIN;
          timer_d    = '0;
          flush_d    = 1'b1;
          drop_ready = 1'b1;
        end else if (timeout) begin
          events_d.train_fail = 1'b1;
          if (cap_q != '0) begin
            cap_d   = cap_q - 1'b1;
            state_d = LT_RETRAIN;
            timer_d = '0;
            flush_d = 1'b1;
          end else begin
            state_d             = LT_DOWN;
            flush_d             = 1'b1;
            events_d.link_down  = 1'b1;
            events_d.train_fail = 1'b1;
          end
          drop_ready = 1'b1;
        end
      end

      LT_ACTIVE: begin
        if (retrain_cause) begin
          state_d            = LT_RETRAIN;
          timer_d            = '0;
          flush_d            = 1'b1;
          active_d           = 1'b0;
          start_d            = 1'b0;
          drop_ready         = 1'b1;
          events_d.retrain   = 1'b1;
          events_d.lock_loss = lock_lost;
        end
      end

      LT_RETRAIN: begin
        if ((timer_q >= TIMER_W'(RETRAIN_WAIT)) && !lane_in_reset_i) begin
          state_d      = LT_DETECT;
          timer_d      = '0;
          detect_start = 1'b1;
        end
      end

      LT_DOWN: ;

      default: state_d = LT_RESET;
    endcase

    // Link disabled
    if (!cfg_i.link_enable && (state_q != LT_RESET)) begin
      state_d      = LT_RESET;
      flush_d      = 1'b1;
      active_d     = 1'b0;
      start_d      = 1'b0;
      link_off     = 1'b1;
      drop_ready   = 1'b1;
      cap_d        = FULL_WIDTH_LOG2;
      last_width_d = FULL_WIDTH_LOG2;
      events_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= LT_RESET;
      timer_q         <= '0;
      cap_q           <= FULL_WIDTH_LOG2;
      last_width_q    <= FULL_WIDTH_LOG2;
      fresh_q         <= 1'b1;
      seen_fresh_q    <= 1'b0;
      align_lanes_q   <= '0;
      narrowed_q      <= 1'b0;
      restart_q       <= 1'b0;
      index_q         <= '0;
      start_q         <= 1'b0;
      final_mask_q    <= '0;
      active_q        <= 1'b0;
      flush_q         <= 1'b0;
      resume_q        <= 1'b0;
      partner_fresh_q <= 1'b0;
      events_q        <= '0;
    end else begin
      state_q         <= state_d;
      timer_q         <= timer_d;
      cap_q           <= cap_d;
      last_width_q    <= last_width_d;
      fresh_q         <= fresh_d;
      seen_fresh_q    <= seen_fresh_d;
      align_lanes_q   <= align_lanes_d;
      narrowed_q      <= narrowed_d;
      restart_q       <= restart_d;
      index_q         <= index_d;
      start_q         <= start_d;
      final_mask_q    <= final_mask_d;
      active_q        <= active_d;
      flush_q         <= flush_d;
      resume_q        <= resume_d;
      partner_fresh_q <= partner_fresh_d;
      events_q        <= events_d;
    end
  end

  // Outputs
  assign lane_silent_o   = lane_silent;
  assign align_restart_o = restart_q;
  assign align_lanes_o   = align_lanes_q;
  // A partner marker is ours only once we have shown rx_ready, so one that
  // was started on our words from before a restart or retrain frames nothing
  assign align_marker_o  = ((state_q == LT_CONFIGURE) && rx_ready) || (state_q == LT_ACTIVE);

  always_comb begin
    link_ctrl_o               = '0;
    link_ctrl_o.active        = active_q;
    link_ctrl_o.flush         = flush_q;
    link_ctrl_o.resume        = resume_q;
    link_ctrl_o.resume_seq    = partner_expected;
    link_ctrl_o.partner_fresh = partner_fresh_q;
    link_ctrl_o.width_log2    = width_log2;
    link_ctrl_o.tx_lane_map   = tx_map;
    link_ctrl_o.rx_lane_map   = rx_map;
  end

  assign state_o = state_q;
  assign width_log2_o = width_log2;
  assign lanes_reversed_o = reversed;
  assign events_o = events_q;

  // Checks
  `CLL_ASSERT_INIT(
      depths_pow2_a,
      ((REPLAY_DEPTH & (REPLAY_DEPTH - 1)) == 0) && ((REORDER_DEPTH & (REORDER_DEPTH - 1)) == 0))
  `CLL_ASSERT_NEVER(flush_pulse_a, flush_q && $past(flush_q), clk_i, rst_ni)
  `CLL_ASSERT(resume_enters_active_a, !resume_q || (active_q && !$past(active_q)), clk_i, rst_ni)
  `CLL_ASSERT(partner_fresh_with_resume_a, !partner_fresh_q || resume_q, clk_i, rst_ni)
  `CLL_ASSERT(active_only_in_active_a, !active_q || (state_q == LT_ACTIVE), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(pending_lane_trained_a,
                    (in_step || (state_q == LT_ACTIVE)) && ((align_lanes_q & phy_rst_req_o) != '0),
                    clk_i, rst_ni)
  `CLL_ASSERT_NEVER(start_before_handshake_a, train_mode_o && (ts_type == TS_START) && fresh_q,
                    clk_i, rst_ni)
  `CLL_ASSERT(relock_restarts_aligner_a, $past(step_restart) |-> restart_q, clk_i, rst_ni)
  `CLL_ASSERT(relock_widens_aligner_a,
              $past(step_restart) && (state_q == LT_CONFIGURE) |-> align_lanes_q == final_mask_q,
              clk_i, rst_ni)
  `CLL_ASSERT(relock_only_after_start_a, $past(partner_relock && !step_restart && cfg_i.link_enable)
                                         |-> state_q == LT_ACTIVE, clk_i, rst_ni)
  `CLL_ASSERT(stale_start_restarts_step_a,
              $past(partner_stale_start && !(start_now && train_ready_i) && cfg_i.link_enable)
              |-> restart_q && !rx_ready, clk_i, rst_ni)
  `CLL_ASSERT(early_start_restarts_aligner_a, $past(partner_early_start && cfg_i.link_enable)
                                              |-> restart_q, clk_i, rst_ni)
  `CLL_ASSERT(withdrawn_partner_retrains_a, $past(partner_withdrawn && cfg_i.link_enable)
                                            |-> (state_q == LT_RETRAIN) && !active_q, clk_i, rst_ni)
  `CLL_ASSERT(lost_marker_retrains_a, $past(marker_lost && active_q && cfg_i.link_enable)
                                      |-> state_q == LT_RETRAIN, clk_i, rst_ni)
  `CLL_ASSERT(training_partner_retrains_a, $past(partner_training && active_q && cfg_i.link_enable)
                                           |-> (state_q == LT_RETRAIN) && events_q.retrain, clk_i,
              rst_ni)
  `CLL_ASSERT(lost_deskew_retrains_a, $past(deskew_lost && cfg_i.link_enable)
                                      |-> (state_q == LT_RETRAIN) && events_q.lock_loss, clk_i,
              rst_ni)
  `CLL_ASSERT(step_lane_drop_keeps_cap_a, $past(step_lane_drop && in_step && cfg_i.link_enable)
                                          |-> (cap_q == $past(cap_q)) && !events_q.train_fail,
              clk_i, rst_ni)
  `CLL_ASSERT(step_lane_drop_retrains_a,
              $past(step_lane_drop && in_step && cfg_i.link_enable && !(start_now && train_ready_i))
              |-> state_q == LT_RETRAIN, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(link_ctrl_known_a, link_ctrl_o, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)

endmodule
