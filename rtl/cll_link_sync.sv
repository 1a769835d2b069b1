// Reset release and PHY status crossings of the link top level

module cll_link_sync
  import cll_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic lane_clk_i,
    input logic lane_rst_ni,

    // Released resets
    output logic core_rst_no,
    output logic lane_rst_no,
    output logic lane_in_reset_o,

    // PHY status, synchronized to the core clock
    input  logic [MAX_LANES-1:0] phy_lock_i,
    input  logic [MAX_LANES-1:0] phy_sig_det_i,
    input  logic [MAX_LANES-1:0] phy_rst_ack_i,
    output logic [MAX_LANES-1:0] phy_lock_sync_o,
    output logic [MAX_LANES-1:0] phy_sig_det_sync_o,
    output logic [MAX_LANES-1:0] phy_rst_ack_sync_o,

    // PHY reset request, from the core clock to the lane clock
    input  logic [MAX_LANES-1:0] phy_rst_req_i,
    output logic [MAX_LANES-1:0] phy_rst_req_o
);

  // Reset release
  cll_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_no)
  );

  cll_rst_sync u_lane_rst_sync (
      .clk_i (lane_clk_i),
      .rst_ni(lane_rst_ni),
      .rst_no(lane_rst_no)
  );

  // PHY status into the core, reset request out to the lanes
  cll_sync #(
      .WIDTH(2 * MAX_LANES)
  ) u_phy_status_sync (
      .clk_i (clk_i),
      .rst_ni(core_rst_no),
      .d_i   ({phy_lock_i, phy_sig_det_i}),
      .q_o   ({phy_lock_sync_o, phy_sig_det_sync_o})
  );

  // The acknowledge reads as high until the PHY's own value is through, so
  // after a core reset detect waits for the acknowledge of a request that the
  // reset withdrew to drop before it raises a new one
  cll_sync #(
      .WIDTH      (MAX_LANES),
      .RESET_VALUE('1)
  ) u_phy_rst_ack_sync (
      .clk_i (clk_i),
      .rst_ni(core_rst_no),
      .d_i   (phy_rst_ack_i),
      .q_o   (phy_rst_ack_sync_o)
  );

  // A lane reset alone sends the link through retrain
  logic lane_rst_core_n;

  cll_sync #(
      .WIDTH(1)
  ) u_lane_rst_core_sync (
      .clk_i (clk_i),
      .rst_ni(core_rst_no),
      .d_i   (lane_rst_ni),
      .q_o   (lane_rst_core_n)
  );

  assign lane_in_reset_o = !lane_rst_core_n;

  cll_sync #(
      .WIDTH(MAX_LANES)
  ) u_phy_rst_req_sync (
      .clk_i (lane_clk_i),
      .rst_ni(lane_rst_no),
      .d_i   (phy_rst_req_i),
      .q_o   (phy_rst_req_o)
  );

endmodule
