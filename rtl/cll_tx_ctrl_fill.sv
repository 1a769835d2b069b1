// Late link control fill. The ack, NAK and credit fields are written into the
// last beat of each flit on its way into the lane adapter, so feedback does not
// wait for the CRC and FEC stages. The beats arrive with those fields at zero,
// the CRC over the rest and the parity computed with the CRC bytes read as
// zero, and we add the parity of the CRC and the contribution of the fields to
// both codes through constant XOR matrices.

`include "cll_assert.svh"

module cll_tx_ctrl_fill
  import cll_pkg::*;
  import cll_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Beat with its CRC, and the same beat with its parity
    input logic      beat_valid_i,
    input cll_beat_t beat_i,
    input logic      parity_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input cll_beat_t parity_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Feedback from the receive side
    input  logic     [SEQ_W-1:0] rx_ack_i,
    input  logic                 nak_valid_i,
    input  cll_nak_t             nak_i,
    output logic                 nak_pop_o,

    input  cll_credit_field_t credit_field_i,
    output logic              credit_field_take_o,

    output logic      beat_valid_o,
    output cll_beat_t beat_o
);

  localparam int unsigned LCW_OFFSET = LCW_BYTE - (BEATS_PER_FLIT - 1) * BEAT_BYTES;
  localparam int unsigned CRC_OFFSET = CRC_BYTE - (BEATS_PER_FLIT - 1) * BEAT_BYTES;
  localparam int unsigned PARITY_OFFSET = PARITY_BYTE - (BEATS_PER_FLIT - 1) * BEAT_BYTES;
  localparam lcw_crc_matrix_t LCW_CRC = lcw_crc_matrix();
  localparam lcw_parity_matrix_t LCW_PARITY = lcw_parity_matrix();
  localparam crc_parity_matrix_t CRC_PARITY = crc_parity_matrix();

  logic [RS_PARITY_BITS-1:0] parity_in;
  assign parity_in = parity_beat_i.data[8*PARITY_OFFSET+:RS_PARITY_BITS];

  logic send_last;
  assign send_last = beat_valid_i && beat_i.last && !flush_i;

  // Feedback fields
  cll_lcw_t feedback;

  always_comb begin
    feedback = '0;
    feedback.ack = rx_ack_i;
    feedback.nak_seq = nak_valid_i ? nak_i.seq : rx_ack_i;
    feedback.nak_gbn = nak_valid_i && nak_i.gbn;
    feedback.credit_vc = credit_field_i.vc;
    feedback.credit = credit_field_i.credit;
  end

  assign nak_pop_o = send_last && nak_valid_i;
  assign credit_field_take_o = send_last;

  // CRC and parity correction
  logic [CRC_W-1:0] crc_in;
  logic [CRC_W-1:0] crc_out;
  logic [RS_PARITY_BITS-1:0] parity_out;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      crc_in[8*(7-i)+:8] = beat_i.data[8*(CRC_OFFSET+i)+:8];
    end
    for (int k = 0; k < int'(CRC_W); k++) begin
      crc_out[k] = crc_in[k] ^ (^(feedback & LCW_CRC[k]));
    end
    for (int p = 0; p < int'(RS_PARITY_BITS); p++) begin
      parity_out[p] = parity_in[p] ^ (^(crc_in & CRC_PARITY[p])) ^ (^(feedback & LCW_PARITY[p]));
    end
  end

  // Filled beat
  always_comb begin
    beat_o = beat_i;
    if (beat_i.last) begin
      beat_o.data[8*LCW_OFFSET+:LCW_BITS] = beat_i.data[8*LCW_OFFSET+:LCW_BITS] | feedback;
      for (int i = 0; i < 8; i++) begin
        beat_o.data[8*(CRC_OFFSET+i)+:8] = crc_out[8*(7-i)+:8];
      end
      beat_o.data[8*PARITY_OFFSET+:RS_PARITY_BITS] = parity_out;
    end
  end

  assign beat_valid_o = beat_valid_i && !flush_i;

  // The upstream stages must leave every field written here at zero
  function automatic cll_lcw_t feedback_mask();
    cll_lcw_t mask;
    mask = '0;
    mask.ack = '1;
    mask.nak_seq = '1;
    mask.nak_gbn = 1'b1;
    mask.credit_vc = '1;
    mask.credit = '1;
    return mask;
  endfunction

  cll_lcw_t lcw_in;
  assign lcw_in = beat_i.data[8*LCW_OFFSET+:LCW_BITS];

  `CLL_ASSERT(parity_aligned_a, parity_valid_i == beat_valid_i, clk_i, rst_ni)
  `CLL_ASSERT(parity_beat_aligned_a, !beat_valid_i || parity_beat_i.last == beat_i.last, clk_i,
              rst_ni)
  `CLL_ASSERT(feedback_fields_clear_a,
              !(beat_valid_i && beat_i.last) || ((lcw_in & feedback_mask()) == '0), clk_i, rst_ni)
  `CLL_ASSERT(
      parity_bytes_clear_a,
      !(beat_valid_i && beat_i.last) || (beat_i.data[8*PARITY_OFFSET+:RS_PARITY_BITS] == '0),
      clk_i, rst_ni)

endmodule
