// Rows and columns of one fakeregfile macro type behind a 1R1W interface.
// Writes and reads enable only the row that holds their address. The read mux
// follows the row of the last read, so the output holds between reads.

`include "cll_assert.svh"

module cll_ram_macro_1r1w_tiles #(
    parameter int unsigned KIND   = 0,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 128,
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

  localparam int unsigned MACRO_W = (KIND == 2) ? 46 : 64;
  localparam int unsigned MACRO_D = (KIND == 0) ? 128 : (KIND == 1) ? 64 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_D);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_W;

  // Address split
  logic [MACRO_ADDR_W-1:0] macro_waddr;
  logic [MACRO_ADDR_W-1:0] macro_raddr;
  logic [       ROW_W-1:0] write_row;
  logic [       ROW_W-1:0] read_row;

  if (ADDR_W > MACRO_ADDR_W) begin : g_rows
    assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
    assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
    assign write_row   = ROW_W'(waddr_i >> MACRO_ADDR_W);
    assign read_row    = ROW_W'(raddr_i >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign macro_waddr = MACRO_ADDR_W'(waddr_i);
    assign macro_raddr = MACRO_ADDR_W'(raddr_i);
    assign write_row   = '0;
    assign read_row    = '0;
  end

  // Tiles
  logic [PAD_W-1:0] wdata_pad;
  logic [ROWS-1:0][PAD_W-1:0] row_rdata;

  assign wdata_pad = PAD_W'(wdata_i);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic write_enable;
    logic read_enable;

    assign write_enable = we_i && (write_row == ROW_W'(r));
    assign read_enable  = re_i && (read_row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == 0) begin : g_128x64
        fakeregfile_128x64 u_ram (
            .wclk     (clk_i),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end else if (KIND == 1) begin : g_64x64
        fakeregfile_64x64 u_ram (
            .wclk     (clk_i),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_ram (
            .wclk     (clk_i),
            .wen_in   (write_enable),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  // Read row select, not reset because the read data means nothing before a read
  logic [ROW_W-1:0] read_row_q;

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_row_q <= read_row;
    end
  end

  // Padding columns above WIDTH are written with zero and never read
  // verilator lint_off UNUSEDSIGNAL
  logic [PAD_W-1:0] read_word;
  // verilator lint_on UNUSEDSIGNAL

  assign read_word = row_rdata[read_row_q];
  assign rdata_o   = read_word[WIDTH-1:0];

  `CLL_ASSERT_INIT(kind_known_a, KIND < 3)
  `CLL_ASSERT_INIT(depth_pow2_a, (DEPTH & (DEPTH - 1)) == 0)
  `CLL_ASSERT(write_row_in_range_a, !we_i || (32'(write_row) < ROWS), clk_i, rst_ni)
  `CLL_ASSERT(read_row_in_range_a, !re_i || (32'(read_row) < ROWS), clk_i, rst_ni)

endmodule
