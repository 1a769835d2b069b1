// Lane maps at a given width. The sender uses its lowest-numbered usable lanes
// in order, so our transmit logical lane l is our l-th usable lane, and the
// partner's logical lane l arrives on the usable lane whose received lane
// number is the l-th smallest.

`include "cll_assert.svh"

module cll_ltssm_lane_map
  import cll_pkg::*;
(
    input logic [MAX_LANES-1:0] usable_i,
    // Partner transmit lane received on each of our lanes
    input logic [MAX_LANES-1:0][2:0] partner_lane_i,
    input logic [WIDTH_LOG_W-1:0] width_log2_i,

    output logic [MAX_LANES-1:0][LANE_IDX_W-1:0] tx_map_o,
    output logic [MAX_LANES-1:0][LANE_IDX_W-1:0] rx_map_o,
    output logic [MAX_LANES-1:0] rx_lanes_o,
    output logic unique_o,
    output logic reversed_o
);

  localparam int unsigned RANK_W = LANE_IDX_W + 1;

  logic [MAX_LANES-1:0][RANK_W-1:0] tx_rank;
  logic [MAX_LANES-1:0][RANK_W-1:0] rx_rank;

  // Ranks
  always_comb begin
    unique_o = 1'b1;
    for (int p = 0; p < MAX_LANES; p++) begin
      tx_rank[p] = '0;
      rx_rank[p] = '0;
      for (int q = 0; q < MAX_LANES; q++) begin
        if (usable_i[q] && (q < p)) begin
          tx_rank[p] = tx_rank[p] + 1'b1;
        end
        if (usable_i[q] && (partner_lane_i[q] < partner_lane_i[p])) begin
          rx_rank[p] = rx_rank[p] + 1'b1;
        end
        if (usable_i[p] && usable_i[q] && (q != p) && (partner_lane_i[q] == partner_lane_i[p])) begin
          unique_o = 1'b0;
        end
      end
    end
  end

  // Maps, identity where no usable lane has the rank
  always_comb begin
    for (int l = 0; l < MAX_LANES; l++) begin
      tx_map_o[l] = LANE_IDX_W'(l);
      rx_map_o[l] = LANE_IDX_W'(l);
      for (int p = 0; p < MAX_LANES; p++) begin
        if (usable_i[p] && (32'(tx_rank[p]) == l)) begin
          tx_map_o[l] = LANE_IDX_W'(p);
        end
        if (usable_i[p] && (32'(rx_rank[p]) == l)) begin
          rx_map_o[l] = LANE_IDX_W'(p);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < MAX_LANES; p++) begin
      rx_lanes_o[p] = usable_i[p] && (32'(rx_rank[p]) < (1 << width_log2_i));
    end
  end

  // Reversed when the partner's two lowest lanes arrive in descending order
  assign reversed_o = ($countones(usable_i) >= 2) && (rx_map_o[0] > rx_map_o[1]);

  `CLL_ASSERT_INIT(lanes_supported_a, (MAX_LANES >= 2) && (MAX_LANES <= 8))

endmodule
