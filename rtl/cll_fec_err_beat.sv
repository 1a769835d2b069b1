// Error pattern of one beat, from a flit's fix

`include "cll_assert.svh"

module cll_fec_err_beat
  import cll_pkg::*;
  import cll_gf_pkg::*;
(
    input  cll_fec_flit_fix_t                  fix_i,
    input  logic              [BEAT_IDX_W-1:0] beat_index_i,
    output logic              [ BEAT_BITS-1:0] error_o
);

  localparam int unsigned SYMBOLS = RS_BEAT_SYMBOLS;

  logic [RS_CODEWORDS-1:0][RS_SYMBOLS-1:0] low_hits;
  logic [RS_CODEWORDS-1:0][RS_SYMBOLS-1:0] high_hits;
  logic [RS_CODEWORDS-1:0][SYMBOLS-1:0] low_in_beat;
  logic [RS_CODEWORDS-1:0][SYMBOLS-1:0] high_in_beat;

  // Beat b holds symbols b*SYMBOLS .. b*SYMBOLS+SYMBOLS-1 of every codeword
  always_comb begin
    for (int c = 0; c < int'(RS_CODEWORDS); c++) begin
      for (int j = 0; j < int'(RS_SYMBOLS); j++) begin
        low_hits[c][j]  = (fix_i[c].pos_low == RS_POS_W'(j));
        high_hits[c][j] = (fix_i[c].pos_high == RS_POS_W'(j));
      end
      if (BEATS_PER_FLIT > 1) begin
        low_in_beat[c]  = low_hits[c][beat_index_i*SYMBOLS+:SYMBOLS];
        high_in_beat[c] = high_hits[c][beat_index_i*SYMBOLS+:SYMBOLS];
      end else begin
        low_in_beat[c]  = low_hits[c][SYMBOLS-1:0];
        high_in_beat[c] = high_hits[c][SYMBOLS-1:0];
      end
      for (int l = 0; l < int'(SYMBOLS); l++) begin
        error_o[8*(RS_CODEWORDS*l+c)+:8] = ({8{low_in_beat[c][l]}} & fix_i[c].val_low) |
            ({8{high_in_beat[c][l]}} & fix_i[c].val_high);
      end
    end
  end

  `CLL_ASSERT_INIT(whole_symbol_rows_a,
                   BEAT_BYTES % RS_CODEWORDS == 0 && SYMBOLS * BEATS_PER_FLIT == RS_SYMBOLS)

endmodule
