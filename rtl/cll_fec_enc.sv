// Reed-Solomon encoder for the four interleaved RS(64,60) codewords. Each
// codeword keeps its remainder modulo g(x) as four symbols and folds in the
// beat's symbols through an XOR matrix built at elaboration. The parity
// positions of the last beat are read as zero, so the remainder after the last
// beat is m(x) x^4 mod g(x), written to bytes 240..255 one cycle later.

`include "cll_assert.svh"

module cll_fec_enc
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

  localparam int unsigned SYMBOLS = RS_BEAT_SYMBOLS;
  localparam int unsigned REM_BITS = 8 * RS_PARITY;
  localparam int unsigned IN_BITS = 8 * SYMBOLS + REM_BITS;
  localparam int unsigned PARITY_OFFSET = PARITY_BYTE - (BEATS_PER_FLIT - 1) * BEAT_BYTES;
  localparam logic [BEAT_BITS-1:0] MESSAGE_MASK = last_beat_mask(PARITY_BYTE);

  typedef logic [REM_BITS-1:0][IN_BITS-1:0] enc_matrix_t;

  // Input bits 31:0 are the remainder (x^m at 8m+7:8m, weight x^(m+SYMBOLS)),
  // then beat symbol l with weight x^(SYMBOLS-1-l). The weights are found once
  // and every row picks its bit from them.
  function automatic enc_matrix_t enc_matrix();
    enc_matrix_t rows;
    logic [RS_PARITY+SYMBOLS-1:0][RS_PARITY-1:0][7:0] weight;
    logic [RS_PARITY-1:0][7:0] power;
    logic [RS_PARITY-1:0][7:0] generator;
    logic [IN_BITS-1:0] row;
    gf_t column;
    generator = rs_generator();
    power = '0;
    power[0] = 8'h01;
    for (int p = 0; p < int'(SYMBOLS + RS_PARITY); p++) begin
      if (p < int'(SYMBOLS)) begin
        weight[int'(RS_PARITY+SYMBOLS)-1-p] = power;
      end else begin
        weight[p-int'(SYMBOLS)] = power;
      end
      power = rs_mulx(power, generator);
    end
    for (int k = 0; k < int'(REM_BITS); k++) begin
      for (int input_symbol = 0; input_symbol < int'(RS_PARITY + SYMBOLS); input_symbol++) begin
        column = weight[input_symbol][k/8];
        for (int b = 0; b < 8; b++) begin
          row[8*input_symbol+b] = column[k%8];
          column = gf_xtime(column);
        end
      end
      rows[k] = row;
    end
    return rows;
  endfunction

  localparam enc_matrix_t MATRIX = enc_matrix();

  logic [BEAT_BITS-1:0] data_in;
  logic [RS_CODEWORDS-1:0][REM_BITS-1:0] rem_q;
  logic [RS_CODEWORDS-1:0][REM_BITS-1:0] rem_d;
  logic [RS_CODEWORDS-1:0][SYMBOLS-1:0][7:0] symbols;
  logic [RS_CODEWORDS-1:0][REM_BITS-1:0] rem_in;
  cll_beat_t beat_d;
  logic beat_valid_q;
  cll_beat_t beat_q;

  // Codeword c takes beat bytes c, c+4, c+8 and so on
  always_comb begin
    data_in = beat_i.last ? (beat_i.data & MESSAGE_MASK) : beat_i.data;
    for (int c = 0; c < int'(RS_CODEWORDS); c++) begin
      for (int l = 0; l < int'(SYMBOLS); l++) begin
        symbols[c][l] = data_in[8*(RS_CODEWORDS*l+c)+:8];
      end
      rem_in[c] = beat_i.first ? '0 : rem_q[c];
      for (int k = 0; k < int'(REM_BITS); k++) begin
        rem_d[c][k] = ^({symbols[c], rem_in[c]} & MATRIX[k]);
      end
    end
  end

  // Parity symbol 60+n is the x^(3-n) coefficient, at byte 240+4n+c
  always_comb begin
    beat_d = beat_i;
    if (beat_i.last) begin
      for (int c = 0; c < int'(RS_CODEWORDS); c++) begin
        for (int n = 0; n < int'(RS_PARITY); n++) begin
          beat_d.data[8*(PARITY_OFFSET+RS_CODEWORDS*n+c)+:8] = rem_d[c][8*(RS_PARITY-1-n)+:8];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q <= '0;
    end else if (beat_valid_i && !flush_i) begin
      rem_q <= rem_d;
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
