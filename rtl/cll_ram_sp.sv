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

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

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

  `CLL_ASSERT(addr_in_range_a, !req_i || (32'(addr_i) < DEPTH), clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(req_known_a, req_i, clk_i, rst_ni)

endmodule
