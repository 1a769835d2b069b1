// Partner words and lane selection of link training. We read the partner's
// lane numbers in lock and its parameters from its TS_CONFIG and TS_START words
// in configure, choose the usable lanes, the width and both lane maps from them,
// and flag the partner words that restart the configure step.

`include "cll_assert.svh"

module cll_ltssm_select
  import cll_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cll_lt_state_e                   state_i,
    input logic          [WIDTH_LOG_W-1:0] cap_i,
    input logic          [  MAX_LANES-1:0] align_lanes_i,
    input logic          [  MAX_LANES-1:0] final_mask_i,
    input logic          [  MAX_LANES-1:0] ts_valid_i,
    input cll_ts_word_t  [  MAX_LANES-1:0] ts_i,

    // Step events
    input logic lock_start_i,
    input logic configure_start_i,
    input logic step_restart_i,
    input logic drop_ready_i,

    // Partner words
    output logic                 any_fresh_o,
    output logic                 any_fresh_ack_o,
    output logic                 any_lock_word_o,
    output logic                 any_unready_word_o,
    output logic                 partner_relock_o,
    output logic                 partner_early_start_o,
    output logic                 partner_stale_start_o,
    output logic                 partner_ready_o,
    output logic [MAX_LANES-1:0] field_ok_o,
    output logic [    SEQ_W-1:0] partner_expected_o,

    // Choice
    output logic                                   choose_o,
    output logic [  MAX_LANES-1:0]                 choice_lanes_o,
    output logic                                   rx_ready_o,
    output logic [            7:0]                 width_lanes_o,
    output logic [WIDTH_LOG_W-1:0]                 width_log2_o,
    output logic [  MAX_LANES-1:0][LANE_IDX_W-1:0] tx_map_o,
    output logic [  MAX_LANES-1:0][LANE_IDX_W-1:0] rx_map_o,
    output logic                                   reversed_o
);

  typedef enum logic [1:0] {
    CFG_WAIT_PARTNER,
    CFG_MAP,
    CFG_READY
  } cfg_step_e;

  // Partner lane numbers and parameters
  logic [MAX_LANES-1:0][2:0] field_q, field_d;
  logic [MAX_LANES-1:0] field_ok_q, field_ok_d;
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

  logic in_step;
  logic [7:0] width_lanes;

  assign in_step = (state_i == LT_LOCK) || (state_i == LT_CONFIGURE);
  assign width_lanes = rx_ready_q ? 8'(1 << width_log2_q) : 8'(1 << cap_i);

  // Received training words
  logic partner_valid;
  cll_ts_word_t partner_word;
  logic any_lock_word;
  logic any_start_word;
  logic any_other_start_word;

  always_comb begin
    partner_valid        = 1'b0;
    partner_word         = ts_i[0];
    any_fresh_o          = 1'b0;
    any_fresh_ack_o      = 1'b0;
    any_lock_word        = 1'b0;
    any_start_word       = 1'b0;
    any_unready_word_o   = 1'b0;
    any_other_start_word = 1'b0;
    for (int p = MAX_LANES - 1; p >= 0; p--) begin
      if (ts_valid_i[p]) begin
        any_fresh_o |= ts_i[p].flags[TS_FLAG_FRESH];
        any_fresh_ack_o |= ts_i[p].flags[TS_FLAG_FRESH_ACK];
        any_lock_word |= (ts_i[p].ts_type == TS_LOCK);
        any_start_word |= (ts_i[p].ts_type == TS_START);
        any_unready_word_o |= (ts_i[p].ts_type == TS_CONFIG) && !ts_i[p].flags[TS_FLAG_RX_READY];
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
    proposal_log2 = (lanes_log2 < cap_i) ? lanes_log2 : cap_i;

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
      ((map_rx_lanes & ~align_lanes_i) == '0);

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

  // A partner that failed a step comes back with a lower cap while we may
  // still hold the width chosen from its first TS_CONFIG, so we choose again
  // from its latest word.
  logic partner_narrower;
  assign partner_narrower = (state_i == LT_CONFIGURE) && (cfg_step_q == CFG_READY) &&
      partner_width_ok && (partner_log2 < width_log2_q);

  // A partner TS_LOCK after its TS_CONFIG, or another mask, means that it
  // trained again from lock, so we drop what we took from it and restart the
  // aligner on every lane we locked. A partner TS_START before we set rx_ready
  // was started on our words from before such a restart. The aligner does not
  // take that marker, and we restart it to lock again on what follows.
  assign partner_relock_o = (state_i == LT_CONFIGURE) && p_seen_q &&
      (any_lock_word || (partner_valid && (partner_word.rx_lane_mask != p_mask_q)));
  assign partner_early_start_o =
      ((state_i == LT_LOCK) || ((state_i == LT_CONFIGURE) && !rx_ready_q)) && any_start_word;
  // A partner marker at a width other than the one we chose was started on our
  // words from before our last retrain or choice. The aligner may already have
  // taken it and would then hide the partner's TS_LOCK, so we restart the step.
  assign partner_stale_start_o = (state_i == LT_CONFIGURE) && rx_ready_q && any_other_start_word;

  assign partner_ready_o = p_seen_q && p_flags_q[TS_FLAG_RX_READY] &&
      !p_flags_q[TS_FLAG_FRESH] && (p_width_q == width_lanes);
  assign choose_o = (state_i == LT_CONFIGURE) && (cfg_step_q == CFG_MAP) && config_ok;

  // Next state
  always_comb begin
    field_d       = field_q;
    field_ok_d    = field_ok_q;
    p_seen_d      = p_seen_q;
    p_mask_d      = p_mask_q;
    p_width_d     = p_width_q;
    p_flags_d     = p_flags_q;
    p_expected_d  = p_expected_q;
    p_num_vc_ok_d = p_num_vc_ok_q;
    cfg_step_d    = cfg_step_q;
    usable_d      = usable_q;
    rx_ready_d    = rx_ready_q;
    width_log2_d  = width_log2_q;
    tx_map_d      = tx_map_q;
    rx_map_d      = rx_map_q;
    reversed_d    = reversed_q;

    // Partner lane numbers and parameters
    if (in_step) begin
      for (int p = 0; p < MAX_LANES; p++) begin
        if (ts_valid_i[p]) begin
          field_d[p]    = ts_i[p].lane[2:0];
          field_ok_d[p] = (ts_i[p].lane < 8'd8);
        end
      end
    end
    if ((state_i == LT_CONFIGURE) && partner_valid) begin
      p_seen_d      = 1'b1;
      p_mask_d      = partner_word.rx_lane_mask;
      p_width_d     = partner_word.width;
      p_flags_d     = partner_word.flags;
      p_expected_d  = partner_word.expected_seq[SEQ_W-1:0];
      p_num_vc_ok_d = (partner_word.num_vc == 8'(NUM_VC));
    end

    if (lock_start_i) begin
      field_ok_d = '0;
    end

    if (configure_start_i) begin
      p_seen_d   = 1'b0;
      cfg_step_d = CFG_WAIT_PARTNER;
      rx_ready_d = 1'b0;
    end

    // Choice
    if (state_i == LT_CONFIGURE) begin
      unique case (cfg_step_q)
        CFG_WAIT_PARTNER: begin
          if (p_seen_q) begin
            for (int p = 0; p < MAX_LANES; p++) begin
              usable_d[p] = final_mask_i[p] && field_ok_q[p] && p_mask_q[field_q[p]];
            end
            cfg_step_d = CFG_MAP;
          end
        end
        CFG_MAP: begin
          if (config_ok) begin
            width_log2_d = agreed_log2;
            tx_map_d     = map_tx;
            rx_map_d     = map_rx;
            reversed_d   = map_reversed;
            rx_ready_d   = 1'b1;
            cfg_step_d   = CFG_READY;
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
    end

    // Restart of the step
    if (step_restart_i) begin
      p_seen_d   = 1'b0;
      rx_ready_d = 1'b0;
      cfg_step_d = CFG_WAIT_PARTNER;
    end

    if (drop_ready_i) begin
      rx_ready_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_q       <= '0;
      field_ok_q    <= '0;
      p_seen_q      <= 1'b0;
      p_mask_q      <= '0;
      p_width_q     <= '0;
      p_flags_q     <= '0;
      p_expected_q  <= '0;
      p_num_vc_ok_q <= 1'b0;
      cfg_step_q    <= CFG_WAIT_PARTNER;
      usable_q      <= '0;
      rx_ready_q    <= 1'b0;
      width_log2_q  <= WIDTH_LOG_W'($clog2(MAX_LANES));
      reversed_q    <= 1'b0;
      for (int l = 0; l < MAX_LANES; l++) begin
        tx_map_q[l] <= LANE_IDX_W'(l);
        rx_map_q[l] <= LANE_IDX_W'(l);
      end
    end else begin
      field_q       <= field_d;
      field_ok_q    <= field_ok_d;
      p_seen_q      <= p_seen_d;
      p_mask_q      <= p_mask_d;
      p_width_q     <= p_width_d;
      p_flags_q     <= p_flags_d;
      p_expected_q  <= p_expected_d;
      p_num_vc_ok_q <= p_num_vc_ok_d;
      cfg_step_q    <= cfg_step_d;
      usable_q      <= usable_d;
      rx_ready_q    <= rx_ready_d;
      width_log2_q  <= width_log2_d;
      tx_map_q      <= tx_map_d;
      rx_map_q      <= rx_map_d;
      reversed_q    <= reversed_d;
    end
  end

  assign any_lock_word_o    = any_lock_word;
  assign field_ok_o         = field_ok_q;
  assign partner_expected_o = p_expected_q;
  assign choice_lanes_o     = map_rx_lanes;
  assign rx_ready_o         = rx_ready_q;
  assign width_lanes_o      = width_lanes;
  assign width_log2_o       = width_log2_q;
  assign tx_map_o           = tx_map_q;
  assign rx_map_o           = rx_map_q;
  assign reversed_o         = reversed_q;

  logic unused_word;
  assign unused_word = ^{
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
  `CLL_ASSERT(width_in_range_a, (1 << width_log2_q) <= MAX_LANES, clk_i, rst_ni)
  `CLL_ASSERT(ready_only_when_chosen_a, !rx_ready_q || (cfg_step_q == CFG_READY), clk_i, rst_ni)
  `CLL_ASSERT(narrower_partner_drops_ready_a, !$past(partner_narrower) || !rx_ready_q, clk_i,
              rst_ni)
  `CLL_ASSERT(relock_restarts_step_a,
              $past(step_restart_i)
              |-> !rx_ready_q && !p_seen_q && (cfg_step_q == CFG_WAIT_PARTNER), clk_i, rst_ni)
  `CLL_ASSERT(choice_fills_width_a, !choose_o || ($countones(map_rx_lanes) == (1 << agreed_log2)),
              clk_i, rst_ni)

endmodule
