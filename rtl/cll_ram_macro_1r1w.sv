// One-write one-read RAM built from ASAP7 fakeregfile macros. The word is split
// into full columns of one macro type plus at most one narrower remainder group,
// and the pair is chosen at elaboration for the least footprint including the
// placement halo. Each group tiles the depth itself and muxes its rows on reads.

`include "cll_assert.svh"

module cll_ram_macro_1r1w #(
    parameter int unsigned WIDTH  = 1024,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Macro catalogue, largest first so that ties go to fewer macros
  localparam int unsigned KINDS = 3;

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  // LEF outline grown by a 2 um halo on every side, in units of 0.01 um^2
  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 46474;
      1: return 39552;
      default: return 20966;
    endcase
  endfunction

  function automatic int unsigned group_cost(int unsigned kind, int unsigned bits);
    int unsigned cols;
    int unsigned rows;
    cols = (bits + macro_width(kind) - 1) / macro_width(kind);
    rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    return cols * rows * macro_footprint(kind);
  endfunction

  // Returns main kind * KINDS + remainder kind
  function automatic int unsigned best_split();
    int unsigned best_cost;
    int unsigned best;
    int unsigned main_bits;
    int unsigned cost;
    best_cost = '1;
    best = 0;
    for (int unsigned main = 0; main < KINDS; main++) begin
      main_bits = (WIDTH / macro_width(main)) * macro_width(main);
      for (int unsigned rest = 0; rest < KINDS; rest++) begin
        cost = group_cost(main, main_bits) + group_cost(rest, WIDTH - main_bits);
        if (cost < best_cost) begin
          best_cost = cost;
          best = main * KINDS + rest;
        end
      end
    end
    return best;
  endfunction

  localparam int unsigned SPLIT = best_split();
  localparam int unsigned MAIN_KIND = SPLIT / KINDS;
  localparam int unsigned REST_KIND = SPLIT % KINDS;
  localparam int unsigned MAIN_BITS = (WIDTH / macro_width(MAIN_KIND)) * macro_width(MAIN_KIND);
  localparam int unsigned REST_BITS = WIDTH - MAIN_BITS;

  if (MAIN_BITS > 0) begin : g_main
    cll_ram_macro_1r1w_tiles #(
        .KIND  (MAIN_KIND),
        .WIDTH (MAIN_BITS),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i[MAIN_BITS-1:0]),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o[MAIN_BITS-1:0])
    );
  end

  if (REST_BITS > 0) begin : g_rest
    cll_ram_macro_1r1w_tiles #(
        .KIND  (REST_KIND),
        .WIDTH (REST_BITS),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i[WIDTH-1:MAIN_BITS]),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o[WIDTH-1:MAIN_BITS])
    );
  end

  `CLL_ASSERT_INIT(split_covers_word_a, (MAIN_BITS + REST_BITS) == WIDTH)
  `CLL_ASSERT_KNOWN(re_known_a, re_i, clk_i, rst_ni)

endmodule
