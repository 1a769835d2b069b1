// Retrain causes and lane loss in training. In active we watch the receive
// lanes, the aligner, the partner's training words and the decoded flits for
// a reason to retrain. In lock and configure a lane that goes away ends the
// step, and a lane disabled there keeps sending training words until active.

`include "cll_assert.svh"

module cll_ltssm_causes
  import cll_pkg::*;
#(
    // Training columns in active, each missing a word on some lane of the
    // width, after which the partner's marker is taken as lost
    parameter int unsigned MARKER_WAIT = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input cll_cfg_t      cfg_i,
    input cll_lt_state_e state_i,
    input logic          timeout_i,
    input logic          lock_start_i,
    input logic          active_start_i,
    input logic          link_off_i,

    input logic [MAX_LANES-1:0] align_lanes_i,
    input logic [MAX_LANES-1:0] final_mask_i,
    input logic [MAX_LANES-1:0] phy_lock_i,
    input logic [MAX_LANES-1:0] phy_sig_det_i,
    input logic                 lane_in_reset_i,

    // Aligner and partner words
    input logic                 deskewed_i,
    input logic                 ts_col_i,
    input logic [MAX_LANES-1:0] ts_valid_i,
    input logic                 partner_lock_i,
    input logic                 partner_unready_i,

    input logic         dec_valid_i,
    input cll_rx_beat_t dec_i,
    input logic         dec_train_all_i,
    input logic         replay_retrain_i,

    output logic                 retrain_cause_o,
    output logic                 lock_lost_o,
    output logic                 partner_withdrawn_o,
    output logic                 marker_lost_o,
    output logic                 partner_training_o,
    output logic                 deskew_lost_o,
    output logic                 step_lane_drop_o,
    output logic [MAX_LANES-1:0] lane_silent_o
);

  localparam int unsigned BAD_W = $bits(cfg_i.retrain_bad_flits);
  // One more than the largest retrain_bad_flits, so the bad-flit cause, when
  // it is on, always comes first
  localparam int unsigned TRAIN_FLITS = 1 << BAD_W;

  logic [MAX_LANES-1:0] train_enabled_q, train_enabled_d;
  logic [MAX_LANES-1:0] disable_held_q, disable_held_d;
  logic [BAD_W-1:0] bad_count_q, bad_count_d;
  logic [$clog2(TRAIN_FLITS+1)-1:0] train_count_q, train_count_d;
  logic [$clog2(MARKER_WAIT+1)-1:0] missing_q, missing_d;
  logic framed_q, framed_d;

  logic in_step;
  logic lock_loss;
  logic bad_flits;
  logic partner_training;
  logic unframed;
  logic partner_withdrawn;
  logic marker_lost;
  logic deskew_lost;
  logic trained_lane_loss;
  logic trained_lane_disabled;

  assign in_step = (state_i == LT_LOCK) || (state_i == LT_CONFIGURE);

  // Causes in active
  assign lock_loss = (align_lanes_i & ~(phy_lock_i & phy_sig_det_i)) != '0;
  assign bad_flits = (cfg_i.retrain_bad_flits != '0) && (bad_count_q >= cfg_i.retrain_bad_flits);
  // A partner that went back through training after its marker sends only
  // training words, so our framing turns them into bad flits made of nothing
  // else. Symbol errors practically never make a valid training word, so this
  // cause stays on when the bad-flit cause is off.
  assign partner_training = 32'(train_count_q) >= TRAIN_FLITS;
  // Our marker went out but the partner's never framed a flit here, so the
  // partner is still training or its marker was lost; only a retrain meets it
  assign unframed = !framed_q && timeout_i;
  // Training words reach us in active only until the partner's marker. A
  // TS_LOCK or an unready TS_CONFIG there means the partner is not going to
  // send the marker we wait for.
  assign partner_withdrawn = (state_i == LT_ACTIVE) && (partner_lock_i || partner_unready_i);
  // Before its marker the partner sends training words only, so columns
  // without them mean that we missed the marker and it sends flits
  assign marker_lost = 32'(missing_q) >= MARKER_WAIT;
  // The aligner drops deskew when a lane of the width falls so far behind
  // that another lane overruns its deskew buffer. A flush or restart drops it
  // too, but neither is raised in active, so a low deskewed_i there means a
  // lane that stopped delivering words while its lock stayed up.
  assign deskew_lost = (state_i == LT_ACTIVE) && !deskewed_i;
  assign retrain_cause_o = replay_retrain_i || lock_loss || cfg_i.retrain_req || lane_in_reset_i ||
      bad_flits || partner_training || unframed || partner_withdrawn || marker_lost || deskew_lost;

  // Lane loss in lock and configure
  // A lane of our mask that goes down in configure, or a lane reset in lock
  // or configure, ends the step without a failure so that detect can leave
  // the lane out
  assign trained_lane_loss = (final_mask_i & ~(phy_lock_i & phy_sig_det_i)) != '0;
  // A lane that was enabled when detect ended and is now disabled goes the
  // same way, in lock too, so that detect leaves it out on both sides
  assign trained_lane_disabled = (train_enabled_q & cfg_i.lane_disable) != '0;
  assign step_lane_drop_o = trained_lane_disabled ||
      ((state_i == LT_CONFIGURE) && trained_lane_loss);
  // Such a lane keeps sending training words until we next enter active. A
  // partner in configure restarts its aligner on every lane it locked when
  // our TS_LOCK comes back, and would wait there for a lane gone quiet.
  assign lane_silent_o = cfg_i.lane_disable & ~disable_held_q & ~(in_step ? train_enabled_q : '0);

  // Next state
  always_comb begin
    train_enabled_d = train_enabled_q;
    disable_held_d  = disable_held_q;
    bad_count_d     = bad_count_q;
    train_count_d   = train_count_q;
    missing_d       = missing_q;
    framed_d        = framed_q || ((state_i == LT_ACTIVE) && dec_valid_i);

    if (lock_start_i) begin
      train_enabled_d = ~cfg_i.lane_disable;
    end

    if (in_step) begin
      disable_held_d = disable_held_q | (train_enabled_q & cfg_i.lane_disable);
    end

    // Training columns missing a word while we wait for the partner's marker
    if ((state_i == LT_ACTIVE) && ts_col_i) begin
      if ((align_lanes_i & ~ts_valid_i) != '0) begin
        missing_d = marker_lost ? missing_q : missing_q + 1'b1;
      end else begin
        missing_d = '0;
      end
    end

    // Bad flits with training words in a row
    if ((state_i == LT_ACTIVE) && dec_valid_i && dec_i.last) begin
      if (!dec_i.status.good && dec_i.status.train_seen) begin
        bad_count_d = (bad_count_q == '1) ? bad_count_q : bad_count_q + 1'b1;
      end else begin
        bad_count_d = '0;
      end
      if (!dec_i.status.good && dec_train_all_i) begin
        train_count_d = partner_training ? train_count_q : train_count_q + 1'b1;
      end else begin
        train_count_d = '0;
      end
    end

    if (active_start_i) begin
      bad_count_d    = '0;
      train_count_d  = '0;
      missing_d      = '0;
      framed_d       = 1'b0;
      disable_held_d = '0;
    end

    if (link_off_i) begin
      disable_held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_enabled_q <= '0;
      disable_held_q  <= '0;
      bad_count_q     <= '0;
      train_count_q   <= '0;
      missing_q       <= '0;
      framed_q        <= 1'b0;
    end else begin
      train_enabled_q <= train_enabled_d;
      disable_held_q  <= disable_held_d;
      bad_count_q     <= bad_count_d;
      train_count_q   <= train_count_d;
      missing_q       <= missing_d;
      framed_q        <= framed_d;
    end
  end

  assign lock_lost_o         = lock_loss || deskew_lost;
  assign partner_withdrawn_o = partner_withdrawn;
  assign marker_lost_o       = marker_lost;
  assign partner_training_o  = partner_training;
  assign deskew_lost_o       = deskew_lost;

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
    cfg_i.train_timeout,
    cfg_i.link_enable
  };

  // Checks
  `CLL_ASSERT(missing_in_range_a, 32'(missing_q) <= MARKER_WAIT, clk_i, rst_ni)
  `CLL_ASSERT(train_count_in_range_a, 32'(train_count_q) <= TRAIN_FLITS, clk_i, rst_ni)
  `CLL_ASSERT(train_all_is_seen_a,
              !(dec_valid_i && dec_i.last && dec_train_all_i) || dec_i.status.train_seen, clk_i,
              rst_ni)
  `CLL_ASSERT(bad_flits_first_a, !partner_training || bad_flits || (cfg_i.retrain_bad_flits == '0),
              clk_i, rst_ni)
  `CLL_ASSERT_NEVER(held_lane_in_active_a, (disable_held_q != '0) && (state_i == LT_ACTIVE), clk_i,
                    rst_ni)
  `CLL_ASSERT(active_start_in_configure_a, !active_start_i || (state_i == LT_CONFIGURE), clk_i,
              rst_ni)

endmodule
