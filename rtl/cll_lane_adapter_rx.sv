// Receive lane adapter: one asynchronous FIFO per physical lane into the core

`include "cll_assert.svh"

module cll_lane_adapter_rx
  import cll_pkg::*;
#(
    // The core reads a word every cycle at 360 MHz against one word per 4 ns
    // from the lane, so the fill never exceeds the words written during the
    // write pointer synchronizer delay, which is three or four.
    parameter int unsigned FIFO_DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lane_clk_i,
    input logic lane_rst_ni,
    input logic flush_i,

    // PHY, lane clock
    input logic [MAX_LANES-1:0][LANE_W-1:0] phy_rx_data_i,
    input logic [MAX_LANES-1:0]             phy_rx_valid_i,

    // Lane words, core clock
    output logic [MAX_LANES-1:0]             word_valid_o,
    output logic [MAX_LANES-1:0][LANE_W-1:0] word_o
);

  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH) + 1;

  logic [MAX_LANES-1:0] fifo_wready;
  logic [MAX_LANES-1:0] fifo_rvalid;
  logic [MAX_LANES-1:0][LANE_W-1:0] fifo_rdata;
  logic [MAX_LANES-1:0][FIFO_PTR_W-1:0] fifo_wfill;

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_lane
    cll_async_fifo #(
        .WIDTH(LANE_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .wclk_i  (lane_clk_i),
        .wrst_ni (lane_rst_ni),
        .wflush_i(1'b0),
        .wvalid_i(phy_rx_valid_i[p]),
        .wdata_i (phy_rx_data_i[p]),
        .wready_o(fifo_wready[p]),
        .wfill_o (fifo_wfill[p]),
        .rclk_i  (clk_i),
        .rrst_ni (rst_ni),
        .rflush_i(flush_i),
        .rvalid_o(fifo_rvalid[p]),
        .rdata_o (fifo_rdata[p]),
        .rready_i(fifo_rvalid[p])
    );
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_o <= '0;
    end else begin
      word_valid_o <= fifo_rvalid & {MAX_LANES{!flush_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < MAX_LANES; p++) begin
      if (fifo_rvalid[p]) begin
        word_o[p] <= fifo_rdata[p];
      end
    end
  end

  // The core drains faster than a lane fills, so a lane FIFO that is not
  // being cleared never comes within two words of full
  for (genvar p = 0; p < MAX_LANES; p++) begin : g_check
    `CLL_ASSERT(rx_fill_margin_a, !fifo_wready[p] || (fifo_wfill[p] <= FIFO_PTR_W'(FIFO_DEPTH - 2)),
                lane_clk_i, lane_rst_ni)
  end

  `CLL_ASSERT_KNOWN(word_valid_known_a, word_valid_o, clk_i, rst_ni)

endmodule
