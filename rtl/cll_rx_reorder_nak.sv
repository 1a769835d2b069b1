// NAK tracker of the reorder engine. Every reorder entry has a due and a naked bit,
// and the oldest due entry after E is offered as the next NAK from a register. A
// naked entry counts the ticks of a counter that runs at a quarter of the re-NAK
// interval and is due again at the fifth, so a number is NAKed again a little over
// one interval after its last NAK. A go-back-N request goes first and a ripe copy
// of a first NAK second.

`include "cll_assert.svh"

module cll_rx_reorder_nak
  import cll_pkg::*;
#(
    parameter int unsigned DEPTH = DEF_REORDER_DEPTH,
    parameter int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   clear_i,
    input logic [      SEQ_W-1:0] expected_i,
    input logic [      DEPTH-1:0] occupied_i,
    input logic [           15:0] renak_interval_i,
    input logic [WIDTH_LOG_W-1:0] width_log2_i,
    input logic                   flit_sent_i,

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
    // Count of a renewal alone, whose range starts at E
    input logic [  IDX_W:0] renew_count_i,

    // Entry taken by a stored or passed flit
    input logic             fill_valid_i,
    input logic [IDX_W-1:0] fill_entry_i,

    // Good data flit ending in this cycle, whatever its class. Its seq is on the
    // beat when the flit is one beat long, else held from its first beat.
    input logic             arrive_valid_i,
    input logic             arrive_first_i,
    input logic [SEQ_W-1:0] arrive_beat_seq_i,
    input logic [SEQ_W-1:0] arrive_held_seq_i,

    input logic gbn_request_i,

    // Resume after retrain: the go-back-N that follows resends every missing flit
    input logic resume_i,

    output logic     nak_valid_o,
    output cll_nak_t nak_o,
    input  logic     nak_pop_i,

    output logic nak_sent_o,
    output logic renak_o
);

  localparam int unsigned AGE_W = 3;
  localparam int unsigned QUARTER_W = RENAK_W - 2;
  // The tick after this age makes the number due
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(4);

  logic [DEPTH-1:0] due_q;
  logic [DEPTH-1:0] due_d;
  logic [DEPTH-1:0] naked_q;
  logic [DEPTH-1:0] naked_d;
  logic [DEPTH-1:0][AGE_W-1:0] age_q;
  logic [DEPTH-1:0][AGE_W-1:0] age_d;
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
  logic [AGE_W-1:0] gbn_age_q;
  logic [AGE_W-1:0] gbn_age_d;
  logic [SEQ_W-1:0] gbn_seq_q;
  logic [SEQ_W-1:0] gbn_seq_d;

  logic renak_on_q;
  logic [QUARTER_W-1:0] tick_limit_q;
  logic [QUARTER_W-1:0] tick_count_q;
  logic [QUARTER_W-1:0] tick_count_d;
  logic tick;
  logic hold_q;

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

  // Quarter tick, every ceil(I / 4) cycles, with the limit held as that minus one
  logic [  RENAK_W-1:0] interval;
  logic [QUARTER_W-1:0] tick_limit_d;

  assign interval = renak_cycles(renak_interval_i, width_log2_i);
  assign tick_limit_d = QUARTER_W'((interval - RENAK_W'(1)) >> 2);
  assign tick = renak_on_q && (tick_count_q >= tick_limit_q);
  assign tick_count_d = (tick || !renak_on_q) ? '0 : tick_count_q + QUARTER_W'(1);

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
  logic pop_copy;
  logic pop_head;

  logic head_live;
  logic head_arrives;
  logic copy_arrives;
  logic copy_valid;
  logic copy_live;
  logic copy_renewed;
  logic [SEQ_W-1:0] copy_seq;
  logic [IDX_W-1:0] copy_entry;
  logic [IDX_W-1:0] copy_offset;
  logic [IDX_W-1:0] arrive_entry;
  logic head_beat_match;
  logic head_held_match;
  logic copy_beat_match;
  logic copy_held_match;

  // Nothing is offered in the cycle after a pop. A head or a copy whose flit
  // arrives in this cycle is withheld, and so is a copy that a renewal makes due
  // again, because the renewal sends the re-NAK in its place. The arrival is
  // matched on the flit's seq rather than on the fill, because the fill waits for
  // the class of the flit, which depends on R, and the NAK output feeds the
  // control fill of the outgoing flit in the same cycle. A number that is due is
  // inside the window and free, so its flit always fills it.
  // The arriving seq is compared from the beat and from the held copy side by
  // side, and the first flag only picks a result. A renewal always starts at E,
  // so the copy's offset from E is ready before the renewal count arrives. Both
  // keep the input beat's first flag and seq short of the NAK output, which
  // leaves through the control fill in the same cycle.
  assign copy_entry = copy_seq[IDX_W-1:0];
  assign copy_offset = copy_entry - expected_i[IDX_W-1:0];
  assign copy_renewed = renew_valid_i && {1'b0, copy_offset} < renew_count_i &&
      naked_q[copy_entry] && !renewed_q[copy_entry];
  assign arrive_entry = arrive_first_i ? arrive_beat_seq_i[IDX_W-1:0] : arrive_held_seq_i[IDX_W-1:0];
  assign head_beat_match = arrive_beat_seq_i == head_seq_q;
  assign head_held_match = arrive_held_seq_i == head_seq_q;
  assign copy_beat_match = arrive_beat_seq_i == copy_seq;
  assign copy_held_match = arrive_held_seq_i == copy_seq;
  assign head_arrives = arrive_valid_i && (arrive_first_i ? head_beat_match : head_held_match);
  assign copy_arrives = arrive_valid_i && (arrive_first_i ? copy_beat_match : copy_held_match);
  assign head_live = head_valid_q && due_q[head_entry_q] && !head_arrives;
  assign copy_live = copy_valid && !copy_arrives && !copy_renewed;
  assign nak_valid_o = !hold_q && (gbn_pending_q || copy_live || head_live);
  assign nak_o.gbn = gbn_pending_q;
  assign nak_o.seq = gbn_pending_q ? expected_i : copy_live ? copy_seq : head_seq_q;
  assign pop_gbn = nak_pop_i && gbn_pending_q;
  assign pop_copy = nak_pop_i && !gbn_pending_q && copy_live;
  assign pop_head = nak_pop_i && !gbn_pending_q && !copy_live && head_live;

  // Copies of first NAKs. A renewal or a re-NAK is counted and gets none.
  logic first_nak;

  assign first_nak = pop_head && !again_q[head_entry_q];

  cll_rx_reorder_copy #(
      .DEPTH(DEPTH)
  ) u_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (clear_i || resume_i),
      .width_log2_i(width_log2_i),
      .flit_sent_i (flit_sent_i),
      .push_valid_i(first_nak),
      .push_seq_i  (head_seq_q),
      .waiting_i   (naked_d & ~due_d),
      .copy_valid_o(copy_valid),
      .copy_seq_o  (copy_seq),
      .copy_pop_i  (pop_copy)
  );

  // Per-entry state. Every NAK sent of a number restarts its age, and a tick in
  // the cycle of a copy does not count, like one in the cycle of a head NAK.
  logic [DEPTH-1:0] copy_bits;
  logic [DEPTH-1:0] age_last;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      copy_bits[i] = pop_copy && copy_entry == IDX_W'(i);
      age_last[i]  = age_q[i] == AGE_LAST;
    end
  end

  always_comb begin
    due_d = due_q;
    naked_d = naked_q;
    age_d = age_q;
    again_d = again_q;
    renewed_d = renewed_q;

    if (tick) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (naked_q[i] && !copy_bits[i]) begin
          if (age_last[i]) begin
            due_d[i]   = 1'b1;
            naked_d[i] = 1'b0;
            again_d[i] = 1'b1;
          end else begin
            age_d[i] = age_q[i] + AGE_W'(1);
          end
        end
      end
    end

    // A go-back-N pass is a run of resends too, and each copy above a missing
    // number would NAK it again, so a resend renews each number only once.
    renew_bits = renew_valid_i ? (naked_d & range_bits & ~renewed_q) : '0;
    again_d    = again_d | renew_bits;
    due_d      = due_d | renew_bits;
    naked_d    = naked_d & ~renew_bits;
    renewed_d  = renewed_d | renew_bits;

    if (pop_copy) begin
      age_d[copy_entry] = '0;
    end

    if (pop_head) begin
      due_d[head_entry_q]   = 1'b0;
      naked_d[head_entry_q] = 1'b1;
      age_d[head_entry_q]   = '0;
    end

    // A NAK or replay lost before the retrain would wait for the re-NAK, because
    // a failed copy in the go-back-N NAKs nothing, so every NAKed number is due
    // again at resume. The extra copy it may cost is discarded as a duplicate.
    // Every NAK after a resume is a first NAK again, so it is not counted as a
    // re-NAK and gets its copy, even one taken in the resume cycle itself.
    if (resume_i) begin
      due_d     = due_d | naked_d;
      naked_d   = '0;
      renewed_d = '0;
      again_d   = '0;
    end

    due_d = due_d | (mark_bits_i & ~occupied_i);

    if (forget_valid_i) begin
      due_d     = due_d & ~range_bits;
      naked_d   = naked_d & ~range_bits;
      renewed_d = renewed_d & ~range_bits;
    end

    if (fill_valid_i) begin
      due_d[fill_entry_i]     = 1'b0;
      naked_d[fill_entry_i]   = 1'b0;
      renewed_d[fill_entry_i] = 1'b0;
    end

    if (clear_i) begin
      due_d     = '0;
      naked_d   = '0;
      renewed_d = '0;
    end

    // The age only counts while the number waits on its NAK
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (!naked_d[i]) begin
        age_d[i] = '0;
      end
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
    // not restart the sender's go-back-N on every drop. The record ages on the
    // same ticks as a selective NAK.
    gbn_sent_d = gbn_sent_q && (gbn_seq_q == expected_i);
    gbn_age_d  = gbn_age_q;
    gbn_seq_d  = gbn_seq_q;
    if (tick && gbn_sent_q) begin
      if (gbn_age_q == AGE_LAST) begin
        gbn_sent_d = 1'b0;
        gbn_age_d  = '0;
      end else begin
        gbn_age_d = gbn_age_q + AGE_W'(1);
      end
    end
    if (pop_gbn) begin
      gbn_sent_d = 1'b1;
      gbn_age_d  = '0;
      gbn_seq_d  = expected_i;
    end

    gbn_pending_d = (gbn_pending_q && !pop_gbn) ||
        (gbn_request_i && !pop_gbn && !(gbn_sent_q && gbn_seq_q == expected_i));
    if (clear_i || resume_i) begin
      gbn_sent_d = 1'b0;
    end
    // The resume starts its own go-back-N from E, so a request still pending
    // from before the retrain would only restart it
    if (clear_i || resume_i) begin
      gbn_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q         <= '0;
      naked_q       <= '0;
      age_q         <= '0;
      again_q       <= '0;
      renewed_q     <= '0;
      head_valid_q  <= 1'b0;
      head_entry_q  <= '0;
      head_seq_q    <= '0;
      gbn_pending_q <= 1'b0;
      gbn_sent_q    <= 1'b0;
      gbn_age_q     <= '0;
      gbn_seq_q     <= '0;
      renak_on_q    <= 1'b0;
      tick_limit_q  <= '0;
      tick_count_q  <= '0;
      hold_q        <= 1'b0;
    end else begin
      due_q         <= due_d;
      naked_q       <= naked_d;
      age_q         <= age_d;
      again_q       <= again_d;
      renewed_q     <= renewed_d;
      head_valid_q  <= head_valid_d;
      head_entry_q  <= head_entry_d;
      head_seq_q    <= head_seq_d;
      gbn_pending_q <= gbn_pending_d;
      gbn_sent_q    <= gbn_sent_d;
      gbn_age_q     <= gbn_age_d;
      gbn_seq_q     <= gbn_seq_d;
      renak_on_q    <= renak_interval_i != '0;
      tick_limit_q  <= tick_limit_d;
      tick_count_q  <= tick_count_d;
      hold_q        <= nak_pop_i;
    end
  end

  // Copies are not counted
  assign nak_sent_o = nak_pop_i && nak_valid_o && !pop_copy;

  // Assertions
  logic [DEPTH-1:0] aged;
  logic [DEPTH-1:0] age_over;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      aged[i]     = age_q[i] != '0;
      age_over[i] = age_q[i] > AGE_LAST;
    end
  end

  `CLL_ASSERT(pop_needs_valid_a, !nak_pop_i || nak_valid_o, clk_i, rst_ni)
  `CLL_ASSERT(pop_with_flit_a, !nak_pop_i || flit_sent_i, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(due_and_occupied_a, |(due_d & occupied_i), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(due_and_naked_a, |(due_q & naked_q), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(aged_without_nak_a, |(aged & ~naked_q), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(age_past_last_a, |age_over, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(gbn_age_past_last_a, gbn_age_q > AGE_LAST, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(again_without_due_a, |(again_q & ~due_q), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(forget_stored_a, forget_valid_i && |(range_bits & occupied_i), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(forget_and_renew_a, forget_valid_i && renew_valid_i, clk_i, rst_ni)
  `CLL_ASSERT(fill_arrives_a, !fill_valid_i || (arrive_valid_i && arrive_entry == fill_entry_i),
              clk_i, rst_ni)
  `CLL_ASSERT(
      head_arrival_fills_a,
      !(head_valid_q && due_q[head_entry_q] && head_arrives) || (fill_valid_i && fill_entry_i == head_entry_q),
      clk_i, rst_ni)
  `CLL_ASSERT(copy_arrival_fills_a,
              !(copy_valid && copy_arrives) || (fill_valid_i && fill_entry_i == copy_entry), clk_i,
              rst_ni)
  `CLL_ASSERT(copy_waiting_a, !pop_copy || (naked_q[copy_entry] && !due_q[copy_entry]), clk_i,
              rst_ni)

  // Renewal once per number
  logic [DEPTH-1:0] tick_due;

  assign tick_due = tick ? (naked_q & age_last & ~copy_bits) : '0;

  `CLL_ASSERT_NEVER(renewal_repeated_a,
                    renew_valid_i && !resume_i && |(renewed_q & naked_q & ~tick_due & due_d),
                    clk_i, rst_ni)
  `CLL_ASSERT_NEVER(renewed_and_occupied_a, |(renewed_d & occupied_i), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(renewed_without_nak_a, |(renewed_q & ~(due_q | naked_q)), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(renewed_and_cleared_a, (clear_i || resume_i) && |renewed_d, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(mark_without_valid_a, !mark_valid_i && |mark_bits_i, clk_i, rst_ni)
  `CLL_ASSERT(mark_starts_at_first_a, !mark_valid_i || mark_bits_i[mark_first_i], clk_i, rst_ni)
  `CLL_ASSERT_NEVER(bypass_stored_a, head_bypass && occupied_i[mark_first_i], clk_i, rst_ni)

  // Re-NAK time, measured in cycles since the last NAK of each entry and of the
  // go-back-N record. A number made due by the counter is NAKed no earlier than
  // I + 1 cycles after its last NAK and is due by 5Q. A change of the register or
  // the width since that NAK exempts it, as does re-NAK off.
  localparam int unsigned SINCE_W = RENAK_W + 3;

  logic [15:0] seen_interval_q;
  logic [WIDTH_LOG_W-1:0] seen_width_q;
  logic timing_changed;
  logic [SINCE_W-1:0] earliest;
  logic [SINCE_W-1:0] quarter;
  logic [SINCE_W-1:0] latest;
  logic [DEPTH-1:0] nak_bits;
  logic [DEPTH-1:0][SINCE_W-1:0] since_q;
  logic [DEPTH-1:0] exempt_q;
  logic [DEPTH-1:0] counter_due_q;
  logic [DEPTH-1:0] overdue;
  logic [SINCE_W-1:0] gbn_since_q;
  logic gbn_exempt_q;
  logic gbn_lapse;

  assign timing_changed = renak_interval_i != seen_interval_q || width_log2_i != seen_width_q;
  assign earliest = SINCE_W'(interval) + SINCE_W'(1);
  assign quarter = (SINCE_W'(interval) + SINCE_W'(3)) >> 2;
  assign latest = (quarter << 2) + quarter;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      nak_bits[i] = (pop_head && head_entry_q == IDX_W'(i)) || copy_bits[i];
      overdue[i]  = naked_q[i] && !exempt_q[i] && !timing_changed && since_q[i] > latest;
    end
  end

  assign gbn_lapse = gbn_sent_q && gbn_seq_q == expected_i && !pop_gbn && !clear_i && !resume_i &&
      !gbn_sent_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_interval_q <= '0;
      seen_width_q    <= '0;
      since_q         <= '0;
      exempt_q        <= '1;
      counter_due_q   <= '0;
      gbn_since_q     <= '0;
      gbn_exempt_q    <= 1'b1;
    end else begin
      seen_interval_q <= renak_interval_i;
      seen_width_q    <= width_log2_i;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (nak_bits[i]) begin
          since_q[i] <= SINCE_W'(1);
        end else if (!(&since_q[i])) begin
          since_q[i] <= since_q[i] + SINCE_W'(1);
        end
        if (timing_changed) begin
          exempt_q[i] <= 1'b1;
        end else if (nak_bits[i]) begin
          exempt_q[i] <= 1'b0;
        end
        counter_due_q[i] <= due_d[i] && !resume_i &&
            (counter_due_q[i] || (naked_q[i] && !renew_bits[i]));
      end
      if (pop_gbn) begin
        gbn_since_q <= SINCE_W'(1);
      end else if (!(&gbn_since_q)) begin
        gbn_since_q <= gbn_since_q + SINCE_W'(1);
      end
      if (timing_changed) begin
        gbn_exempt_q <= 1'b1;
      end else if (pop_gbn) begin
        gbn_exempt_q <= 1'b0;
      end
    end
  end

  `CLL_ASSERT_NEVER(
      renak_early_a,
      pop_head && counter_due_q[head_entry_q] && !exempt_q[head_entry_q] && !timing_changed && renak_interval_i != '0 && since_q[head_entry_q] < earliest,
      clk_i, rst_ni)
  `CLL_ASSERT_NEVER(renak_late_a, renak_interval_i != '0 && |overdue, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(
      gbn_lapse_early_a,
      gbn_lapse && !gbn_exempt_q && !timing_changed && renak_interval_i != '0 && gbn_since_q < earliest,
      clk_i, rst_ni)
  `CLL_ASSERT_NEVER(
      gbn_lapse_late_a,
      gbn_sent_q && !gbn_exempt_q && !timing_changed && renak_interval_i != '0 && gbn_since_q > latest,
      clk_i, rst_ni)

endmodule
