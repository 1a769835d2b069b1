// Error positions and values of one codeword, three pipeline stages. The
// Chien hits give the lowest and highest root, and the codeword is correctable
// only when the root count matches the locator degree (two roots for a
// nonzero determinant, one otherwise). The value at locator X is
// S0 + (S1 + S0 X) D/A, which reduces to S0 for a single error.

`include "cll_assert.svh"

module cll_fec_forney
  import cll_pkg::*;
  import cll_gf_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic         [           2:0] enable_i,
    input  logic         [RS_SYMBOLS-1:0] hits_i,
    input  gf_t                           forney_q_i,
    input  gf_t                           s0_i,
    input  gf_t                           s1_i,
    input  logic                          two_i,
    input  logic                          single_ok_i,
    input  logic                          zero_i,
    output cll_fec_fix_t                  fix_o,
    output logic                          uncorrectable_o,
    output logic         [           1:0] count_o
);

  localparam int unsigned LEVELS = $clog2(RS_SYMBOLS);

  // Locator a^(63-j) of symbol j, row k holds bit k over the positions
  function automatic logic [7:0][RS_SYMBOLS-1:0] locator_rows();
    logic [7:0][RS_SYMBOLS-1:0] rows;
    gf_t locator;
    gf_t step;
    step    = gf_alpha(-1);
    locator = gf_alpha(int'(RS_SYMBOLS) - 1);
    for (int j = 0; j < int'(RS_SYMBOLS); j++) begin
      for (int k = 0; k < 8; k++) begin
        rows[k][j] = locator[k];
      end
      locator = gf_mul_serial(locator, step);
    end
    return rows;
  endfunction

  localparam logic [7:0][RS_SYMBOLS-1:0] LOCATOR_ROWS = locator_rows();

  // Row b holds bit b of every position number
  function automatic logic [RS_POS_W-1:0][RS_SYMBOLS-1:0] index_rows();
    logic [RS_POS_W-1:0][RS_SYMBOLS-1:0] rows;
    for (int j = 0; j < int'(RS_SYMBOLS); j++) begin
      for (int b = 0; b < int'(RS_POS_W); b++) begin
        rows[b][j] = 1'((j >> b) & 1);
      end
    end
    return rows;
  endfunction

  localparam logic [RS_POS_W-1:0][RS_SYMBOLS-1:0] INDEX_ROWS = index_rows();

  // Kogge-Stone prefix OR, bit j is set when any bit below j is set
  function automatic logic [RS_SYMBOLS-1:0] any_below(logic [RS_SYMBOLS-1:0] bits);
    logic [RS_SYMBOLS-1:0] level;
    level = bits << 1;
    for (int stage = 0; stage < int'(LEVELS); stage++) begin
      level = level | (level << (1 << stage));
    end
    return level;
  endfunction

  function automatic logic [RS_POS_W-1:0] encode(logic [RS_SYMBOLS-1:0] one_hot);
    logic [RS_POS_W-1:0] index;
    for (int b = 0; b < int'(RS_POS_W); b++) begin
      index[b] = |(one_hot & INDEX_ROWS[b]);
    end
    return index;
  endfunction

  // Lowest and highest root, root count
  logic [RS_SYMBOLS-1:0] reversed;
  logic [RS_SYMBOLS-1:0] lowest;
  logic [RS_SYMBOLS-1:0] highest;
  logic [RS_SYMBOLS-1:0] others;
  gf_t locator_low;

  always_comb begin
    for (int j = 0; j < int'(RS_SYMBOLS); j++) begin
      reversed[j] = hits_i[RS_SYMBOLS-1-j];
    end
    lowest  = hits_i & ~any_below(hits_i);
    highest = {<<{reversed& ~any_below(reversed)}};
    others  = hits_i & ~lowest & ~highest;
    for (int k = 0; k < 8; k++) begin
      locator_low[k] = |(lowest & LOCATOR_ROWS[k]);
    end
  end

  logic [RS_POS_W-1:0] pos_low_q;
  logic [RS_POS_W-1:0] pos_high_q;
  gf_t locator_low_q;
  logic one_root_q;
  logic two_roots_q;
  gf_t forney_q_q;
  gf_t s0_q;
  gf_t s1_q;
  logic two_q;
  logic single_ok_q;
  logic zero_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[0]) begin
      pos_low_q     <= encode(lowest);
      pos_high_q    <= encode(highest);
      locator_low_q <= locator_low;
      one_root_q    <= (hits_i != '0) && (lowest == highest);
      two_roots_q   <= (lowest != highest) && (others == '0);
      forney_q_q    <= forney_q_i;
      s0_q          <= s0_i;
      s1_q          <= s1_i;
      two_q         <= two_i;
      single_ok_q   <= single_ok_i;
      zero_q        <= zero_i;
    end
  end

  // S1 + S0 X of the lowest root
  logic [RS_POS_W-1:0] pos_low2_q;
  logic [RS_POS_W-1:0] pos_high2_q;
  gf_t partial_q;
  logic one_root2_q;
  logic two_roots2_q;
  gf_t forney_q2_q;
  gf_t s0_2_q;
  logic two2_q;
  logic single_ok2_q;
  logic zero2_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[1]) begin
      pos_low2_q   <= pos_low_q;
      pos_high2_q  <= pos_high_q;
      partial_q    <= s1_q ^ gf_mul(s0_q, locator_low_q);
      one_root2_q  <= one_root_q;
      two_roots2_q <= two_roots_q;
      forney_q2_q  <= forney_q_q;
      s0_2_q       <= s0_q;
      two2_q       <= two_q;
      single_ok2_q <= single_ok_q;
      zero2_q      <= zero_q;
    end
  end

  // Error values and the correctable decision
  gf_t  value_low;
  gf_t  value_high;
  logic correctable;

  assign value_low = s0_2_q ^ gf_mul(partial_q, forney_q2_q);
  assign value_high = s0_2_q ^ value_low;
  assign correctable = zero2_q ||
      (two2_q && two_roots2_q && value_low != '0 && value_high != '0) ||
      (!two2_q && single_ok2_q && one_root2_q);

  cll_fec_fix_t fix_q;
  logic uncorrectable_q;
  logic [1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[2]) begin
      fix_q.pos_low   <= pos_low2_q;
      fix_q.pos_high  <= pos_high2_q;
      fix_q.val_low   <= (correctable && !zero2_q) ? value_low : '0;
      fix_q.val_high  <= (correctable && !zero2_q && two2_q) ? value_high : '0;
      uncorrectable_q <= !correctable;
      count_q         <= (!correctable || zero2_q) ? 2'd0 : (two2_q ? 2'd2 : 2'd1);
    end
  end

  assign fix_o           = fix_q;
  assign uncorrectable_o = uncorrectable_q;
  assign count_o         = count_q;

  `CLL_ASSERT(single_root_known_a,
              !(enable_i[2] && correctable && !zero2_q && !two2_q) || (pos_low2_q == pos_high2_q),
              clk_i, rst_ni)

endmodule
