// Rows and columns of one fakeram7 macro type behind a single-port interface.
// Only the row that holds the address is enabled. The read mux follows the row
// of the last read, so the output holds between reads like the flop model does.

`include "cll_assert.svh"

module cll_ram_macro_sp_tiles #(
    parameter int unsigned KIND   = 0,
    parameter int unsigned WIDTH  = 256,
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

  localparam int unsigned MACRO_W = (KIND == 0 || KIND == 1) ? 256 : (KIND == 2) ? 64 : 32;
  localparam int unsigned MACRO_D = (KIND == 1) ? 64 : (KIND == 2) ? 128 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_D);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_W;

  // Address split
  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [       ROW_W-1:0] row;

  if (ADDR_W > MACRO_ADDR_W) begin : g_rows
    assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
    assign row = ROW_W'(addr_i >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign row = '0;
  end

  // Tiles
  logic [PAD_W-1:0] wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0] row_rdata;

  assign wdata_pad = PAD_W'(wdata_i);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic enable;

    assign enable = req_i && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == 0) begin : g_256x256
        fakeram7_256x256 u_ram (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == 1) begin : g_64x256
        fakeram7_64x256 u_ram (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == 2) begin : g_128x64
        fakeram7_128x64 u_ram (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_ram (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  // Read row select, not reset because the read data means nothing before a read
  logic [ROW_W-1:0] read_row_q;

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      read_row_q <= row;
    end
  end

  // Padding columns above WIDTH are written with zero and never read
  // verilator lint_off UNUSEDSIGNAL
  logic [PAD_W-1:0] read_word;
  // verilator lint_on UNUSEDSIGNAL

  assign read_word = row_rdata[read_row_q];
  assign rdata_o   = read_word[WIDTH-1:0];

  `CLL_ASSERT_INIT(kind_known_a, KIND < 4)
  `CLL_ASSERT_INIT(depth_pow2_a, (DEPTH & (DEPTH - 1)) == 0)
  `CLL_ASSERT(one_row_enabled_a, !req_i || (32'(row) < ROWS), clk_i, rst_ni)

endmodule
