// Port-level properties of cll_rx_reorder under arbitrary good, bad, duplicate
// and out-of-window flits

module cll_rx_reorder_props
  import cll_pkg::*;
#(
    parameter int unsigned REORDER_DEPTH = 32,
    parameter int unsigned DATA_W = 16
) (
    input logic clk_i,

    input logic                       in_valid_raw_i,
    input logic                       good_raw_i,
    input logic                       is_data_raw_i,
    input logic     [      SEQ_W-1:0] seq_raw_i,
    input cll_lcw_t                   lcw_raw_i,
    input logic     [     DATA_W-1:0] data_raw_i,
    input logic                       flush_raw_i,
    input logic                       resume_raw_i,
    input logic                       fresh_raw_i,
    input logic                       flit_sent_raw_i,
    input logic     [           15:0] renak_interval_i,
    input logic     [WIDTH_LOG_W-1:0] width_pick_i,
    input logic     [      SEQ_W-1:0] watched_pick_i,
    input logic     [     DATA_W-1:0] watched_data_pick_i
);

  localparam logic [SEQ_W-1:0] HALF = SEQ_W'(SEQ_HALF);
  localparam logic [SEQ_W-1:0] DEPTH_SEQ = SEQ_W'(REORDER_DEPTH);

  // Cycles a missing E may wait for its NAK on nak_o. The head register takes
  // the priority tree's result a cycle after the due bit, unless the new mark
  // is loaded straight into it. A number NAKed again is due at most 5Q cycles
  // after its last NAK and is on nak_o two cycles after that tick, so the wait
  // counted from the cycle after that NAK is at most 5Q + 1.
  localparam int unsigned WAIT_W = 12;
  localparam logic [WAIT_W-1:0] NAK_FIRST_WAIT = WAIT_W'(1);
  localparam logic [WAIT_W-1:0] RENAK_EXTRA_WAIT = WAIT_W'(1);

  // The re-NAK bound is checked for renak_interval below this, which keeps the
  // wait count narrow
  localparam logic [15:0] RENAK_CHECKED = 16'd1024;

  // A copy queue of eight and the head NAK already in flight can go ahead of E
  // once E is due
  localparam logic [3:0] AHEAD_MAX = 4'd9;

  // Three flit times of each width in core cycles, rounded up
  function automatic logic [WAIT_W-1:0] flit_times(input logic [WIDTH_LOG_W-1:0] width_log2);
    case (width_log2)
      2'd0: return WAIT_W'(35);
      2'd1: return WAIT_W'(18);
      2'd2: return WAIT_W'(9);
      default: return WAIT_W'(5);
    endcase
  endfunction

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Watched sequence number and the payload every copy of it carries. The
  // payload is DATA_W free bits, placed in the last bytes of the beat so a
  // row or beat mix-up shows, and the rest is zero to keep the RAM small.
  logic [SEQ_W-1:0] watched_q;
  logic [DATA_W-1:0] watched_data_q;
  logic [DATA_W-1:0] in_payload;
  logic [DATA_W-1:0] out_payload;

  // Stimulus
  cll_cfg_t cfg;
  cll_link_ctrl_t link_ctrl;
  logic in_valid;
  cll_rx_beat_t in_beat;
  logic out_valid;
  cll_rx_beat_t out_beat;
  logic fb_valid;
  cll_feedback_t fb;
  logic [SEQ_W-1:0] ack;
  logic [SEQ_W-1:0] expected;
  logic nak_valid;
  cll_nak_t nak;
  logic nak_pop;
  logic flit_sent;
  logic [WIDTH_LOG_W-1:0] width_q;
  cll_ro_events_t events;
  logic fresh;

  // A partner restart clears every watched flag, so a new number may be
  // watched from there on
  always_ff @(posedge clk_i) begin
    watched_q <= fresh ? watched_pick_i : watched_q;
    watched_data_q <= fresh ? watched_data_pick_i : watched_data_q;
  end

  always_comb begin
    cfg = '0;
    cfg.renak_interval = renak_interval_i;
  end


  // The trained width changes only at a resume
  always_comb begin
    link_ctrl = '0;
    link_ctrl.active = 1'b1;
    link_ctrl.flush = flush_raw_i && !resume_raw_i;
    link_ctrl.resume = resume_raw_i && (fresh || !fresh_raw_i);
    link_ctrl.partner_fresh = fresh;
    link_ctrl.width_log2 = link_ctrl.resume ? width_pick_i : width_q;
  end

  always_ff @(posedge clk_i) begin
    width_q <= rst_n ? link_ctrl.width_log2 : width_pick_i;
  end

  // Below x8 a flit takes several beats, and every later beat carries the
  // header and status of its first. The tracking further down counts one beat
  // as one flit, so only the arrival tasks run there.
  logic flit_first;
  logic flit_last;
  logic [SEQ_W-1:0] flit_seq;
  logic flit_good;
  logic flit_is_data;
  cll_lcw_t flit_lcw;

  if (BEATS_PER_FLIT == 1) begin : g_one_beat
    assign flit_first = 1'b1;
    assign flit_last = 1'b1;
    assign flit_seq = seq_raw_i;
    assign flit_good = good_raw_i;
    assign flit_is_data = is_data_raw_i;
    assign flit_lcw = lcw_raw_i;
  end else begin : g_beats
    localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(BEATS_PER_FLIT - 1);

    logic [BEAT_IDX_W-1:0] beat_q = '0;
    logic [SEQ_W-1:0] seq_q = '0;
    logic good_q = 1'b0;
    logic is_data_q = 1'b0;
    cll_lcw_t lcw_q = '0;

    // Beats may come with gaps, and a restart does not cut a flit short
    always_ff @(posedge clk_i) begin
      if (rst_n && in_valid_raw_i) begin
        beat_q <= flit_last ? '0 : beat_q + 1'b1;
      end
      if (rst_n && in_valid_raw_i && flit_first) begin
        seq_q <= seq_raw_i;
        good_q <= good_raw_i;
        is_data_q <= is_data_raw_i;
        lcw_q <= lcw_raw_i;
      end
    end

    assign flit_first = beat_q == '0;
    assign flit_last = beat_q == LAST_BEAT;
    assign flit_seq = flit_first ? seq_raw_i : seq_q;
    assign flit_good = flit_first ? good_raw_i : good_q;
    assign flit_is_data = flit_first ? is_data_raw_i : is_data_q;
    assign flit_lcw = flit_first ? lcw_raw_i : lcw_q;
  end

  always_comb begin
    in_valid = in_valid_raw_i;
    in_beat = '0;
    in_beat.first = flit_first;
    in_beat.last = flit_last;
    in_beat.lcw = flit_lcw;
    in_beat.lcw.seq = flit_seq;
    in_beat.lcw.is_data = flit_is_data;
    in_beat.status.good = flit_good;
    in_beat.status.crc_fail = !flit_good;
    in_beat.data = '0;
    in_beat.data[BEAT_BITS-1-:DATA_W] = in_payload;
  end

  assign in_payload = (flit_good && flit_is_data && flit_seq == watched_q) ? watched_data_q :
      data_raw_i;

  // An outgoing flit takes the NAK on offer
  assign flit_sent = flit_sent_raw_i;
  assign nak_pop = flit_sent && nak_valid;

  cll_rx_reorder #(
      .REORDER_DEPTH(REORDER_DEPTH)
  ) u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .link_ctrl_i(link_ctrl),
      .in_valid_i (in_valid),
      .in_i       (in_beat),
      .out_valid_o(out_valid),
      .out_o      (out_beat),
      .fb_valid_o (fb_valid),
      .fb_o       (fb),
      .ack_o      (ack),
      .expected_o (expected),
      .nak_valid_o(nak_valid),
      .nak_o      (nak),
      .nak_pop_i  (nak_pop),
      .flit_sent_i(flit_sent),
      .events_o   (events)
  );

  // Tracking
  logic [SEQ_W-1:0] next_release_q = '0;
  logic [SEQ_W-1:0] last_ack_q = '1;
  logic [SEQ_W-1:0] last_expected_q = '0;
  logic watched_accepted_q = 1'b0;
  logic watched_released_q = 1'b0;
  logic fresh_q = 1'b0;
  logic [2:0] stall_q = '0;

  // NAK progress: E is owed a NAK once a flit is stored ahead of it. The wait
  // counts from the gap or from the last NAK taken for E, whichever is later.
  logic gap_known_q = 1'b0;
  logic [SEQ_W-1:0] gap_expected_q = '0;
  logic watched_nak_taken_q = 1'b0;
  logic [15:0] taken_interval_q = '0;
  logic [WIDTH_LOG_W-1:0] taken_width_q = '0;
  logic interval_stable_q = 1'b0;
  logic [WAIT_W-1:0] nak_wait_q = '0;
  logic nak_pop_q = 1'b0;
  logic [3:0] ahead_q = '0;

  logic [SEQ_W-1:0] oldest;
  logic [SEQ_W-1:0] in_ahead;
  logic [SEQ_W-1:0] in_from_oldest;
  logic accepted_now;
  logic release_now;
  logic [SEQ_W-1:0] ack_lead;
  logic [SEQ_W-1:0] nak_from_expected;
  logic [SEQ_W-1:0] nak_from_release;
  logic watched_held;
  logic expected_offered;
  logic nak_blocked;
  logic nak_owed;
  logic renak_owed;
  logic [WAIT_W-1:0] renak_quarter;
  logic [WAIT_W-1:0] renak_due;
  logic [WAIT_W-1:0] renak_limit;
  logic [WAIT_W-1:0] wait_base;
  logic wait_over;

  assign oldest = ack + 1'b1;
  assign in_ahead = seq_raw_i - expected;
  assign in_from_oldest = seq_raw_i - oldest;
  // A flush does not reach the engine, so only a restart drops an arriving flit
  assign accepted_now = in_valid && good_raw_i && is_data_raw_i && !fresh &&
      (in_ahead < HALF) && (in_from_oldest < DEPTH_SEQ);
  assign release_now = out_valid && out_beat.first;
  assign out_payload = out_beat.data[BEAT_BITS-1-:DATA_W];

  // A partner restart comes at the end of training, long after the release
  // pipe has drained, so it is only offered when nothing waits for release.
  // The arrival tasks offer it in any cycle, because it clears all the NAK state.
