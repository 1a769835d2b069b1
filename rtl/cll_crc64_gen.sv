// CRC-64 generator. It writes the CRC of bytes 0..231 into bytes 232..239. One
// beat a cycle is folded into the register by an XOR matrix built at
// elaboration, and the last beat leaves with the CRC in place one cycle later.
// The matrix weights are scaled so that the register of a whole flit, with
// bytes 232 and up read as zero, is already the CRC register of bytes 0..231.

`include "cll_assert.svh"

module cll_crc64_gen
  import cll_pkg::*;
  import cll_gf_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      flush_i,
    input  logic      beat_valid_i,
    input  cll_beat_t beat_i,
    output logic      beat_valid_o,
    output cll_beat_t beat_o
);

  localparam int unsigned CRC_OFFSET = CRC_BYTE - (BEATS_PER_FLIT - 1) * BEAT_BYTES;
  localparam logic [63:0] FIRST_STATE = crc_first_state(CRC_GEN_TAIL);
  localparam logic [BEAT_BITS-1:0] COVER_MASK = last_beat_mask(CRC_BYTE);

  logic [CRC_W-1:0] state_q;
  logic [CRC_W-1:0] state_d;
  logic [CRC_W-1:0] state_in;
  logic [BEAT_BITS-1:0] data_in;
  logic [CRC_W-1:0] crc;
  cll_beat_t beat_d;
  logic beat_valid_q;
  cll_beat_t beat_q;

  // Register update
  always_comb begin
    state_in = beat_i.first ? '0 : state_q;
    data_in  = beat_i.last ? (beat_i.data & COVER_MASK) : beat_i.data;
    for (int k = 0; k < int'(CRC_W); k++) begin
      state_d[k] = ^({data_in, state_in} & CRC_GEN_MATRIX[k]) ^ (beat_i.first & FIRST_STATE[k]);
    end
  end

  // CRC insertion, big-endian
  always_comb begin
    crc    = state_d ^ CRC_XOROUT;
    beat_d = beat_i;
    if (beat_i.last) begin
      for (int i = 0; i < 8; i++) begin
        beat_d.data[8*(CRC_OFFSET+i)+:8] = crc[8*(7-i)+:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (beat_valid_i && !flush_i) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      beat_valid_q <= beat_valid_i && !flush_i;
      if (beat_valid_i) begin
        beat_q <= beat_d;
      end
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o       = beat_q;

  // Beat framing
  logic [BEAT_IDX_W-1:0] beat_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
    end else if (flush_i) begin
      beat_index_q <= '0;
    end else if (beat_valid_i) begin
      beat_index_q <= beat_i.last ? '0 : beat_index_q + 1'b1;
    end
  end

  `CLL_ASSERT(first_matches_index_a,
              !beat_valid_i || flush_i || (beat_i.first == (beat_index_q == '0)), clk_i, rst_ni)
  `CLL_ASSERT(
      last_matches_index_a,
      !beat_valid_i || flush_i || (beat_i.last == (32'(beat_index_q) == BEATS_PER_FLIT - 1)),
      clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(valid_known_a, beat_valid_i, clk_i, rst_ni)

endmodule
