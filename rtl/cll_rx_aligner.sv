// Receive aligner. Each physical lane locks after LOCK_WORDS good training
// words with consecutive indices. Once every lane in lanes_i is locked, lanes
// whose oldest held word has the lower index drop it until all lanes agree, and
// from then on a column leaves when every lane in lanes_i has a word. The start
// marker, taken only while take_marker_i is set, ends training and the columns
// after it are flit columns.

`include "cll_assert.svh"

module cll_rx_aligner
  import cll_pkg::*;
#(
    parameter int unsigned LOCK_WORDS = 4,
    // Room beyond the largest skew for words that reach the core a cycle
    // apart through separate lane FIFOs
    parameter int unsigned SKEW_SLACK = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input cll_link_ctrl_t                 link_ctrl_i,
    input logic                           restart_i,
    input logic           [MAX_LANES-1:0] lanes_i,
    input logic                           take_marker_i,

    // Lane words from the receive lane adapter
    input logic [MAX_LANES-1:0]             word_valid_i,
    input logic [MAX_LANES-1:0][LANE_W-1:0] word_i,

    // Training status
    output logic         [MAX_LANES-1:0] lane_locked_o,
    output logic                         deskewed_o,
    output logic                         ts_col_o,
    output logic         [MAX_LANES-1:0] ts_valid_o,
    output cll_ts_word_t [MAX_LANES-1:0] ts_o,

    // Flit columns
    output logic                             col_valid_o,
    output logic                             col_first_o,
    output logic                             col_train_seen_o,
    output logic                             col_train_all_o,
    output logic [MAX_LANES-1:0][LANE_W-1:0] col_words_o
);

  localparam int unsigned DEPTH = MAX_SKEW_WORDS + SKEW_SLACK;
  localparam int unsigned LOCK_W = $clog2(LOCK_WORDS + 1);

  logic clear;
  assign clear = restart_i || link_ctrl_i.flush;

  // Training word decode of the incoming words
  logic [MAX_LANES-1:0] in_ts;
  logic [MAX_LANES-1:0][15:0] in_index;

  // Field positions in a lane word
  localparam int unsigned TYPE_LSB = 64;
  localparam int unsigned INDEX_LSB = 80;
  localparam int unsigned CHECK_LSB = TS_CHECK_BYTES * 8;

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_decode
    logic [31:0] crc;

    cll_ltssm_ts_crc u_crc (
        .data_i(word_i[p][CHECK_LSB-1:0]),
        .crc_o (crc)
    );

    assign in_ts[p] = (word_i[p][63:0] == TS_SYNC) && (word_i[p][CHECK_LSB+:32] == crc);
    assign in_index[p] = word_i[p][INDEX_LSB+:16];
  end

  // Lane lock
  logic [MAX_LANES-1:0] locked_q;
  logic [MAX_LANES-1:0][LOCK_W-1:0] lock_count_q;
  logic [MAX_LANES-1:0][15:0] last_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q     <= '0;
      lock_count_q <= '0;
      last_index_q <= '0;
    end else if (clear) begin
      locked_q     <= '0;
      lock_count_q <= '0;
    end else begin
      for (int p = 0; p < MAX_LANES; p++) begin
        if (word_valid_i[p] && !locked_q[p]) begin
          last_index_q[p] <= in_index[p];
          if (!in_ts[p]) begin
            lock_count_q[p] <= '0;
          end else if ((lock_count_q[p] != '0) && (in_index[p] == last_index_q[p] + 16'd1)) begin
            lock_count_q[p] <= lock_count_q[p] + 1'b1;
            if (32'(lock_count_q[p]) == LOCK_WORDS - 1) begin
              locked_q[p] <= 1'b1;
            end
          end else begin
            lock_count_q[p] <= LOCK_W'(1);
          end
        end
      end
    end
  end

  // Deskew buffers
  logic [MAX_LANES-1:0] buf_full;
  logic [MAX_LANES-1:0] head_valid;
  logic [MAX_LANES-1:0] head_ts;
  logic [MAX_LANES-1:0][LANE_W-1:0] head_word;
  logic [MAX_LANES-1:0] pop;

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_buf
    cll_rx_deskew #(
        .DEPTH(DEPTH)
    ) u_deskew (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .word_valid_i(word_valid_i[p]),
        .word_ts_i   (in_ts[p]),
        .word_i      (word_i[p]),
        .pop_i       (pop[p]),
        .full_o      (buf_full[p]),
        .head_valid_o(head_valid[p]),
        .head_ts_o   (head_ts[p]),
        .head_word_o (head_word[p])
    );
  end

  // Alignment
  logic deskewed_q;
  logic deskewing;
  logic all_heads;
  logic all_heads_ts;
  logic [MAX_LANES-1:0] behind;
  logic align_done;
  logic col;
  logic overrun;

  assign deskewing = !deskewed_q && (lanes_i != '0) && ((lanes_i & ~locked_q) == '0);
  assign all_heads = (lanes_i != '0) && ((lanes_i & ~head_valid) == '0);
  assign all_heads_ts = all_heads && ((lanes_i & ~head_ts) == '0);

  // Only the low index byte is compared, which is plenty for a skew of 16 words
  always_comb begin
    for (int p = 0; p < MAX_LANES; p++) begin
      behind[p] = 1'b0;
      for (int q = 0; q < MAX_LANES; q++) begin
        logic [7:0] ahead;
        ahead = head_word[q][INDEX_LSB+:8] - head_word[p][INDEX_LSB+:8];
        if (lanes_i[q] && (ahead != '0) && !ahead[7]) begin
          behind[p] = 1'b1;
        end
      end
    end
  end

  // While aligning, a full buffer drops its oldest word rather than the new
  // one, so the words it keeps stay consecutive
  logic [MAX_LANES-1:0] make_room;
  assign make_room = buf_full & word_valid_i;

  assign align_done = deskewing && all_heads_ts && ((lanes_i & (behind | make_room)) == '0);
  assign col = deskewed_q && all_heads;

  always_comb begin
    for (int p = 0; p < MAX_LANES; p++) begin
      if (!lanes_i[p] || (!deskewing && !deskewed_q)) begin
        pop[p] = head_valid[p];
      end else if (deskewed_q) begin
        pop[p] = col;
      end else begin
        pop[p] = (head_valid[p] && !head_ts[p]) || make_room[p] || (all_heads_ts && behind[p]);
      end
    end
  end

  // A lane in use that fills up while aligned has lost its partner lanes
  always_comb begin
    overrun = 1'b0;
    for (int p = 0; p < MAX_LANES; p++) begin
      if (lanes_i[p] && deskewed_q && buf_full[p] && word_valid_i[p] && !pop[p]) begin
        overrun = 1'b1;
      end
    end
  end

  // Start marker and flit framing
  logic flit_mode_q;
  logic start_seen_q;
  logic [1:0] start_left_q;
  logic [2:0] col_count_q;
  logic [2:0] col_mask;
  logic start_col;
  logic [1:0] ref_index;

  assign col_mask = 3'((SEGMENTS >> link_ctrl_i.width_log2) - 1);

  always_comb begin
    start_col = col;
    ref_index = '0;
    for (int p = MAX_LANES - 1; p >= 0; p--) begin
      if (lanes_i[p]) begin
        ref_index = head_word[p][INDEX_LSB+:2];
        if (!head_ts[p] || (head_word[p][TYPE_LSB+:8] != TS_START)) begin
          start_col = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deskewed_q   <= 1'b0;
      flit_mode_q  <= 1'b0;
      start_seen_q <= 1'b0;
      start_left_q <= '0;
      col_count_q  <= '0;
    end else if (clear || overrun) begin
      deskewed_q   <= 1'b0;
      flit_mode_q  <= 1'b0;
      start_seen_q <= 1'b0;
      start_left_q <= '0;
      col_count_q  <= '0;
    end else begin
      if (align_done) begin
        deskewed_q <= 1'b1;
      end
      if (col && !flit_mode_q && take_marker_i) begin
        // The marker is four columns from an index that is a multiple of four,
        // so any one of them tells where the first flit starts
        if (!start_seen_q && start_col) begin
          start_seen_q <= 1'b1;
          start_left_q <= 2'd3 - ref_index;
          flit_mode_q  <= (ref_index == 2'd3);
        end else if (start_seen_q) begin
          start_left_q <= start_left_q - 1'b1;
          flit_mode_q  <= (start_left_q == 2'd1);
        end
      end
      if (col && flit_mode_q) begin
        col_count_q <= (col_count_q + 1'b1) & col_mask;
      end
    end
  end

  // Output register
  logic ts_col_q;
  logic [MAX_LANES-1:0] ts_valid_q;
  logic col_valid_q;
  logic col_first_q;
  logic col_train_seen_q;
  logic col_train_all_q;
  logic [MAX_LANES-1:0][LANE_W-1:0] col_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_col_q         <= 1'b0;
      ts_valid_q       <= '0;
      col_valid_q      <= 1'b0;
      col_first_q      <= 1'b0;
      col_train_seen_q <= 1'b0;
      col_train_all_q  <= 1'b0;
    end else begin
      ts_col_q         <= col && !flit_mode_q && !clear;
      ts_valid_q       <= {MAX_LANES{col && !flit_mode_q && !clear}} & lanes_i & head_ts;
      col_valid_q      <= col && flit_mode_q && !clear;
      col_first_q      <= col && flit_mode_q && !clear && (col_count_q == '0);
      col_train_seen_q <= col && flit_mode_q && !clear && ((lanes_i & head_ts) != '0);
      col_train_all_q  <= col && flit_mode_q && !clear && ((lanes_i & ~head_ts) == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (col) begin
      col_words_q <= head_word;
    end
  end

  assign lane_locked_o = locked_q;
  assign deskewed_o = deskewed_q;
  assign ts_col_o = ts_col_q;
  assign ts_valid_o = ts_valid_q;
  assign col_valid_o = col_valid_q;
  assign col_first_o = col_first_q;
  assign col_train_seen_o = col_train_seen_q;
  assign col_train_all_o = col_train_all_q;
  assign col_words_o = col_words_q;

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_ts
    assign ts_o[p] = cll_ts_word_t'(col_words_q[p]);
  end

  logic unused_ctrl;
  assign unused_ctrl = ^{
    link_ctrl_i.active,
    link_ctrl_i.resume,
    link_ctrl_i.resume_seq,
    link_ctrl_i.partner_fresh,
    link_ctrl_i.tx_lane_map,
    link_ctrl_i.rx_lane_map
  };

  // Checks
  `CLL_ASSERT_INIT(lock_words_a, LOCK_WORDS >= 2)
  `CLL_ASSERT_NEVER(pop_without_head_a, |(pop & ~head_valid), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(flit_before_deskew_a, flit_mode_q && !deskewed_q, clk_i, rst_ni)
  `CLL_ASSERT(marker_taken_when_allowed_a, $rose(start_seen_q) |-> $past(take_marker_i), clk_i,
              rst_ni)
  `CLL_ASSERT(first_only_with_valid_a, !col_first_o || col_valid_o, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(ts_in_flit_mode_a, (ts_valid_o != '0) && col_valid_o, clk_i, rst_ni)
  `CLL_ASSERT(ts_only_in_column_a, (ts_valid_o == '0) || ts_col_o, clk_i, rst_ni)
  `CLL_ASSERT(train_all_is_seen_a, !col_train_all_o || (col_train_seen_o && col_valid_o), clk_i,
              rst_ni)
  `CLL_ASSERT_KNOWN(col_valid_known_a, col_valid_o, clk_i, rst_ni)

endmodule
