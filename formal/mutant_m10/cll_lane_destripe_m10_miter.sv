// De-striper against its mutant m10 copy, same inputs, equal outputs

module cll_lane_destripe_m10_miter
  import cll_pkg::*;
(
    input logic clk_i,
    input logic reset_request_ni,

    input logic                                   flush_i,
    input logic [WIDTH_LOG_W-1:0]                 width_log2_i,
    input logic [  MAX_LANES-1:0][LANE_IDX_W-1:0] rx_lane_map_i,
    input logic                                   col_valid_i,
    input logic                                   col_first_i,
    input logic                                   col_train_seen_i,
    input logic                                   col_train_all_i,
    input logic [  MAX_LANES-1:0]                 col_bit_i
);

  // Reset held over the first two cycles, then free
  logic [1:0] reset_cycles_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_cycles_q != 2'd2) begin
      reset_cycles_q <= reset_cycles_q + 1'b1;
    end
  end

  assign rst_n = (reset_cycles_q == 2'd2) && reset_request_ni;

  // The aligner's column stream. After reset and after a flush the first
  // column it delivers is a first column, and from there every flit's first
  // column is marked and no other. A column of training words only is also
  // a column with a training word. Width and lane map were set at least a
  // cycle before a column and hold while the stream is open. The link checks
  // the same rules with cll_link_mutant_rules.
  localparam int unsigned POS_W = $clog2(SEGMENTS);

  logic stream_open_q;
  logic [POS_W-1:0] position_q;
  logic [POS_W-1:0] flit_cols;
  logic [WIDTH_LOG_W-1:0] width_q;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] map_q;

  assign flit_cols = POS_W'((SEGMENTS >> width_log2_i) - 1);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stream_open_q <= 1'b0;
      position_q    <= '0;
    end else if (flush_i) begin
      stream_open_q <= 1'b0;
      position_q    <= '0;
    end else if (col_valid_i && (stream_open_q || col_first_i)) begin
      stream_open_q <= 1'b1;
      position_q    <= (col_first_i ? '0 : position_q) == flit_cols ? '0 :
          (col_first_i ? '0 : position_q) + 1'b1;
    end
  end

  logic out_of_reset_q;
  logic maps_held;

  always_ff @(posedge clk_i) begin
    width_q <= width_log2_i;
    map_q   <= rx_lane_map_i;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign maps_held = out_of_reset_q && (width_log2_i == width_q) && (rx_lane_map_i == map_q);

  always_comb begin
    width_range_a : assume ((1 << width_log2_i) <= MAX_LANES);
    first_only_with_valid_a : assume (!col_first_i || col_valid_i);
    all_only_with_seen_a : assume (!col_train_all_i || (col_train_seen_i && col_valid_i));
    if (rst_n && col_valid_i) begin
      if (stream_open_q) begin
        first_at_flit_start_a : assume (col_first_i == (position_q == '0));
      end else if (!flush_i) begin
        stream_opens_with_first_a : assume (col_first_i);
      end
    end
    if (rst_n && (stream_open_q || col_valid_i)) begin
      maps_held_a : assume (maps_held);
    end
  end

  // Lane words carry one free bit. The de-striper only moves data and never
  // steers on it, so the other bits would add state and nothing else.
  cll_link_ctrl_t link_ctrl;
  logic [MAX_LANES-1:0][LANE_W-1:0] col_words;

  always_comb begin
    link_ctrl = '0;
    link_ctrl.flush = flush_i;
    link_ctrl.width_log2 = width_log2_i;
    link_ctrl.rx_lane_map = rx_lane_map_i;
    for (int l = 0; l < MAX_LANES; l++) begin
      col_words[l] = LANE_W'(col_bit_i[l]);
    end
  end

  // The two copies
  logic valid_gold;
  logic valid_mutant;
  cll_beat_t beat_gold;
  cll_beat_t beat_mutant;
  logic seen_gold;
  logic seen_mutant;
  logic all_gold;
  logic all_mutant;

  cll_lane_destripe u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .link_ctrl_i      (link_ctrl),
      .col_valid_i      (col_valid_i),
      .col_first_i      (col_first_i),
      .col_train_seen_i (col_train_seen_i),
      .col_train_all_i  (col_train_all_i),
      .col_words_i      (col_words),
      .beat_valid_o     (valid_gold),
      .beat_o           (beat_gold),
      .beat_train_seen_o(seen_gold),
      .beat_train_all_o (all_gold)
  );

  cll_lane_destripe_m10 u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .link_ctrl_i      (link_ctrl),
      .col_valid_i      (col_valid_i),
      .col_first_i      (col_first_i),
      .col_train_seen_i (col_train_seen_i),
      .col_train_all_i  (col_train_all_i),
      .col_words_i      (col_words),
      .beat_valid_o     (valid_mutant),
      .beat_o           (beat_mutant),
      .beat_train_seen_o(seen_mutant),
      .beat_train_all_o (all_mutant)
  );

  // Equal outputs in every cycle out of reset, the beat where it is valid
  always_comb begin
    if (rst_n) begin
      valid_equal_a : assert (valid_gold == valid_mutant);
      if (valid_gold) begin
        beat_equal_a : assert (beat_gold == beat_mutant);
        seen_equal_a : assert (seen_gold == seen_mutant);
        all_equal_a : assert (all_gold == all_mutant);
      end
    end
  end

  // The proof is not vacuous: the copies' in_flit_q differ after a flush and
  // a beat leaves later
  logic differed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (u_gold.in_flit_q != u_mutant.in_flit_q) begin
      differed_q <= 1'b1;
    end
  end

  always_comb begin
    differ_c : cover (u_gold.in_flit_q != u_mutant.in_flit_q);
    beat_after_c : cover (differed_q && valid_gold);
  end

endmodule
