// PHY reset handshakes of link training. Each detect asks the PHY once per
// enabled lane to reset it, and a lane is up once its request has been
// acknowledged, the acknowledge has dropped and lock and signal detect are high.
// Detect ends when the lanes it waits for are up.

`include "cll_assert.svh"

module cll_ltssm_phy_reset
  import cll_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cll_lt_state_e                 state_i,
    input logic                          link_enable_i,
    input logic          [MAX_LANES-1:0] lane_disable_i,
    input logic                          timeout_off_i,
    input logic                          detect_timeout_i,
    input logic                          detect_start_i,
    input logic                          link_off_i,

    // PHY handshake, synchronized into the core
    input  logic [MAX_LANES-1:0] phy_lock_i,
    input  logic [MAX_LANES-1:0] phy_sig_det_i,
    input  logic [MAX_LANES-1:0] phy_rst_ack_i,
    output logic [MAX_LANES-1:0] phy_rst_req_o,

    output logic [MAX_LANES-1:0] lanes_up_o,
    output logic                 detect_done_o
);

  logic [MAX_LANES-1:0] phy_req_q, phy_req_d;
  logic [MAX_LANES-1:0] reset_asked_q, reset_asked_d;
  logic [MAX_LANES-1:0] last_up_q, last_up_d;

  logic [MAX_LANES-1:0] enabled;
  logic [MAX_LANES-1:0] reset_ask;
  logic [MAX_LANES-1:0] lanes_up;
  logic detect_done;

  assign enabled = ~lane_disable_i;
  // Each detect asks once per lane, and only after the lane's last handshake
  // has ended, because a PHY request must stay up until its acknowledge even
  // when detect, or link_enable, moves on without the lane
  assign reset_ask = ((state_i == LT_DETECT) && link_enable_i) ?
      (enabled & ~reset_asked_q & ~phy_req_q & ~phy_rst_ack_i) : '0;
  assign lanes_up = enabled & reset_asked_q & ~phy_req_q & ~phy_rst_ack_i & phy_lock_i &
      phy_sig_det_i;
  // With the timeout off nothing would leave a failed lane out, so we wait
  // only for the lanes that were up when the last detect ended
  assign detect_done = ((enabled != '0) && (lanes_up == enabled)) ||
      ((lanes_up != '0) && (detect_timeout_i ||
      (timeout_off_i && ((enabled & last_up_q & ~lanes_up) == '0))));

  // Next state
  always_comb begin
    phy_req_d     = (phy_req_q & ~phy_rst_ack_i) | reset_ask;
    reset_asked_d = reset_asked_q | reset_ask;
    last_up_d     = last_up_q;

    // A new detect, or one that timed out with no lane up, asks again
    if (detect_start_i) begin
      reset_asked_d = phy_req_q;
    end else if ((state_i == LT_DETECT) && !detect_done && detect_timeout_i) begin
      reset_asked_d = phy_req_d;
    end

    if (link_off_i) begin
      last_up_d = '1;
    end else if ((state_i == LT_DETECT) && detect_done) begin
      last_up_d = lanes_up;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_req_q     <= '0;
      reset_asked_q <= '0;
      last_up_q     <= '1;
    end else begin
      phy_req_q     <= phy_req_d;
      reset_asked_q <= reset_asked_d;
      last_up_q     <= last_up_d;
    end
  end

  assign phy_rst_req_o = phy_req_q;
  assign lanes_up_o    = lanes_up;
  assign detect_done_o = detect_done;

  // Checks
  `CLL_ASSERT_NEVER(phy_req_dropped_early_a, (phy_req_q & ~phy_req_d & ~phy_rst_ack_i) != '0,
                    clk_i, rst_ni)
  `CLL_ASSERT_NEVER(phy_req_raised_early_a, (~phy_req_q & phy_req_d & phy_rst_ack_i) != '0, clk_i,
                    rst_ni)
  `CLL_ASSERT_NEVER(phy_req_raised_outside_detect_a,
                    ((~phy_req_q & phy_req_d) != '0) && (state_i != LT_DETECT), clk_i, rst_ni)
  `CLL_ASSERT(detect_start_outside_detect_a, !detect_start_i || (state_i != LT_DETECT), clk_i,
              rst_ni)

endmodule