`ifdef ANY_RESTART
  assign fresh = resume_raw_i && fresh_raw_i;
`else
  assign fresh = resume_raw_i && fresh_raw_i && (expected == oldest) && (ack_lead == 0);
`endif
  assign ack_lead = oldest - next_release_q;
  assign nak_from_expected = nak.seq - expected;
  assign nak_from_release = nak.seq - next_release_q;

  // Numbers from the release port up to E have been received and not released
  assign watched_held = (watched_q - next_release_q) < (expected - next_release_q);

  // A NAK for E, selective or go-back-N, leaves ahead of every other due
  // number because E is the lowest missing one. Its first NAK is due at once,
  // and a NAK taken for it is repeated 4Q + 1 to 5Q cycles later, with
  // Q = ceil(I / 4) and I the register plus three flit times. From the time E
  // must be due, a ripe copy of another number can still go ahead, and nothing
  // is offered in the cycle after a pop, so the wait stops in those cycles.
  assign expected_offered = nak_valid && nak.seq == expected;
  assign nak_blocked = (nak_valid && nak.seq != expected) || nak_pop_q;
  assign nak_owed = gap_known_q && expected == gap_expected_q && expected == watched_q && !fresh;
  assign renak_owed = nak_owed && watched_nak_taken_q && interval_stable_q &&
      taken_interval_q != '0 && taken_interval_q < RENAK_CHECKED;
  assign renak_quarter = (WAIT_W'(taken_interval_q) + flit_times(taken_width_q) + WAIT_W'(3)) >> 2;
  assign renak_due = (renak_quarter << 2) + renak_quarter;
  assign renak_limit = renak_due + RENAK_EXTRA_WAIT;

  // Past its due time, only NAKs that the order puts ahead of E may go first
  assign wait_base = watched_nak_taken_q ? renak_due : '0;
  assign wait_over = (watched_nak_taken_q ? renak_owed : nak_owed) && nak_wait_q >= wait_base;

  always_ff @(posedge clk_i) begin
    fresh_q <= fresh;
    if (rst_n) begin
      last_ack_q <= ack;
      last_expected_q <= expected;
      if (release_now) begin
        next_release_q <= next_release_q + 1'b1;
        if (out_beat.lcw.seq == watched_q) begin
          watched_accepted_q <= 1'b0;
          watched_released_q <= 1'b1;
        end
      end
      if (accepted_now && seq_raw_i == watched_q) begin
        watched_accepted_q <= 1'b1;
      end

      // A number is new again once the ack is half the space past it
      if (ack == watched_q + HALF) begin
        watched_released_q <= 1'b0;
      end

      // NAK progress for the watched number while it is E
      if (accepted_now && in_ahead != '0) begin
        gap_known_q <= 1'b1;
        gap_expected_q <= expected;
      end else if (expected != gap_expected_q) begin
        gap_known_q <= 1'b0;
      end
      nak_pop_q <= nak_pop;
      if (nak_pop && nak.seq == watched_q) begin
        watched_nak_taken_q <= 1'b1;
        taken_interval_q <= renak_interval_i;
        taken_width_q <= link_ctrl.width_log2;
        interval_stable_q <= 1'b1;
      end else if (renak_interval_i != taken_interval_q || link_ctrl.width_log2 != taken_width_q) begin
        interval_stable_q <= 1'b0;
      end
      if (accepted_now && seq_raw_i == watched_q) begin
        watched_nak_taken_q <= 1'b0;
      end
      if (!nak_owed || expected_offered) begin
        nak_wait_q <= '0;
      end else if ((nak_wait_q < wait_base || !nak_blocked) && nak_wait_q != '1) begin
        nak_wait_q <= nak_wait_q + 1'b1;
      end
      if (!wait_over || expected_offered) begin
        ahead_q <= '0;
      end else if (nak_pop && ahead_q != '1) begin
        ahead_q <= ahead_q + 1'b1;
      end

      if (fresh) begin
        next_release_q <= '0;
        watched_accepted_q <= 1'b0;
        watched_released_q <= 1'b0;
        gap_known_q <= 1'b0;
        watched_nak_taken_q <= 1'b0;
        nak_wait_q <= '0;
        ahead_q <= '0;
      end
      if (expected != oldest && ack == last_ack_q && !fresh) begin
        stall_q <= stall_q + 1'b1;
      end else begin
        stall_q <= '0;
      end
    end
  end

`ifdef FORMAL

