// Deskew buffer of one receive lane. Words wait in a two-port RAM whose read
// register is refilled as soon as its word leaves, so a word that has waited
// leaves with no extra read cycle. A word that arrives with nothing older
// stored goes to a capture register instead, and one that arrives at an empty
// buffer while the head is taken passes straight through. The head is the
// capture register, else the read register, else the arriving word.

`include "cll_assert.svh"

module cll_rx_deskew
  import cll_pkg::*;
#(
    parameter int unsigned DEPTH = 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic              word_valid_i,
    input logic              word_ts_i,
    input logic [LANE_W-1:0] word_i,

    input  logic              pop_i,
    output logic              full_o,
    output logic              head_valid_o,
    output logic              head_ts_o,
    output logic [LANE_W-1:0] head_word_o
);

  localparam int unsigned ENTRY_W = LANE_W + 1;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned RAM_DEPTH = 2 ** PTR_W;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] count_t;

  // Words held in the capture register, the read register and the RAM
  count_t count_q;
  count_t ram_count_q;
  ptr_t   read_ptr_q;
  ptr_t   write_ptr_q;
  logic   capture_valid_q;
  entry_t capture_q;
  logic   fetched_q;
  entry_t ram_word;
  entry_t in_entry;
  logic   empty;

  assign in_entry = {word_ts_i, word_i};
  assign empty = (count_q == '0);
  assign full_o = (32'(count_q) == DEPTH);

  // Head
  entry_t head;

  always_comb begin
    if (capture_valid_q) begin
      head = capture_q;
    end else if (fetched_q) begin
      head = ram_word;
    end else begin
      head = in_entry;
    end
  end

  assign head_valid_o = !empty || word_valid_i;
  assign {head_ts_o, head_word_o} = head;

  // Moves
  logic take;
  logic take_capture;
  logic take_fetched;
  logic push;
  logic push_capture;
  logic push_ram;
  logic ram_read;

  assign take = pop_i && !empty;
  assign take_capture = take && capture_valid_q;
  assign take_fetched = take && !capture_valid_q;

  // A full buffer takes a word only while its head leaves
  assign push = word_valid_i && !(empty && pop_i) && (!full_o || take);

  // Only a word with nothing older left behind it may skip the RAM
  assign push_capture = push && (count_q == count_t'(take));
  assign push_ram = push && !push_capture;

  // Refill the read register as soon as it is free
  assign ram_read = (ram_count_q != '0) && (!fetched_q || take_fetched);

  cll_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_ram),
      .waddr_i(write_ptr_q),
      .wdata_i(in_entry),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_word)
  );

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      ram_count_q     <= '0;
      read_ptr_q      <= '0;
      write_ptr_q     <= '0;
      capture_valid_q <= 1'b0;
      fetched_q       <= 1'b0;
    end else if (clear_i) begin
      count_q         <= '0;
      ram_count_q     <= '0;
      read_ptr_q      <= '0;
      write_ptr_q     <= '0;
      capture_valid_q <= 1'b0;
      fetched_q       <= 1'b0;
    end else begin
      count_q         <= count_q + count_t'(push) - count_t'(take);
      ram_count_q     <= ram_count_q + count_t'(push_ram) - count_t'(ram_read);
      read_ptr_q      <= read_ptr_q + ptr_t'(ram_read);
      write_ptr_q     <= write_ptr_q + ptr_t'(push_ram);
      capture_valid_q <= push_capture || (capture_valid_q && !take_capture);
      fetched_q       <= ram_read || (fetched_q && !take_fetched);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_capture) begin
      capture_q <= in_entry;
    end
  end

  // Checks
  `CLL_ASSERT_INIT(depth_a, DEPTH >= 2)
  `CLL_ASSERT(count_in_range_a, 32'(count_q) <= DEPTH, clk_i, rst_ni)
  `CLL_ASSERT(count_matches_stages_a,
              count_q == count_t'(capture_valid_q) + count_t'(fetched_q) + ram_count_q, clk_i,
              rst_ni)
  `CLL_ASSERT(ram_no_overflow_a, 32'(ram_count_q) < DEPTH, clk_i, rst_ni)
  `CLL_ASSERT(pointers_match_count_a, ptr_t'(write_ptr_q - read_ptr_q) == ptr_t'(ram_count_q),
              clk_i, rst_ni)
  `CLL_ASSERT_NEVER(pop_when_empty_a, pop_i && !head_valid_o, clk_i, rst_ni)
  `CLL_ASSERT(head_held_when_stored_a, (count_q != '0) == (capture_valid_q || fetched_q), clk_i,
              rst_ni)
  `CLL_ASSERT(ram_behind_head_a, (ram_count_q == '0) || capture_valid_q || fetched_q, clk_i, rst_ni)
  `CLL_COVER(head_from_ram_c, pop_i && !capture_valid_q && fetched_q, clk_i, rst_ni)
  `CLL_COVER(head_from_capture_c, pop_i && capture_valid_q && fetched_q, clk_i, rst_ni)
  `CLL_COVER(full_c, full_o && word_valid_i, clk_i, rst_ni)

endmodule
