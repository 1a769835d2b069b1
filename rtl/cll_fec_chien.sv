// Parallel Chien search over the 64 symbol positions of one codeword

`include "cll_assert.svh"

module cll_fec_chien
  import cll_pkg::*;
  import cll_gf_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic [           2:0][7:0] sigma_i,
    input  gf_t                        det_i,
    input  gf_t                        a_inv_i,
    input  logic                       two_i,
    output logic [RS_SYMBOLS-1:0]      hits_o,
    output gf_t                        forney_q_o
);

  localparam int unsigned SIGMA_BITS = 24;

  typedef logic [RS_SYMBOLS-1:0][7:0][SIGMA_BITS-1:0] chien_table_t;

  // Symbol j sits at x^(63-j), so its locator root is a^(j-63). Row k of entry
  // j selects the sigma bits {s2, s1, s0} whose XOR is bit k of sigma(a^(j-63)).
  function automatic chien_table_t chien_table();
    chien_table_t table_q;
    logic [7:0][SIGMA_BITS-1:0] entry;
    gf_t root;
    gf_t root_square;
    gf_t column;
    gf_t column_square;
    root = gf_alpha(-63);
    for (int j = 0; j < int'(RS_SYMBOLS); j++) begin
      entry = '0;
      root_square = gf_mul_serial(root, root);
      for (int k = 0; k < 8; k++) begin
        entry[k][k] = 1'b1;
      end
      column = root;
      column_square = root_square;
      for (int b = 0; b < 8; b++) begin
        for (int k = 0; k < 8; k++) begin
          entry[k][8+b]  = column[k];
          entry[k][16+b] = column_square[k];
        end
        column = gf_xtime(column);
        column_square = gf_xtime(column_square);
      end
      table_q[j] = entry;
      root = gf_xtime(root);
    end
    return table_q;
  endfunction

  localparam chien_table_t TABLE = chien_table();

  logic [RS_SYMBOLS-1:0] hits;
  logic [RS_SYMBOLS-1:0][7:0] value;
  logic [RS_SYMBOLS-1:0] hits_q;
  gf_t forney_q_q;

  always_comb begin
    for (int j = 0; j < int'(RS_SYMBOLS); j++) begin
      for (int k = 0; k < 8; k++) begin
        value[j][k] = ^(sigma_i & TABLE[j][k]);
      end
      hits[j] = (value[j] == '0);
    end
  end

  // Forney factor D/A, zero for a single error so that its value is S0
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      hits_q     <= hits;
      forney_q_q <= two_i ? gf_mul(det_i, a_inv_i) : '0;
    end
  end

  assign hits_o     = hits_q;
  assign forney_q_o = forney_q_q;

  `CLL_ASSERT_KNOWN(enable_known_a, enable_i, clk_i, rst_ni)

endmodule