`ifdef RENAK_ONLY
  // A re-NAK comes soonest at renak_interval 1 and x8, 9 to 10 cycles after
  // the NAK, so the re-NAK task holds these to reach it within its depth
  always_comb begin
    assume (renak_interval_i == 16'd1);
    assume (width_pick_i == 2'd3 && width_q == 2'd3);
  end
`endif

  always_comb begin
    if (rst_n) begin
      // Released numbers are consecutive from zero after reset or a restart
      if (release_now) begin
        released_in_order_a : assert (out_beat.lcw.seq == next_release_q);
        released_good_data_a :
        assert (out_beat.first && out_beat.last && out_beat.lcw.is_data && out_beat.status.good);
      end

      // A released flit was accepted since its number was last released, and
      // carries the payload it came with
      if (release_now && out_beat.lcw.seq == watched_q) begin
        released_was_accepted_a : assert (watched_accepted_q);
        released_payload_a : assert (out_payload == watched_data_q);
      end

      // A NAK names a number that is not yet released and not yet received
      if (nak_valid) begin
        nak_not_released_a : assert (nak_from_release < HALF && nak_from_expected < HALF);
        nak_gbn_at_expected_a : assert (!nak.gbn || nak.seq == expected);
      end
      if (nak_valid && !nak.gbn && nak.seq == watched_q) begin
        nak_not_accepted_a : assert (!watched_accepted_q);
      end

      // E never rests on a number that is already held
      if (watched_accepted_q) begin
        expected_not_held_a : assert (expected != watched_q);
      end

      // The ack runs at most three flits ahead of the release port, and E at
      // most REORDER_DEPTH ahead of the ack
      ack_lead_a : assert (ack_lead <= SEQ_W'(3));
      window_a : assert ((expected - oldest) <= DEPTH_SEQ);

      // Neither counter moves backwards. The ack moves by two when a flit that
      // passed behind the release of E-1 ends in the cycle of that release.
      if (!fresh_q) begin
        monotonic_a :
        assert ((ack - last_ack_q) <= SEQ_W'(2) && (expected - last_expected_q) < HALF);
      end

      // Once E is past the oldest unreleased number, the ack moves within three cycles
      release_progress_a : assert (stall_q <= 3'd3);

      // Exactly once: no number is released twice, and every number from the
      // release port up to E has been received and waits for release
      if (release_now && out_beat.lcw.seq == watched_q) begin
        released_once_a : assert (!watched_released_q);
      end
      if (!fresh_q && watched_held) begin
        held_until_released_a : assert (watched_accepted_q);
      end

      // A missing E is NAKed at once, and again 5Q + 1 cycles after the last
      // NAK taken for it at the latest, not counting the cycles in which the
      // order puts another NAK ahead. At most a full copy queue and one head
      // NAK go ahead of E once it is due.
      if (nak_owed && !watched_nak_taken_q) begin
        nak_first_a : assert (nak_wait_q <= NAK_FIRST_WAIT);
      end
      if (renak_owed) begin
        renak_progress_a : assert (nak_wait_q <= renak_limit);
      end
      nak_ahead_bound_a : assert (ahead_q <= AHEAD_MAX);
    end
  end

`else

  int unsigned fail_count[17];
  int unsigned hit_count [17];

  released_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      release_now |-> out_beat.lcw.seq == next_release_q)
  else fail_count[0]++;

  released_good_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      release_now |-> out_beat.last && out_beat.lcw.is_data && out_beat.status.good)
  else fail_count[1]++;

  released_was_accepted_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      release_now && out_beat.lcw.seq == watched_q |-> watched_accepted_q)
  else fail_count[2]++;

  released_payload_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      release_now && out_beat.lcw.seq == watched_q |-> out_payload == watched_data_q)
  else fail_count[3]++;

  nak_not_released_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      nak_valid |-> nak_from_release < HALF && nak_from_expected < HALF)
  else fail_count[4]++;

  nak_gbn_at_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      nak_valid && nak.gbn |-> nak.seq == expected)
  else fail_count[5]++;

  nak_not_accepted_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      nak_valid && !nak.gbn && nak.seq == watched_q |-> !watched_accepted_q)
  else fail_count[6]++;

  ack_lead_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ack_lead <= SEQ_W'(3))
  else fail_count[7]++;

  window_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) (expected - oldest) <= DEPTH_SEQ)
  else fail_count[8]++;

  monotonic_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !fresh |=> (ack - $past(
      ack
  )) <= SEQ_W'(2) && (expected - $past(
      expected
  )) < HALF)
  else fail_count[9]++;

  release_progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      expected != oldest && !fresh |-> ##[1:4] (ack != $past(
      ack
  ) || fresh))
  else fail_count[10]++;

  expected_not_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_accepted_q |-> expected != watched_q)
  else fail_count[11]++;

  released_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      release_now && out_beat.lcw.seq == watched_q |-> !watched_released_q)
  else fail_count[12]++;

  held_until_released_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !fresh_q && watched_held |-> watched_accepted_q)
  else fail_count[13]++;

  nak_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      nak_owed && !watched_nak_taken_q |-> nak_wait_q <= NAK_FIRST_WAIT)
  else fail_count[14]++;

  renak_progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) renak_owed |-> nak_wait_q <= renak_limit)
  else fail_count[15]++;

  nak_ahead_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) ahead_q <= AHEAD_MAX)
  else fail_count[16]++;

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (release_now) hit_count[0]++;
      if (release_now && out_beat.lcw.seq != 0) hit_count[1]++;
      if (release_now && out_beat.lcw.seq == watched_q) hit_count[2]++;
      if (release_now && out_beat.lcw.seq == watched_q) hit_count[3]++;
      if (nak_valid && nak_pop) hit_count[4]++;
      if (nak_valid && nak.gbn) hit_count[5]++;
      if (nak_valid && !nak.gbn && nak.seq == watched_q) hit_count[6]++;
      if (ack_lead != 0) hit_count[7]++;
      if ((expected - oldest) > SEQ_W'(4)) hit_count[8]++;
      if (ack != last_ack_q) hit_count[9]++;
      if (expected != oldest) hit_count[10]++;
      if (watched_accepted_q) hit_count[11]++;
      if (release_now && out_beat.lcw.seq == watched_q) hit_count[12]++;
      if (!fresh_q && watched_held && watched_q != next_release_q) hit_count[13]++;
      if (nak_owed && !watched_nak_taken_q) hit_count[14]++;
      if (renak_owed && nak_wait_q > renak_due - renak_quarter) hit_count[15]++;
      if (wait_over && nak_pop) hit_count[16]++;
    end
  end

`endif

endmodule
