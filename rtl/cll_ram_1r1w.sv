// Two-port RAM wrapper, one write and one read a cycle, read data one cycle later

`include "cll_assert.svh"

module cll_ram_1r1w #(
    parameter int unsigned WIDTH  = 64,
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

  // Synthesis builds arrays of MACRO_MIN_BITS and more from PDK macros. The flow
  // would still take a 4,096-bit array in flops, but we put it in macros too,
  // because the unpacker's channel banks at MAX_LANES 8 are exactly that size
  // and 64 of them in flops kept ABC from finishing.
`ifdef CLL_RAM_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH) >= MACRO_MIN_BITS;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // Kept at module level so testbenches can look into the flop array. A macro build
  // leaves them unused and synthesis drops them.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;
  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL

  if (UseMacro) begin : g_macro
`ifdef CLL_RAM_MACROS
    cll_ram_macro_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_macro (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flops
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // The macro gives undefined data when one row is read and written together
  `CLL_ASSERT_NEVER(read_write_collision_a, we_i && re_i && (waddr_i == raddr_i), clk_i, rst_ni)
  `CLL_ASSERT(waddr_in_range_a, !we_i || (32'(waddr_i) < DEPTH), clk_i, rst_ni)
  `CLL_ASSERT(raddr_in_range_a, !re_i || (32'(raddr_i) < DEPTH), clk_i, rst_ni)

endmodule
