// Receive de-striping. Column k of a beat holds segments k*W to k*W+W-1, and
// segment k*W+l comes from the physical lane that carries logical lane l. The
// earlier columns of a beat are held here and the last one is passed straight
// through, so the beat leaves in the cycle its last column arrives.

`include "cll_assert.svh"

module cll_lane_destripe
  import cll_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cll_link_ctrl_t link_ctrl_i,

    // Columns from the aligner
    input logic                             col_valid_i,
    input logic                             col_first_i,
    input logic                             col_train_seen_i,
    input logic                             col_train_all_i,
    input logic [MAX_LANES-1:0][LANE_W-1:0] col_words_i,

    // Core beats
    output logic      beat_valid_o,
    output cll_beat_t beat_o,
    output logic      beat_train_seen_o,
    output logic      beat_train_all_o
);

  localparam int unsigned COL_W = LANE_IDX_W + 1;

  // Segment sources at the current width, one cycle behind the link control
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] seg_lane_q;
  logic [MAX_LANES-1:0][COL_W-1:0] seg_col_q;
  logic [COL_W-1:0] last_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_lane_q <= '0;
      seg_col_q  <= '0;
      last_col_q <= '0;
    end else begin
      last_col_q <= COL_W'((MAX_LANES >> link_ctrl_i.width_log2) - 1);
      // An unsigned index keeps the lane map read in range. Sized from a
      // signed int, lanes 2 and 3 read at -2 and -1 after slang elaboration.
      for (int unsigned j = 0; j < MAX_LANES; j++) begin
        seg_col_q[j] <= COL_W'(j >> link_ctrl_i.width_log2);
        seg_lane_q[j] <= link_ctrl_i.rx_lane_map[LANE_IDX_W'(j) & LANE_IDX_W'((1 << link_ctrl_i.width_log2) - 1)];
      end
    end
  end

  // Column and beat position
  logic in_flit_q;
  logic [COL_W-1:0] col_q;
  logic [BEAT_IDX_W-1:0] beat_q;
  logic [COL_W-1:0] col_now;
  logic [BEAT_IDX_W-1:0] beat_now;
  logic take;
  logic beat_end;

  assign take = col_valid_i && !link_ctrl_i.flush && (in_flit_q || col_first_i);
  assign col_now = col_first_i ? '0 : col_q;
  assign beat_now = col_first_i ? '0 : beat_q;
  assign beat_end = take && (col_now == last_col_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flit_q <= 1'b0;
      col_q     <= '0;
      beat_q    <= '0;
    end else if (link_ctrl_i.flush) begin
      in_flit_q <= 1'b0;
      col_q     <= '0;
      beat_q    <= '0;
    end else if (take) begin
      in_flit_q <= 1'b1;
      col_q     <= beat_end ? '0 : col_now + 1'b1;
      if (beat_end) begin
        beat_q <= (32'(beat_now) == BEATS_PER_FLIT - 1) ? '0 : beat_now + 1'b1;
      end else begin
        beat_q <= beat_now;
      end
    end
  end

  // Earlier columns of the beat
  logic [MAX_LANES-1:0][LANE_W-1:0] seg_q;
  logic seen_q;
  logic all_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < MAX_LANES; j++) begin
      if (take && (seg_col_q[j] == col_now)) begin
        seg_q[j] <= col_words_i[seg_lane_q[j]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      all_q  <= 1'b0;
    end else if (take) begin
      seen_q <= beat_end ? 1'b0 : ((seen_q && (col_now != '0)) || col_train_seen_i);
      all_q  <= !beat_end && (all_q || (col_now == '0)) && col_train_all_i;
    end
  end

  // Beat out
  always_comb begin
    beat_o.first = beat_end && (beat_now == '0);
    beat_o.last  = beat_end && (32'(beat_now) == BEATS_PER_FLIT - 1);
    for (int j = 0; j < MAX_LANES; j++) begin
      if (seg_col_q[j] == last_col_q) begin
        beat_o.data[LANE_W*j+:LANE_W] = col_words_i[seg_lane_q[j]];
      end else begin
        beat_o.data[LANE_W*j+:LANE_W] = seg_q[j];
      end
    end
  end

  assign beat_valid_o = beat_end;
  assign beat_train_seen_o = beat_end && (col_train_seen_i || (seen_q && (col_now != '0)));
  assign beat_train_all_o = beat_end && col_train_all_i && (all_q || (col_now == '0));

  logic unused_ctrl;
  assign unused_ctrl = ^{
    link_ctrl_i.active,
    link_ctrl_i.resume,
    link_ctrl_i.resume_seq,
    link_ctrl_i.partner_fresh,
    link_ctrl_i.tx_lane_map
  };

  // Checks
  `CLL_ASSERT(width_in_range_a, (1 << link_ctrl_i.width_log2) <= MAX_LANES, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(first_mid_flit_a,
                    col_valid_i && col_first_i && in_flit_q && ((col_q != '0) || (beat_q != '0)),
                    clk_i, rst_ni)
  `CLL_ASSERT(first_with_last_only_at_one_beat_a,
              !(beat_o.first && beat_o.last) || (BEATS_PER_FLIT == 1), clk_i, rst_ni)
  `CLL_ASSERT(train_all_is_seen_a, !beat_train_all_o || beat_train_seen_o, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(beat_valid_known_a, beat_valid_o, clk_i, rst_ni)

endmodule
