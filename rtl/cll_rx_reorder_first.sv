// First set bit at or after a start index, wrapping, as a balanced tree

`include "cll_assert.svh"

module cll_rx_reorder_first #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] bits_i,
    input  logic [IDX_W-1:0] start_i,
    output logic             found_o,
    output logic [IDX_W-1:0] index_o,
    output logic [IDX_W-1:0] distance_o
);

  localparam int unsigned LEVELS = IDX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] upper_bits;
  logic [LEAVES-1:0] all_bits;

  // Bits at or after the start
  always_comb begin
    upper_bits = '0;
    all_bits   = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      all_bits[i]   = bits_i[i];
      upper_bits[i] = bits_i[i] && (IDX_W'(i) >= start_i);
    end
  end

  // Two lowest-index trees, one level per generate block
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    logic [NODES-1:0] upper_valid;
    logic [NODES-1:0][IDX_W-1:0] upper_index;
    logic [NODES-1:0] all_valid;
    logic [NODES-1:0][IDX_W-1:0] all_index;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 0) begin : g_leaf
        assign upper_valid[node] = upper_bits[node];
        assign upper_index[node] = IDX_W'(node);
        assign all_valid[node]   = all_bits[node];
        assign all_index[node]   = IDX_W'(node);
      end else begin : g_pair
        assign upper_valid[node] = g_level[level-1].upper_valid[2*node] ||
            g_level[level-1].upper_valid[2*node+1];
        assign upper_index[node] = g_level[level-1].upper_valid[2*node] ?
            g_level[level-1].upper_index[2*node] : g_level[level-1].upper_index[2*node+1];
        assign all_valid[node] = g_level[level-1].all_valid[2*node] ||
            g_level[level-1].all_valid[2*node+1];
        assign all_index[node] = g_level[level-1].all_valid[2*node] ?
            g_level[level-1].all_index[2*node] : g_level[level-1].all_index[2*node+1];
      end
    end
  end

  assign found_o = g_level[LEVELS].all_valid[0];
  assign index_o = g_level[LEVELS].upper_valid[0] ? g_level[LEVELS].upper_index[0] :
      g_level[LEVELS].all_index[0];
  assign distance_o = index_o - start_i;

  `CLL_ASSERT_INIT(width_power_of_two_a, WIDTH == LEAVES)
  `CLL_ASSERT(found_is_set_a, !found_o || bits_i[index_o], clk_i, rst_ni)

endmodule
