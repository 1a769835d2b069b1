// NAK tracker of the reorder engine. Every reorder entry has a due, naked and aged
// bit, and the oldest due entry after E is offered as the next NAK from a register.
// A go-back-N request jumps the queue. A NAK still unanswered across one full re-NAK
// tick becomes due again, so it is resent one to two intervals later.

`include "cll_assert.svh"

module cll_rx_reorder_nak
  import cll_pkg::*;
#(
    parameter int unsigned DEPTH = DEF_REORDER_DEPTH,
    parameter int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             clear_i,
    input logic [SEQ_W-1:0] expected_i,
    input logic [DEPTH-1:0] occupied_i,
    input logic [     15:0] renak_interval_i,

    // Entries found missing, the lowest at first
    input logic             mark_valid_i,
    input logic [IDX_W-1:0] mark_first_i,
    input logic [DEPTH-1:0] mark_bits_i,

    // Numbers [first, first + count) whose NAK state goes, because they were never
    // sent, or whose NAK is renewed, because a later replay overtook them
    input logic             forget_valid_i,
    input logic             renew_valid_i,
    input logic [IDX_W-1:0] range_first_i,
    input logic [  IDX_W:0] range_count_i,

    // Entry taken by a stored or passed flit
    input logic             fill_valid_i,
    input logic [IDX_W-1:0] fill_entry_i,

    input logic gbn_request_i,

    // Resume after retrain: the go-back-N that follows resends every missing flit
    input logic resume_i,

    output logic     nak_valid_o,
    output cll_nak_t nak_o,
    input  logic     nak_pop_i,

    output logic nak_sent_o,
    output logic renak_o
);

  logic [DEPTH-1:0] due_q;
  logic [DEPTH-1:0] due_d;
  logic [DEPTH-1:0] naked_q;
  logic [DEPTH-1:0] naked_d;
  logic [DEPTH-1:0] aged_q;
  logic [DEPTH-1:0] aged_d;
  // Due again after a NAK, so its next NAK is counted as a re-NAK
  logic [DEPTH-1:0] again_q;
  logic [DEPTH-1:0] again_d;
  // Renewed once by a resend, so later resends leave it to the re-NAK counter
  logic [DEPTH-1:0] renewed_q;
  logic [DEPTH-1:0] renewed_d;
  logic [DEPTH-1:0] renew_bits;

  logic head_valid_q;
  logic head_valid_d;
  logic [IDX_W-1:0] head_entry_q;
  logic [IDX_W-1:0] head_entry_d;
  logic [SEQ_W-1:0] head_seq_q;
  logic [SEQ_W-1:0] head_seq_d;
  logic gbn_pending_q;
  logic gbn_pending_d;

  // Last go-back-N NAK sent, for E as it was then
  logic gbn_sent_q;
  logic gbn_sent_d;
  logic gbn_aged_q;
  logic gbn_aged_d;
  logic [SEQ_W-1:0] gbn_seq_q;
  logic [SEQ_W-1:0] gbn_seq_d;

  logic [15:0] tick_count_q;
  logic [15:0] tick_count_d;
  logic tick;

  // Forget and renew range decode
  logic [DEPTH-1:0] range_bits;

  always_comb begin
    range_bits = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] range_offset;
      range_offset  = IDX_W'(i) - range_first_i;
      range_bits[i] = {1'b0, range_offset} < range_count_i;
    end
  end

  // Re-NAK interval
  assign tick = (renak_interval_i != '0) && (tick_count_q >= renak_interval_i - 16'd1);
  assign tick_count_d = tick ? '0 : tick_count_q + 16'd1;

  // Head selection
  logic head_found;
  logic [IDX_W-1:0] head_index;
  logic [IDX_W-1:0] head_distance;

  cll_rx_reorder_first #(
      .WIDTH(DEPTH)
  ) u_head_first (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .bits_i    (due_q),
      .start_i   (expected_i[IDX_W-1:0]),
      .found_o   (head_found),
      .index_o   (head_index),
      .distance_o(head_distance)
  );

  logic pop_gbn;
  logic pop_head;

  logic head_live;

  // A head whose flit arrived meanwhile is withheld
  assign head_live = head_valid_q && due_q[head_entry_q];
  assign nak_valid_o = gbn_pending_q || head_live;
  assign nak_o.gbn = gbn_pending_q;
  assign nak_o.seq = gbn_pending_q ? expected_i : head_seq_q;
  assign pop_gbn = nak_pop_i && gbn_pending_q;
  assign pop_head = nak_pop_i && !gbn_pending_q && head_live;

  // Per-entry state
  always_comb begin
    due_d = due_q;
    naked_d = naked_q;
    aged_d = aged_q;
    again_d = again_q;
    renewed_d = renewed_q;

    if (tick) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (naked_q[i] && aged_q[i]) begin
          due_d[i]   = 1'b1;
          naked_d[i] = 1'b0;
          aged_d[i]  = 1'b0;
          again_d[i] = 1'b1;
        end else if (naked_q[i]) begin
          aged_d[i] = 1'b1;
        end
      end
    end

    // A go-back-N pass is a run of resends too, and each copy above a missing
    // number would NAK it again, so a resend renews each number only once.
    renew_bits = renew_valid_i ? (naked_d & range_bits & ~renewed_q) : '0;
    again_d    = again_d | renew_bits;
    due_d      = due_d | renew_bits;
    naked_d    = naked_d & ~renew_bits;
    aged_d     = aged_d & ~renew_bits;
    renewed_d  = renewed_d | renew_bits;

    if (pop_head) begin
      due_d[head_entry_q]   = 1'b0;
      naked_d[head_entry_q] = 1'b1;
      aged_d[head_entry_q]  = 1'b0;
    end

    // A NAK or replay lost before the retrain would wait for the re-NAK, because
    // a failed copy in the go-back-N NAKs nothing, so every NAKed number is due
    // again at resume. The extra copy it may cost is discarded as a duplicate.
    if (resume_i) begin
      due_d     = due_d | naked_d;
      naked_d   = '0;
      aged_d    = '0;
      renewed_d = '0;
    end

    due_d = due_d | (mark_bits_i & ~occupied_i);

    if (forget_valid_i) begin
      due_d     = due_d & ~range_bits;
      naked_d   = naked_d & ~range_bits;
      aged_d    = aged_d & ~range_bits;
      renewed_d = renewed_d & ~range_bits;
    end

    if (fill_valid_i) begin
      due_d[fill_entry_i]     = 1'b0;
      naked_d[fill_entry_i]   = 1'b0;
      aged_d[fill_entry_i]    = 1'b0;
      renewed_d[fill_entry_i] = 1'b0;
    end

    if (clear_i) begin
      due_d     = '0;
      naked_d   = '0;
      aged_d    = '0;
      renewed_d = '0;
    end

    again_d = again_d & due_d;
  end

  // Each number NAKed again counts once, when that NAK is sent
  assign renak_o = pop_head && again_q[head_entry_q];

  // The head register is one cycle behind the due bits, so it is dropped for a
  // cycle after every pop to avoid offering the popped number twice. With nothing
  // due, a new mark is loaded straight into the head to save that cycle, because
  // no older number can be waiting. A renewal in the same cycle can make an older
  // number due, so it takes the slow path.
  logic head_bypass;
  logic [IDX_W-1:0] mark_distance;

  assign head_bypass = !head_found && mark_valid_i && !tick && !forget_valid_i && !clear_i &&
      !resume_i && !renew_valid_i;
  assign mark_distance = mark_first_i - expected_i[IDX_W-1:0];

  always_comb begin
    head_valid_d = head_found && !pop_head && !clear_i;
    head_entry_d = head_index;
    head_seq_d   = expected_i + SEQ_W'(head_distance);
    if (head_bypass) begin
      head_valid_d = 1'b1;
      head_entry_d = mark_first_i;
      head_seq_d   = expected_i + SEQ_W'(mark_distance);
    end

    // One go-back-N NAK per E and re-NAK period, so a run of dropped flits does
    // not restart the sender's go-back-N on every drop
    gbn_sent_d = gbn_sent_q && (gbn_seq_q == expected_i);
    gbn_aged_d = gbn_aged_q;
    gbn_seq_d  = gbn_seq_q;
    if (tick && gbn_sent_q) begin
      gbn_sent_d = gbn_sent_d && !gbn_aged_q;
      gbn_aged_d = 1'b1;
    end
    if (pop_gbn) begin
      gbn_sent_d = 1'b1;
      gbn_aged_d = 1'b0;
      gbn_seq_d  = expected_i;
    end

    gbn_pending_d = (gbn_pending_q && !pop_gbn) ||
        (gbn_request_i && !pop_gbn && !(gbn_sent_q && gbn_seq_q == expected_i));
    if (clear_i || resume_i) begin
      gbn_sent_d = 1'b0;
    end
    if (clear_i) begin
      gbn_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q         <= '0;
      naked_q       <= '0;
      aged_q        <= '0;
      again_q       <= '0;
      renewed_q     <= '0;
      head_valid_q  <= 1'b0;
      head_entry_q  <= '0;
      head_seq_q    <= '0;
      gbn_pending_q <= 1'b0;
      gbn_sent_q    <= 1'b0;
      gbn_aged_q    <= 1'b0;
      gbn_seq_q     <= '0;
      tick_count_q  <= '0;
    end else begin
      due_q         <= due_d;
      naked_q       <= naked_d;
      aged_q        <= aged_d;
      again_q       <= again_d;
      renewed_q     <= renewed_d;
      head_valid_q  <= head_valid_d;
      head_entry_q  <= head_entry_d;
      head_seq_q    <= head_seq_d;
      gbn_pending_q <= gbn_pending_d;
      gbn_sent_q    <= gbn_sent_d;
      gbn_aged_q    <= gbn_aged_d;
      gbn_seq_q     <= gbn_seq_d;
      tick_count_q  <= tick_count_d;
    end
  end

  assign nak_sent_o = nak_pop_i && nak_valid_o;

  `CLL_ASSERT(pop_needs_valid_a, !nak_pop_i || nak_valid_o, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(due_and_occupied_a, |(due_d & occupied_i), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(due_and_naked_a, |(due_q & naked_q), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(aged_without_nak_a, |(aged_q & ~naked_q), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(again_without_due_a, |(again_q & ~due_q), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(forget_stored_a, forget_valid_i && |(range_bits & occupied_i), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(forget_and_renew_a, forget_valid_i && renew_valid_i, clk_i, rst_ni)

  // Renewal once per number
  logic [DEPTH-1:0] tick_due;

  assign tick_due = tick ? (naked_q & aged_q) : '0;

  `CLL_ASSERT_NEVER(renewal_repeated_a,
                    renew_valid_i && !resume_i && |(renewed_q & naked_q & ~tick_due & due_d),
                    clk_i, rst_ni)
  `CLL_ASSERT_NEVER(renewed_and_occupied_a, |(renewed_d & occupied_i), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(renewed_without_nak_a, |(renewed_q & ~(due_q | naked_q)), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(renewed_and_cleared_a, (clear_i || resume_i) && |renewed_d, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(mark_without_valid_a, !mark_valid_i && |mark_bits_i, clk_i, rst_ni)
  `CLL_ASSERT(mark_starts_at_first_a, !mark_valid_i || mark_bits_i[mark_first_i], clk_i, rst_ni)
  `CLL_ASSERT_NEVER(bypass_stored_a, head_bypass && occupied_i[mark_first_i], clk_i, rst_ni)

endmodule
