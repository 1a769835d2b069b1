// CRC-64 checker. It folds bytes 0..239 of each flit, CRC bytes included, into
// the register one beat a cycle and presents the residue the cycle after the
// last beat. An intact flit leaves CRC_RESIDUE. With SEEDED at 0 the register
// starts from zero, which gives the CRC's linear part for an error pattern.

`include "cll_assert.svh"

module cll_crc64_chk
  import cll_pkg::*;
  import cll_gf_pkg::*;
#(
    parameter bit SEEDED = 1'b1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  beat_valid_i,
    input  cll_beat_t             beat_i,
    output logic                  done_o,
    output logic      [CRC_W-1:0] residue_o
);

  localparam int unsigned CHECK_BYTES = PARITY_BYTE;
  localparam logic [63:0] FIRST_STATE = SEEDED ? crc_first_state(CRC_CHK_TAIL) : '0;
  localparam logic [BEAT_BITS-1:0] COVER_MASK = last_beat_mask(CHECK_BYTES);

  logic [CRC_W-1:0] state_q;
  logic [CRC_W-1:0] state_d;
  logic [CRC_W-1:0] state_in;
  logic [BEAT_BITS-1:0] data_in;
  logic done_q;

  always_comb begin
    state_in = beat_i.first ? '0 : state_q;
    data_in  = beat_i.last ? (beat_i.data & COVER_MASK) : beat_i.data;
    for (int k = 0; k < int'(CRC_W); k++) begin
      state_d[k] = ^({data_in, state_in} & CRC_CHK_MATRIX[k]) ^ (beat_i.first & FIRST_STATE[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= beat_valid_i && beat_i.last && !flush_i;
      if (beat_valid_i && !flush_i) begin
        state_q <= state_d;
      end
    end
  end

  assign done_o    = done_q;
  assign residue_o = state_q;

  `CLL_ASSERT_KNOWN(valid_known_a, beat_valid_i, clk_i, rst_ni)
  `CLL_ASSERT(first_beat_framed_a,
              !(beat_valid_i && beat_i.last && BEATS_PER_FLIT == 1) || beat_i.first, clk_i, rst_ni)

endmodule
