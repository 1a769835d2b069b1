// NAK tracker's arrival match against a match on the write stage's fill

`include "cll_assert.svh"

module cll_rx_reorder_nak_agree
  import cll_pkg::*;
#(
    parameter int unsigned DEPTH = DEF_REORDER_DEPTH,
    parameter int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             fill_valid_i,
    input logic [IDX_W-1:0] fill_entry_i,
    input logic [DEPTH-1:0] due_q,
    input logic             head_valid_q,
    input logic [IDX_W-1:0] head_entry_q,
    input logic             head_arrives,
    input logic             copy_valid,
    input logic [IDX_W-1:0] copy_entry,
    input logic             copy_arrives,
    input logic [SEQ_W-1:0] head_seq_q,
    input logic [SEQ_W-1:0] expected_i,
    input logic             clear_i,
    input logic             resume_i,
    input logic             renew_valid_i,
    input logic             gbn_pending_q
);

  logic head_due;
  logic head_filled;
  logic copy_filled;

  assign head_due = head_valid_q && due_q[head_entry_q];
  assign head_filled = fill_valid_i && fill_entry_i == head_entry_q;
  assign copy_filled = fill_valid_i && fill_entry_i == copy_entry;

  // A head or copy that one rule withholds, the other withholds too, so the NAK
  // offered and every pop are the same under either rule
  `CLL_ASSERT(head_rules_agree_a, !head_due || head_filled == head_arrives, clk_i, rst_ni)
  `CLL_ASSERT(copy_rules_agree_a, !copy_valid || copy_filled == copy_arrives, clk_i, rst_ni)

  // Arrivals of a due number next to the events that move the NAK state
  logic restarted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarted_q <= 1'b0;
    end else if (clear_i) begin
      restarted_q <= 1'b1;
    end
  end

  `CLL_COVER(head_arrives_c, head_due && head_arrives, clk_i, rst_ni)
  `CLL_COVER(head_ahead_arrives_c, head_due && head_arrives && head_seq_q != expected_i, clk_i,
             rst_ni)
  `CLL_COVER(head_arrives_renew_c, head_due && head_arrives && renew_valid_i, clk_i, rst_ni)
  `CLL_COVER(head_arrives_resume_c, head_due && head_arrives && resume_i, clk_i, rst_ni)
  `CLL_COVER(head_arrives_gbn_c, head_due && head_arrives && gbn_pending_q, clk_i, rst_ni)
  `CLL_COVER(head_arrives_restarted_c, head_due && head_arrives && restarted_q, clk_i, rst_ni)
  `CLL_COVER(copy_arrives_c, copy_valid && copy_arrives, clk_i, rst_ni)

endmodule

bind cll_rx_reorder_nak cll_rx_reorder_nak_agree #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_agree (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fill_valid_i (fill_valid_i),
    .fill_entry_i (fill_entry_i),
    .due_q        (due_q),
    .head_valid_q (head_valid_q),
    .head_entry_q (head_entry_q),
    .head_arrives (head_arrives),
    .copy_valid   (copy_valid),
    .copy_entry   (copy_entry),
    .copy_arrives (copy_arrives),
    .head_seq_q   (head_seq_q),
    .expected_i   (expected_i),
    .clear_i      (clear_i),
    .resume_i     (resume_i),
    .renew_valid_i(renew_valid_i),
    .gbn_pending_q(gbn_pending_q)
);
