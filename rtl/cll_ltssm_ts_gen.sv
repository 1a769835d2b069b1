// Training word of every physical lane for the next column

`include "cll_assert.svh"

module cll_ltssm_ts_gen
  import cll_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH  = DEF_REPLAY_DEPTH,
    parameter int unsigned REORDER_DEPTH = DEF_REORDER_DEPTH
) (
    input  cll_ts_type_e                             ts_type_i,
    input  logic         [         15:0]             index_i,
    input  logic         [          7:0]             rx_lane_mask_i,
    input  logic         [          7:0]             flags_i,
    input  logic         [         15:0]             expected_seq_i,
    input  logic         [          7:0]             width_i,
    input  logic         [MAX_LANES-1:0]             silent_i,
    output logic         [MAX_LANES-1:0][LANE_W-1:0] word_o
);

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_lane
    cll_ts_word_t word;
    logic [TS_CHECK_BYTES*8-1:0] body;
    logic [31:0] check;

    always_comb begin
      word                    = '0;
      word.sync               = TS_SYNC;
      word.ts_type            = ts_type_i;
      word.lane               = 8'(p);
      word.index              = index_i;
      word.rx_lane_mask       = rx_lane_mask_i;
      word.max_lanes          = 8'(MAX_LANES);
      word.num_vc             = 8'(NUM_VC);
      word.replay_depth_log2  = 8'($clog2(REPLAY_DEPTH));
      word.reorder_depth_log2 = 8'($clog2(REORDER_DEPTH));
      word.flags              = flags_i;
      word.expected_seq       = expected_seq_i;
      word.width              = width_i;
    end

    assign body = word[TS_CHECK_BYTES*8-1:0];

    logic unused_check;
    assign unused_check = ^word.check;

    cll_ltssm_ts_crc u_crc (
        .data_i(body),
        .crc_o (check)
    );

    // A silent lane gets a word without the sync pattern, which the lane
    // adapter does not send
    assign word_o[p] = silent_i[p] ? '0 : {check, body};
  end

  `CLL_ASSERT_INIT(word_layout_a, $bits(cll_ts_word_t) == LANE_W)

endmodule
