// Single-port RAM wrapper, one access a cycle, read data one cycle later

`include "cll_assert.svh"

module cll_ram_sp #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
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
    cll_ram_macro_sp #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_macro (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flops
    // The array is not reset, as in the macro; readers never use a row before writing it
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  `CLL_ASSERT(addr_in_range_a, !req_i || (32'(addr_i) < DEPTH), clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(req_known_a, req_i, clk_i, rst_ni)

endmodule
