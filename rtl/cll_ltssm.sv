// Link training state machine. Detect resets the PHY lanes and waits for
// them to come up, lock sends TS_LOCK until the aligner has locked and deskewed
// the lanes, and configure exchanges lane masks and parameters in TS_CONFIG,
// picks the width and lane maps and ends with a four-column start marker.
// From active, any retrain cause flushes the pipes and starts again at detect,
// and a step that times out lowers the width cap until the link goes down.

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
  localparam int unsigned BAD_W = $bits(cfg_i.retrain_bad_flits);

  typedef enum logic [1:0] {
    CFG_WAIT_PARTNER,
    CFG_MAP,
    CFG_READY
  } cfg_step_e;

  // State
  cll_lt_state_e state_q, state_d;
  logic [TIMER_W-1:0] timer_q, timer_d;
  logic [WIDTH_LOG_W-1:0] cap_q, cap_d;
  logic [WIDTH_LOG_W-1:0] last_width_q, last_width_d;
  logic fresh_q, fresh_d;
  logic seen_fresh_q, seen_fresh_d;
  logic [MAX_LANES-1:0] phy_req_q, phy_req_d;
  logic [MAX_LANES-1:0] reset_asked_q, reset_asked_d;
  logic [MAX_LANES-1:0] train_enabled_q, train_enabled_d;
  logic [MAX_LANES-1:0] disable_held_q, disable_held_d;
  logic [MAX_LANES-1:0] last_up_q, last_up_d;
  logic [MAX_LANES-1:0] align_lanes_q, align_lanes_d;
  logic narrowed_q, narrowed_d;
  logic restart_q, restart_d;
  logic [15:0] index_q, index_d;
  logic start_q, start_d;
  logic [MAX_LANES-1:0][2:0] field_q, field_d;
  logic [MAX_LANES-1:0] field_ok_q, field_ok_d;
  logic [MAX_LANES-1:0] final_mask_q, final_mask_d;
  logic [BAD_W-1:0] bad_count_q, bad_count_d;
  logic [$clog2(MARKER_WAIT+1)-1:0] missing_q, missing_d;
  logic framed_q, framed_d;

  // Partner parameters from its TS_CONFIG and TS_START words
  logic p_seen_q, p_seen_d;
  logic [7:0] p_mask_q, p_mask_d;
  logic [7:0] p_width_q, p_width_d;
  logic [7:0] p_flags_q, p_flags_d;
  logic [SEQ_W-1:0] p_expected_q, p_expected_d;
  logic p_num_vc_ok_q, p_num_vc_ok_d;

  // Configuration result
  cfg_step_e cfg_step_q, cfg_step_d;
  logic [MAX_LANES-1:0] usable_q, usable_d;
  logic rx_ready_q, rx_ready_d;
  logic [WIDTH_LOG_W-1:0] width_log2_q, width_log2_d;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] tx_map_q, tx_map_d;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] rx_map_q, rx_map_d;
  logic reversed_q, reversed_d;

  // Link control and events
  logic active_q, active_d;
  logic flush_q, flush_d;
  logic resume_q, resume_d;
  logic partner_fresh_q, partner_fresh_d;
  cll_lt_events_t events_q, events_d;

  // Received training words
  logic partner_valid;
  cll_ts_word_t partner_word;
  logic any_fresh;
  logic any_fresh_ack;
  logic any_lock_word;
  logic any_start_word;
  logic any_unready_word;
  logic [7:0] width_lanes;
  logic any_other_start_word;

  always_comb begin
    partner_valid        = 1'b0;
    partner_word         = ts_i[0];
    any_fresh            = 1'b0;
    any_fresh_ack        = 1'b0;
    any_lock_word        = 1'b0;
    any_start_word       = 1'b0;
    any_unready_word     = 1'b0;
    any_other_start_word = 1'b0;
    for (int p = MAX_LANES - 1; p >= 0; p--) begin
      if (ts_valid_i[p]) begin
        any_fresh |= ts_i[p].flags[TS_FLAG_FRESH];
        any_fresh_ack |= ts_i[p].flags[TS_FLAG_FRESH_ACK];
        any_lock_word |= (ts_i[p].ts_type == TS_LOCK);
        any_start_word |= (ts_i[p].ts_type == TS_START);
        any_unready_word |= (ts_i[p].ts_type == TS_CONFIG) && !ts_i[p].flags[TS_FLAG_RX_READY];
        any_other_start_word |= (ts_i[p].ts_type == TS_START) && (ts_i[p].width != width_lanes);
        if ((ts_i[p].ts_type == TS_CONFIG) || (ts_i[p].ts_type == TS_START)) begin
          partner_valid = 1'b1;
          partner_word  = ts_i[p];
        end
      end
    end
  end

  // Width agreement
  logic [WIDTH_LOG_W-1:0] lanes_log2;
  logic [WIDTH_LOG_W-1:0] proposal_log2;
  logic [WIDTH_LOG_W-1:0] partner_log2;
  logic partner_width_ok;
  logic [WIDTH_LOG_W-1:0] agreed_log2;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] map_tx;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] map_rx;
  logic [MAX_LANES-1:0] map_rx_lanes;
  logic map_unique;
  logic map_reversed;
  logic config_ok;

  always_comb begin
    int unsigned usable_count;
    usable_count = $countones(usable_q);
    lanes_log2   = '0;
    for (int w = 1; w <= 3; w++) begin
      if (usable_count >= (1 << w)) begin
        lanes_log2 = WIDTH_LOG_W'(w);
      end
    end
    proposal_log2 = (lanes_log2 < cap_q) ? lanes_log2 : cap_q;

    partner_width_ok = 1'b0;
    partner_log2 = '0;
    for (int w = 0; w <= 3; w++) begin
      if (p_width_q == 8'(1 << w)) begin
        partner_width_ok = 1'b1;
        partner_log2 = WIDTH_LOG_W'(w);
      end
    end
    agreed_log2 = (partner_log2 < proposal_log2) ? partner_log2 : proposal_log2;
  end

  // A second choice must not need a lane that the first one took out of the aligner
  assign config_ok = (usable_q != '0) && partner_width_ok && map_unique && p_num_vc_ok_q &&
      ((map_rx_lanes & ~align_lanes_q) == '0);

  // A partner that failed a step comes back with a lower cap while we may
  // still hold the width chosen from its first TS_CONFIG, so we choose again
  // from its latest word.
  logic partner_narrower;
  assign partner_narrower = (state_q == LT_CONFIGURE) && (cfg_step_q == CFG_READY) &&
      partner_width_ok && (partner_log2 < width_log2_q);

  // A partner TS_LOCK after its TS_CONFIG, or another mask, means that it
  // trained again from lock, so we drop what we took from it and restart the
  // aligner on every lane we locked. A partner TS_START before we set rx_ready
  // was started on our words from before such a restart. The aligner does not
  // take that marker, and we restart it to lock again on what follows.
  logic partner_relock;
  logic partner_early_start;
  logic partner_stale_start;
  logic step_restart;
  assign partner_relock = (state_q == LT_CONFIGURE) && p_seen_q &&
      (any_lock_word || (partner_valid && (partner_word.rx_lane_mask != p_mask_q)));
  assign partner_early_start = ((state_q == LT_LOCK) || ((state_q == LT_CONFIGURE) && !rx_ready_q)) &&
      any_start_word;
  // A partner marker at a width other than the one we chose was started on our
  // words from before our last retrain or choice. The aligner may already have
  // taken it and would then hide the partner's TS_LOCK, so we restart the step.
  assign partner_stale_start = (state_q == LT_CONFIGURE) && rx_ready_q && any_other_start_word;

  cll_ltssm_lane_map u_lane_map (
      .usable_i      (usable_q),
      .partner_lane_i(field_q),
      .width_log2_i  (agreed_log2),
      .tx_map_o      (map_tx),
      .rx_map_o      (map_rx),
      .rx_lanes_o    (map_rx_lanes),
      .unique_o      (map_unique),
      .reversed_o    (map_reversed)
  );

  // Training columns
  logic [MAX_LANES-1:0] locked_lanes;
  logic [MAX_LANES-1:0] lane_silent;
  logic start_ok;
  logic start_now;
  cll_ts_type_e ts_type;
  logic [7:0] rx_mask_field;
  logic [7:0] flags;
  logic [15:0] expected_field;

  assign start_ok = (state_q == LT_CONFIGURE) && rx_ready_q && p_seen_q &&
      p_flags_q[TS_FLAG_RX_READY] && !p_flags_q[TS_FLAG_FRESH] && !fresh_q &&
      (p_width_q == width_lanes);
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
    width_lanes = rx_ready_q ? 8'(1 << width_log2_q) : 8'(1 << cap_q);
    rx_mask_field = '0;
    rx_mask_field[MAX_LANES-1:0] = (state_q == LT_LOCK) ? locked_lanes : final_mask_q;
    flags = '0;
    flags[TS_FLAG_FRESH] = fresh_q;
    flags[TS_FLAG_FRESH_ACK] = seen_fresh_q;
    flags[TS_FLAG_RX_READY] = rx_ready_q;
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

  // Step conditions
  logic [MAX_LANES-1:0] enabled;
  logic [MAX_LANES-1:0] reset_ask;
  logic [MAX_LANES-1:0] lanes_up;
  logic timeout;
  logic detect_timeout;
  logic detect_done;
  logic lock_done;
  logic lock_loss;
  logic bad_flits;
  logic unframed;
  logic partner_withdrawn;
  logic marker_lost;
  logic deskew_lost;
  logic in_step;
  logic trained_lane_loss;
  logic trained_lane_disabled;
  logic step_lane_drop;
  logic retrain_cause;

  assign enabled = ~cfg_i.lane_disable;
  assign in_step = (state_q == LT_LOCK) || (state_q == LT_CONFIGURE);
  // Each detect asks once per lane, and only after the lane's last handshake
  // has ended, because a PHY request must stay up until its acknowledge even
  // when detect, or link_enable, moves on without the lane
  assign reset_ask = ((state_q == LT_DETECT) && cfg_i.link_enable) ?
      (enabled & ~reset_asked_q & ~phy_req_q & ~phy_rst_ack_i) : '0;
  assign lanes_up = enabled & reset_asked_q & ~phy_req_q & ~phy_rst_ack_i & phy_lock_i &
      phy_sig_det_i;
  assign locked_lanes = align_lanes_q & lane_locked_i;
  assign timeout = (cfg_i.train_timeout != '0) && (timer_q >= cfg_i.train_timeout);
  // Lanes that are slow to come up are left behind early, so the partner's
  // later steps do not time out while we wait for them
  assign detect_timeout = (cfg_i.train_timeout != '0) && (timer_q >= (cfg_i.train_timeout >> 3));
  // With the timeout off nothing would leave a failed lane out, so we wait
  // only for the lanes that were up when the last detect ended
  assign detect_done = ((enabled != '0) && (lanes_up == enabled)) ||
      ((lanes_up != '0) && (detect_timeout ||
      ((cfg_i.train_timeout == '0) && ((enabled & last_up_q & ~lanes_up) == '0))));
  assign lock_done = !restart_q && (align_lanes_q != '0) && (locked_lanes == align_lanes_q) && deskewed_i &&
      ((align_lanes_q & ~field_ok_q) == '0);
  assign lock_loss = (align_lanes_q & ~(phy_lock_i & phy_sig_det_i)) != '0;
  assign bad_flits = (cfg_i.retrain_bad_flits != '0) && (bad_count_q >= cfg_i.retrain_bad_flits);
  // Our marker went out but the partner's never framed a flit here, so the
  // partner is still training or its marker was lost; only a retrain meets it
  assign unframed = !framed_q && timeout;
  // Training words reach us in active only until the partner's marker. A
  // TS_LOCK or an unready TS_CONFIG there means the partner is not going to
  // send the marker we wait for.
  assign partner_withdrawn = (state_q == LT_ACTIVE) && (any_lock_word || any_unready_word);
  // Before its marker the partner sends training words only, so columns
  // without them mean that we missed the marker and it sends flits
  assign marker_lost = 32'(missing_q) >= MARKER_WAIT;
  // The aligner drops deskew when a lane of the width falls so far behind
  // that another lane overruns its deskew buffer. A flush or restart drops it
  // too, but neither is raised in active, so a low deskewed_i there means a
  // lane that stopped delivering words while its lock stayed up.
  assign deskew_lost = (state_q == LT_ACTIVE) && !deskewed_i;
  assign retrain_cause = replay_retrain_i || lock_loss || cfg_i.retrain_req || lane_in_reset_i ||
      bad_flits || unframed || partner_withdrawn || marker_lost || deskew_lost;
  // A lane of our mask that goes down in configure, or a lane reset in lock
  // or configure, ends the step without a failure so that detect can leave
  // the lane out
  assign trained_lane_loss = (final_mask_q & ~(phy_lock_i & phy_sig_det_i)) != '0;
  // A lane that was enabled when detect ended and is now disabled goes the
  // same way, in lock too, so that detect leaves it out on both sides
  assign trained_lane_disabled = (train_enabled_q & cfg_i.lane_disable) != '0;
  assign step_lane_drop = trained_lane_disabled || ((state_q == LT_CONFIGURE) && trained_lane_loss);
  // Such a lane keeps sending training words until we next enter active. A
  // partner in configure restarts its aligner on every lane it locked when
  // our TS_LOCK comes back, and would wait there for a lane gone quiet.
  assign lane_silent = cfg_i.lane_disable & ~disable_held_q & ~(in_step ? train_enabled_q : '0);

  // Next state
  always_comb begin
    state_d         = state_q;
    timer_d         = (timer_q == '1) ? timer_q : timer_q + 1'b1;
    cap_d           = cap_q;
    last_width_d    = last_width_q;
    fresh_d         = fresh_q;
    seen_fresh_d    = seen_fresh_q;
    phy_req_d       = (phy_req_q & ~phy_rst_ack_i) | reset_ask;
    reset_asked_d   = reset_asked_q | reset_ask;
    train_enabled_d = train_enabled_q;
    disable_held_d  = disable_held_q;
    last_up_d       = last_up_q;
    align_lanes_d   = align_lanes_q;
    narrowed_d      = narrowed_q;
    restart_d       = 1'b0;
    index_d         = index_q;
    start_d         = start_q;
    field_d         = field_q;
    field_ok_d      = field_ok_q;
    final_mask_d    = final_mask_q;
    bad_count_d     = bad_count_q;
    missing_d       = missing_q;
    framed_d        = framed_q || ((state_q == LT_ACTIVE) && dec_valid_i);
    p_seen_d        = p_seen_q;
    p_mask_d        = p_mask_q;
    p_width_d       = p_width_q;
    p_flags_d       = p_flags_q;
    p_expected_d    = p_expected_q;
    p_num_vc_ok_d   = p_num_vc_ok_q;
    cfg_step_d      = cfg_step_q;
    usable_d        = usable_q;
    rx_ready_d      = rx_ready_q;
    width_log2_d    = width_log2_q;
    tx_map_d        = tx_map_q;
    rx_map_d        = rx_map_q;
    reversed_d      = reversed_q;
    active_d        = active_q;
    flush_d         = 1'b0;
    resume_d        = 1'b0;
    partner_fresh_d = 1'b0;
    events_d        = '0;

    // Fresh handshake, carried across failed trainings
    if (train_mode_o) begin
      if (any_fresh_ack) begin
        fresh_d = 1'b0;
      end
      if (any_fresh) begin
        seen_fresh_d = 1'b1;
      end
    end

    // Partner lane numbers and parameters
    if (in_step) begin
      for (int p = 0; p < MAX_LANES; p++) begin
        if (ts_valid_i[p]) begin
          field_d[p]    = ts_i[p].lane[2:0];
          field_ok_d[p] = (ts_i[p].lane < 8'd8);
        end
      end
    end
    if ((state_q == LT_CONFIGURE) && partner_valid) begin
      p_seen_d      = 1'b1;
      p_mask_d      = partner_word.rx_lane_mask;
      p_width_d     = partner_word.width;
      p_flags_d     = partner_word.flags;
      p_expected_d  = partner_word.expected_seq[SEQ_W-1:0];
      p_num_vc_ok_d = (partner_word.num_vc == 8'(NUM_VC));
    end

    if (in_step) begin
      disable_held_d = disable_held_q | (train_enabled_q & cfg_i.lane_disable);
    end

    // Column written
    if (train_mode_o && train_ready_i) begin
      index_d = index_q + 16'd1;
      if (start_q && (index_q[1:0] == 2'd3)) begin
        start_d = 1'b0;
        seen_fresh_d = 1'b0;
      end
    end

    // Training columns missing a word while we wait for the partner's marker
    if ((state_q == LT_ACTIVE) && ts_col_i) begin
      if ((align_lanes_q & ~ts_valid_i) != '0) begin
        missing_d = marker_lost ? missing_q : missing_q + 1'b1;
      end else begin
        missing_d = '0;
      end
    end

    // Bad flits with training words in a row
    if ((state_q == LT_ACTIVE) && dec_valid_i && dec_i.last) begin
      if (!dec_i.status.good && dec_i.status.train_seen) begin
        bad_count_d = (bad_count_q == '1) ? bad_count_q : bad_count_q + 1'b1;
      end else begin
        bad_count_d = '0;
      end
    end

    unique case (state_q)
      LT_RESET: begin
        if (cfg_i.link_enable) begin
          state_d       = LT_DETECT;
          timer_d       = '0;
          reset_asked_d = phy_req_q;
        end
      end

      LT_DETECT: begin
        if (detect_done) begin
          state_d         = LT_LOCK;
          timer_d         = '0;
          last_up_d       = lanes_up;
          train_enabled_d = enabled;
          restart_d       = 1'b1;
          align_lanes_d   = lanes_up;
          narrowed_d      = 1'b0;
          field_ok_d      = '0;
        end else if (detect_timeout) begin
          timer_d       = '0;
          reset_asked_d = phy_req_d;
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
          state_d      = LT_CONFIGURE;
          timer_d      = '0;
          final_mask_d = align_lanes_q;
          p_seen_d     = 1'b0;
          cfg_step_d   = CFG_WAIT_PARTNER;
          rx_ready_d   = 1'b0;
          start_d      = 1'b0;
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

        unique case (cfg_step_q)
          CFG_WAIT_PARTNER: begin
            if (p_seen_q) begin
              for (int p = 0; p < MAX_LANES; p++) begin
                usable_d[p] = final_mask_q[p] && field_ok_q[p] && p_mask_q[field_q[p]];
              end
              cfg_step_d = CFG_MAP;
            end
          end
          CFG_MAP: begin
            if (config_ok) begin
              width_log2_d  = agreed_log2;
              tx_map_d      = map_tx;
              rx_map_d      = map_rx;
              reversed_d    = map_reversed;
              align_lanes_d = map_rx_lanes;
              rx_ready_d    = 1'b1;
              cfg_step_d    = CFG_READY;
            end
          end
          CFG_READY: begin
            if (partner_narrower) begin
              rx_ready_d = 1'b0;
              cfg_step_d = CFG_WAIT_PARTNER;
            end
          end
          default: ;
        endcase

        // Restart of the step
        if (step_restart) begin
          p_seen_d      = 1'b0;
          rx_ready_d    = 1'b0;
          cfg_step_d    = CFG_WAIT_PARTNER;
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
          events_d.degrade       = width_log2_q < last_width_q;
          last_width_d           = width_log2_q;
          bad_count_d            = '0;
          missing_d              = '0;
          timer_d                = '0;
          framed_d               = 1'b0;
          disable_held_d         = '0;
        end else if (lane_in_reset_i || step_lane_drop) begin
          state_d    = LT_RETRAIN;
          timer_d    = '0;
          flush_d    = 1'b1;
          rx_ready_d = 1'b0;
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
          rx_ready_d = 1'b0;
        end
      end

      LT_ACTIVE: begin
        if (retrain_cause) begin
          state_d            = LT_RETRAIN;
          timer_d            = '0;
          flush_d            = 1'b1;
          active_d           = 1'b0;
          start_d            = 1'b0;
          rx_ready_d         = 1'b0;
          events_d.retrain   = 1'b1;
          events_d.lock_loss = lock_loss || deskew_lost;
        end
      end

      LT_RETRAIN: begin
        if ((timer_q >= TIMER_W'(RETRAIN_WAIT)) && !lane_in_reset_i) begin
          state_d       = LT_DETECT;
          timer_d       = '0;
          reset_asked_d = phy_req_q;
        end
      end

      LT_DOWN: ;

      default: state_d = LT_RESET;
    endcase

    // Link disabled
    if (!cfg_i.link_enable && (state_q != LT_RESET)) begin
      state_d        = LT_RESET;
      flush_d        = 1'b1;
      active_d       = 1'b0;
      start_d        = 1'b0;
      rx_ready_d     = 1'b0;
      disable_held_d = '0;
      last_up_d      = '1;
      cap_d          = FULL_WIDTH_LOG2;
      last_width_d   = FULL_WIDTH_LOG2;
      events_d       = '0;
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
      phy_req_q       <= '0;
      reset_asked_q   <= '0;
      train_enabled_q <= '0;
      disable_held_q  <= '0;
      last_up_q       <= '1;
      align_lanes_q   <= '0;
      narrowed_q      <= 1'b0;
      restart_q       <= 1'b0;
      index_q         <= '0;
      start_q         <= 1'b0;
      field_q         <= '0;
      field_ok_q      <= '0;
      final_mask_q    <= '0;
      bad_count_q     <= '0;
      missing_q       <= '0;
      framed_q        <= 1'b0;
      p_seen_q        <= 1'b0;
      p_mask_q        <= '0;
      p_width_q       <= '0;
      p_flags_q       <= '0;
      p_expected_q    <= '0;
      p_num_vc_ok_q   <= 1'b0;
      cfg_step_q      <= CFG_WAIT_PARTNER;
      usable_q        <= '0;
      rx_ready_q      <= 1'b0;
      width_log2_q    <= FULL_WIDTH_LOG2;
      reversed_q      <= 1'b0;
      active_q        <= 1'b0;
      flush_q         <= 1'b0;
      resume_q        <= 1'b0;
      partner_fresh_q <= 1'b0;
      events_q        <= '0;
      for (int l = 0; l < MAX_LANES; l++) begin
        tx_map_q[l] <= LANE_IDX_W'(l);
        rx_map_q[l] <= LANE_IDX_W'(l);
      end
    end else begin
      state_q         <= state_d;
      timer_q         <= timer_d;
      cap_q           <= cap_d;
      last_width_q    <= last_width_d;
      fresh_q         <= fresh_d;
      seen_fresh_q    <= seen_fresh_d;
      phy_req_q       <= phy_req_d;
      reset_asked_q   <= reset_asked_d;
      train_enabled_q <= train_enabled_d;
      disable_held_q  <= disable_held_d;
      last_up_q       <= last_up_d;
      align_lanes_q   <= align_lanes_d;
      narrowed_q      <= narrowed_d;
      restart_q       <= restart_d;
      index_q         <= index_d;
      start_q         <= start_d;
      field_q         <= field_d;
      field_ok_q      <= field_ok_d;
      final_mask_q    <= final_mask_d;
      bad_count_q     <= bad_count_d;
      missing_q       <= missing_d;
      framed_q        <= framed_d;
      p_seen_q        <= p_seen_d;
      p_mask_q        <= p_mask_d;
      p_width_q       <= p_width_d;
      p_flags_q       <= p_flags_d;
      p_expected_q    <= p_expected_d;
      p_num_vc_ok_q   <= p_num_vc_ok_d;
      cfg_step_q      <= cfg_step_d;
      usable_q        <= usable_d;
      rx_ready_q      <= rx_ready_d;
      width_log2_q    <= width_log2_d;
      tx_map_q        <= tx_map_d;
      rx_map_q        <= rx_map_d;
      reversed_q      <= reversed_d;
      active_q        <= active_d;
      flush_q         <= flush_d;
      resume_q        <= resume_d;
      partner_fresh_q <= partner_fresh_d;
      events_q        <= events_d;
    end
  end

  // Outputs
  assign phy_rst_req_o   = phy_req_q;
  assign lane_silent_o   = lane_silent;
  assign align_restart_o = restart_q;
  assign align_lanes_o   = align_lanes_q;
  // A partner marker is ours only once we have shown rx_ready, so one that
  // was started on our words from before a restart or retrain frames nothing
  assign align_marker_o  = ((state_q == LT_CONFIGURE) && rx_ready_q) || (state_q == LT_ACTIVE);

  always_comb begin
    link_ctrl_o               = '0;
    link_ctrl_o.active        = active_q;
    link_ctrl_o.flush         = flush_q;
    link_ctrl_o.resume        = resume_q;
    link_ctrl_o.resume_seq    = p_expected_q;
    link_ctrl_o.partner_fresh = partner_fresh_q;
    link_ctrl_o.width_log2    = width_log2_q;
    link_ctrl_o.tx_lane_map   = tx_map_q;
    link_ctrl_o.rx_lane_map   = rx_map_q;
  end

  assign state_o = state_q;
  assign width_log2_o = width_log2_q;
  assign lanes_reversed_o = reversed_q;
  assign events_o = events_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    dec_i.first,
    dec_i.lcw,
    dec_i.status.crc_fail,
    dec_i.status.uncorrectable,
    dec_i.status.corrected,
    dec_i.status.corrected_symbols,
    dec_i.data,
    cfg_i.replay_timeout,
    cfg_i.replay_limit,
    cfg_i.renak_interval,
    partner_word.sync,
    partner_word.ts_type,
    partner_word.lane,
    partner_word.index,
    partner_word.max_lanes,
    partner_word.replay_depth_log2,
    partner_word.reorder_depth_log2,
    partner_word.reserved,
    partner_word.check,
    partner_word.expected_seq[15:SEQ_W]
  };

  // Checks
  `CLL_ASSERT_INIT(
      depths_pow2_a,
      ((REPLAY_DEPTH & (REPLAY_DEPTH - 1)) == 0) && ((REORDER_DEPTH & (REORDER_DEPTH - 1)) == 0))
  `CLL_ASSERT_NEVER(flush_pulse_a, flush_q && $past(flush_q), clk_i, rst_ni)
  `CLL_ASSERT(resume_enters_active_a, !resume_q || (active_q && !$past(active_q)), clk_i, rst_ni)
  `CLL_ASSERT(partner_fresh_with_resume_a, !partner_fresh_q || resume_q, clk_i, rst_ni)
  `CLL_ASSERT(active_only_in_active_a, !active_q || (state_q == LT_ACTIVE), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(phy_req_dropped_early_a, (phy_req_q & ~phy_req_d & ~phy_rst_ack_i) != '0,
                    clk_i, rst_ni)
  `CLL_ASSERT_NEVER(phy_req_raised_early_a, (~phy_req_q & phy_req_d & phy_rst_ack_i) != '0, clk_i,
                    rst_ni)
  `CLL_ASSERT_NEVER(phy_req_raised_outside_detect_a,
                    ((~phy_req_q & phy_req_d) != '0) && (state_q != LT_DETECT), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(pending_lane_trained_a,
                    (in_step || (state_q == LT_ACTIVE)) && ((align_lanes_q & phy_req_q) != '0),
                    clk_i, rst_ni)
  `CLL_ASSERT(width_in_range_a, (1 << width_log2_q) <= MAX_LANES, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(start_before_handshake_a, train_mode_o && (ts_type == TS_START) && fresh_q,
                    clk_i, rst_ni)
  `CLL_ASSERT(narrower_partner_drops_ready_a, !$past(partner_narrower) || !rx_ready_q, clk_i,
              rst_ni)
  `CLL_ASSERT(relock_restarts_step_a,
              $past(step_restart)
              |-> !rx_ready_q && !p_seen_q && restart_q && (cfg_step_q == CFG_WAIT_PARTNER), clk_i,
              rst_ni)
  `CLL_ASSERT(relock_widens_aligner_a,
              $past(step_restart) && (state_q == LT_CONFIGURE) |-> align_lanes_q == final_mask_q,
              clk_i, rst_ni)
  `CLL_ASSERT(relock_only_after_start_a, $past(partner_relock && !step_restart && cfg_i.link_enable)
                                         |-> state_q == LT_ACTIVE, clk_i, rst_ni)
  `CLL_ASSERT(stale_start_restarts_step_a,
              $past(partner_stale_start && !(start_now && train_ready_i) && cfg_i.link_enable)
              |-> restart_q && !rx_ready_q && (cfg_step_q == CFG_WAIT_PARTNER), clk_i, rst_ni)
  `CLL_ASSERT(early_start_restarts_aligner_a, $past(partner_early_start && cfg_i.link_enable)
                                              |-> restart_q, clk_i, rst_ni)
  `CLL_ASSERT(withdrawn_partner_retrains_a, $past(partner_withdrawn && cfg_i.link_enable)
                                            |-> (state_q == LT_RETRAIN) && !active_q, clk_i, rst_ni)
  `CLL_ASSERT(lost_marker_retrains_a, $past(marker_lost && active_q && cfg_i.link_enable)
                                      |-> state_q == LT_RETRAIN, clk_i, rst_ni)
  `CLL_ASSERT(lost_deskew_retrains_a, $past(deskew_lost && cfg_i.link_enable)
                                      |-> (state_q == LT_RETRAIN) && events_q.lock_loss, clk_i,
              rst_ni)
  `CLL_ASSERT(step_lane_drop_keeps_cap_a, $past(step_lane_drop && in_step && cfg_i.link_enable)
                                          |-> (cap_q == $past(cap_q)) && !events_q.train_fail,
              clk_i, rst_ni)
  `CLL_ASSERT(step_lane_drop_retrains_a,
              $past(step_lane_drop && in_step && cfg_i.link_enable && !(start_now && train_ready_i))
              |-> state_q == LT_RETRAIN, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(held_lane_in_active_a, (disable_held_q != '0) && (state_q == LT_ACTIVE), clk_i,
                    rst_ni)
  `CLL_ASSERT_KNOWN(link_ctrl_known_a, link_ctrl_o, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)

endmodule
