// Syndromes S0..S3 of the four codewords, folded in one beat a cycle

`include "cll_assert.svh"

module cll_fec_syndrome
  import cll_pkg::*;
  import cll_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic beat_valid_i,
    input cll_beat_t beat_i,
    output logic done_o,
    output logic [RS_CODEWORDS-1:0][RS_PARITY-1:0][7:0] syndrome_o
);

  localparam int unsigned SYMBOLS = RS_BEAT_SYMBOLS;
  localparam int unsigned SYN_BITS = 8 * RS_PARITY;
  localparam int unsigned IN_BITS = 8 * SYMBOLS + SYN_BITS;

  typedef logic [SYN_BITS-1:0][IN_BITS-1:0] syn_matrix_t;

  // Horner over beats. S_i becomes S_i a^(i*SYMBOLS) plus the beat's symbols,
  // symbol l weighted a^(i*(SYMBOLS-1-l)). Input bits 31:0 are S0..S3.
  function automatic logic [IN_BITS-1:0] syn_row(int unsigned index, logic [2:0] k);
    logic [IN_BITS-1:0] row;
    gf_t step;
    gf_t weight;
    gf_t column;
    row    = '0;
    step   = gf_alpha(int'(index));
    weight = 8'h01;
    for (int l = int'(SYMBOLS) - 1; l >= 0; l--) begin
      column = weight;
      for (int b = 0; b < 8; b++) begin
        row[SYN_BITS+8*unsigned'(l)+unsigned'(b)] = column[k];
        column = gf_xtime(column);
      end
      weight = gf_mul_serial(weight, step);
    end
    column = weight;
    for (int b = 0; b < 8; b++) begin
      row[8*index+unsigned'(b)] = column[k];
      column = gf_xtime(column);
    end
    return row;
  endfunction

  function automatic syn_matrix_t syn_matrix();
    syn_matrix_t rows;
    for (int i = 0; i < int'(RS_PARITY); i++) begin
      for (int k = 0; k < 8; k++) begin
        rows[8*i+k] = syn_row(unsigned'(i), 3'(k));
      end
    end
    return rows;
  endfunction

  localparam syn_matrix_t MATRIX = syn_matrix();

  logic [RS_CODEWORDS-1:0][SYN_BITS-1:0] syn_q;
  logic [RS_CODEWORDS-1:0][SYN_BITS-1:0] syn_d;
  logic [RS_CODEWORDS-1:0][SYN_BITS-1:0] syn_in;
  logic [RS_CODEWORDS-1:0][SYMBOLS-1:0][7:0] symbols;
  logic done_q;

  always_comb begin
    for (int c = 0; c < int'(RS_CODEWORDS); c++) begin
      for (int l = 0; l < int'(SYMBOLS); l++) begin
        symbols[c][l] = beat_i.data[8*(RS_CODEWORDS*l+c)+:8];
      end
      syn_in[c] = beat_i.first ? '0 : syn_q[c];
      for (int k = 0; k < int'(SYN_BITS); k++) begin
        syn_d[c][k] = ^({symbols[c], syn_in[c]} & MATRIX[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_q  <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= beat_valid_i && beat_i.last && !flush_i;
      if (beat_valid_i && !flush_i) begin
        syn_q <= syn_d;
      end
    end
  end

  assign done_o     = done_q;
  assign syndrome_o = syn_q;

  `CLL_ASSERT_KNOWN(valid_known_a, beat_valid_i, clk_i, rst_ni)

endmodule
