// Transmit sequencer and replay buffer. Once per flit slot with room in the lane
// FIFOs the mux picks a selective replay, a timer replay, a go-back-N replay, a new
// flit from the packer or an idle flit, and the chosen flit leaves one beat a cycle.
// The replay RAM is touched only in stage A (written for a new flit, read for a
// replay). The ack, NAK and credit fields leave here at zero and are filled in
// later, just before the lane FIFOs, so every copy of a flit carries fresh ones.
// A selective NAK for a number resent in the last 12 to 20 flit slots, by the
// trained width, is dropped because the receiver sends every first NAK twice.

`include "cll_assert.svh"

module cll_tx_seq
  import cll_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH   = DEF_REPLAY_DEPTH,
    parameter int unsigned NAK_FIFO_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Only a few fields of the shared control structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cll_cfg_t       cfg_i,
    input cll_link_ctrl_t link_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic         flit_valid_i,
    input  cll_tx_flit_t flit_i,
    output logic         flit_ready_o,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic          fb_valid_i,
    input cll_feedback_t fb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic lane_room_i,
    output logic issue_o,

    output logic      beat_valid_o,
    output cll_beat_t beat_o,

    output logic                       retrain_req_o,
    output logic           [SEQ_W-1:0] next_seq_o,
    output logic           [SEQ_W-1:0] acked_o,
    output cll_tx_events_t             events_o
);

  localparam int unsigned IDX_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned ROWS = REPLAY_DEPTH * BEATS_PER_FLIT;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned NAK_PTR_W = $clog2(NAK_FIFO_DEPTH + 1);
  localparam int unsigned LCW_OFFSET = LCW_BYTE * 8 - (BEATS_PER_FLIT - 1) * BEAT_BITS;
  localparam logic [SEQ_W-1:0] DEPTH_SEQ = SEQ_W'(REPLAY_DEPTH);
  localparam logic [SEQ_W-1:0] HALF_SEQ = SEQ_W'(SEQ_HALF);
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(BEATS_PER_FLIT - 1);

  typedef enum logic [1:0] {
    KIND_IDLE   = 2'd0,
    KIND_NEW    = 2'd1,
    KIND_REPLAY = 2'd2
  } kind_e;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_W-1:0] entry_of(logic [SEQ_W-1:0] seq);
    return seq[IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequence state
  logic [SEQ_W-1:0] next_seq_q;
  logic [SEQ_W-1:0] next_seq_d;
  logic [SEQ_W-1:0] acked_q;
  logic [SEQ_W-1:0] acked_d;
  logic [SEQ_W-1:0] oldest;
  logic [SEQ_W-1:0] outstanding;

  assign oldest = acked_q + SEQ_W'(1);
  assign outstanding = next_seq_q - oldest;

  // Replay requests
  logic [NAK_FIFO_DEPTH-1:0][SEQ_W-1:0] nak_fifo_q;
  logic [NAK_FIFO_DEPTH-1:0][SEQ_W-1:0] nak_fifo_d;
  logic [NAK_PTR_W-1:0] nak_count_q;
  logic [NAK_PTR_W-1:0] nak_count_d;
  logic gbn_q;
  logic gbn_d;
  logic [SEQ_W-1:0] gbn_ptr_q;
  logic [SEQ_W-1:0] gbn_ptr_d;
  logic timeout_pending_q;
  logic timeout_pending_d;
  logic [15:0] timer_q;
  logic [15:0] timer_d;
  logic [7:0] replay_count_q;
  logic [7:0] replay_count_d;
  logic [RENAK_W-1:0] count_age_q;
  logic [RENAK_W-1:0] count_age_d;
  logic count_open_q;
  logic count_open_d;
  logic resume_pass_q;
  logic resume_pass_d;
  logic [RENAK_W-1:0] count_interval;

  // Numbers resent in the last issue slots, newest first
  logic [RESEND_FILTER_MAX-1:0] resent_valid_q;
  logic [RESEND_FILTER_MAX-1:0][SEQ_W-1:0] resent_seq_q;
  logic [4:0] filter_slots;

  // Stage A: one beat a cycle, RAM access
  logic a_valid_q;
  kind_e a_kind_q;
  logic [BEAT_IDX_W-1:0] a_beat_q;
  logic [SEQ_W-1:0] a_seq_q;
  logic a_abort_q;
  cll_tx_flit_t flit_q;

  // Stage B: RAM data and the idle flit's control word
  logic b_valid_q;
  kind_e b_kind_q;
  logic [BEAT_IDX_W-1:0] b_beat_q;
  logic [SEQ_W-1:0] b_seq_q;
  logic [BEAT_BITS-1:0] b_data_q;

  logic fresh;
  assign fresh = link_ctrl_i.resume && link_ctrl_i.partner_fresh;

  // Flit mux
  logic slot_free;
  logic can_issue;
  logic nak_head_live;
  logic timer_replay;
  logic take_new;
  logic gbn_issue;
  kind_e issue_kind;
  logic [SEQ_W-1:0] issue_seq;
  logic issue_oldest;

  assign slot_free = !a_valid_q || (a_beat_q == LAST_BEAT);
  assign can_issue = slot_free && link_ctrl_i.active && !link_ctrl_i.flush &&
      !link_ctrl_i.resume && lane_room_i;
  assign nak_head_live = (nak_count_q != '0) && ((nak_fifo_q[0] - oldest) < outstanding);
  assign timer_replay = timeout_pending_q && (outstanding != '0);
  assign flit_ready_o = can_issue && !nak_head_live && !timer_replay && !gbn_q &&
      (outstanding < DEPTH_SEQ);
  assign take_new = flit_ready_o && flit_valid_i;
  assign gbn_issue = can_issue && !nak_head_live && !timer_replay && gbn_q;

  always_comb begin
    issue_kind = KIND_IDLE;
    issue_seq  = next_seq_q;
    if (nak_head_live) begin
      issue_kind = KIND_REPLAY;
      issue_seq  = nak_fifo_q[0];
    end else if (timer_replay) begin
      issue_kind = KIND_REPLAY;
      issue_seq  = oldest;
    end else if (gbn_q) begin
      issue_kind = KIND_REPLAY;
      issue_seq  = gbn_ptr_q;
    end else if (take_new) begin
      issue_kind = KIND_NEW;
    end
  end

  assign issue_oldest = can_issue && issue_kind == KIND_REPLAY && issue_seq == oldest;

  // Feedback checks against the window
  logic [SEQ_W-1:0] ack_step;
  logic ack_moves;
  logic ack_ahead;
  logic [SEQ_W-1:0] fb_oldest;
  logic [SEQ_W-1:0] fb_outstanding;
  logic [SEQ_W-1:0] nak_offset;
  logic fb_has_nak;
  logic nak_in_window;
  logic nak_ahead;
  logic [SEQ_W-1:0] resume_offset;
  logic resume_ok;

  assign ack_step = fb_i.ack - acked_q;
  assign ack_moves = fb_valid_i && (ack_step != '0) && (ack_step <= outstanding);
  assign ack_ahead = fb_valid_i && (ack_step > outstanding) && (ack_step < HALF_SEQ);
  assign fb_oldest = (ack_moves ? fb_i.ack : acked_q) + SEQ_W'(1);
  assign fb_outstanding = next_seq_q - fb_oldest;
  assign fb_has_nak = fb_valid_i && (fb_i.nak_seq != fb_i.ack);
  assign nak_offset = fb_i.nak_seq - fb_oldest;
  assign nak_in_window = nak_offset < fb_outstanding;
  assign nak_ahead = (nak_offset > fb_outstanding) && (nak_offset < HALF_SEQ);
  assign resume_offset = link_ctrl_i.resume_seq - oldest;
  assign resume_ok = resume_offset <= outstanding;

  // Resend filter, kept to one equality compare per slot because the
  // feedback reaches here late in the cycle
  logic resent_recently;

  assign filter_slots = resend_filter_slots(link_ctrl_i.width_log2);

  always_comb begin
    resent_recently = 1'b0;
    for (int unsigned i = 0; i < RESEND_FILTER_MAX; i++) begin
      resent_recently = resent_recently ||
          (5'(i) < filter_slots && resent_valid_q[i] && resent_seq_q[i] == fb_i.nak_seq);
    end
  end

  // Sequence and replay state update
  logic nak_push;
  logic nak_pop;
  logic timer_expired;
  logic replay_limit_hit;
  logic interval_resend;
  logic count_resend;
  logic proto_error;
  logic [7:0] discard_count;

  assign timer_expired = (cfg_i.replay_timeout != '0) && (outstanding != '0) &&
      link_ctrl_i.active && (timer_q >= cfg_i.replay_timeout - 16'd1);

  // Resends of the oldest flit count toward the limit at most once per re-NAK
  // interval (the register value plus three flit times), except timer replays.
  // While a go-back-N passes a receiver that misses the oldest flit, every copy
  // above it renews that NAK, and those repeats within one round trip say
  // nothing about a failed copy. Nothing counts during the go-back-N of a
  // resume, though the interval still restarts, because the partner NAKs every
  // missing number again at its own resume, and at a replay_limit of 0 each
  // resume would otherwise retrain again.
  assign interval_resend = issue_oldest && (count_open_q || (!nak_head_live && timer_replay));
  assign count_resend = interval_resend && !resume_pass_q;
  assign count_interval = renak_cycles(cfg_i.renak_interval, link_ctrl_i.width_log2);

  always_comb begin
    count_age_d  = (count_age_q == '1) ? count_age_q : count_age_q + RENAK_W'(1);
    count_open_d = count_open_q || (count_age_q >= count_interval);
    if (interval_resend) begin
      count_age_d  = '0;
      count_open_d = (cfg_i.renak_interval == '0);
    end
    if (ack_moves || link_ctrl_i.resume) begin
      count_age_d  = '1;
      count_open_d = 1'b1;
    end
  end

  always_comb begin
    next_seq_d = next_seq_q;
    acked_d = acked_q;
    gbn_d = gbn_q;
    gbn_ptr_d = gbn_ptr_q;
    timeout_pending_d = timeout_pending_q;
    replay_count_d = replay_count_q;
    resume_pass_d = resume_pass_q;
    replay_limit_hit = 1'b0;
    proto_error = ack_ahead;
    nak_push = 1'b0;
    nak_pop = can_issue && (nak_count_q != '0);

    // Issue
    if (can_issue && issue_kind == KIND_NEW) begin
      next_seq_d = next_seq_q + SEQ_W'(1);
    end
    if (can_issue && !nak_head_live && timer_replay) begin
      timeout_pending_d = 1'b0;
    end
    if (gbn_issue) begin
      gbn_ptr_d = gbn_ptr_q + SEQ_W'(1);
      gbn_d = (gbn_ptr_d != next_seq_q);
    end
    if (count_resend) begin
      if (replay_count_q >= cfg_i.replay_limit) begin
        replay_limit_hit = 1'b1;
        replay_count_d   = '0;
      end else begin
        replay_count_d = replay_count_q + 8'd1;
      end
    end

    // Cumulative ack
    if (ack_moves) begin
      acked_d = fb_i.ack;
      replay_count_d = '0;
      timeout_pending_d = 1'b0;
    end

    // NAK, checked against the window left after the ack
    if (fb_has_nak && fb_i.nak_gbn) begin
      if (nak_in_window) begin
        gbn_d = 1'b1;
        gbn_ptr_d = fb_i.nak_seq;
        resume_pass_d = 1'b0;
      end
      proto_error = proto_error || nak_ahead;
    end

    // A selective NAK at or past the next number comes from the NAK of a failed
    // flit that was not new data, so it is dropped without a count. One for a
    // number resent lately is most likely the receiver's copy of a NAK we have
    // answered, so it is dropped as well.
    if (fb_has_nak && !fb_i.nak_gbn) begin
      nak_push = nak_in_window && !resent_recently;
    end

    // A replay pointer the ack has passed restarts at the oldest flit
    if (gbn_d && ((gbn_ptr_d - (acked_d + SEQ_W'(1))) >= HALF_SEQ)) begin
      gbn_ptr_d = acked_d + SEQ_W'(1);
    end
    if (gbn_d && gbn_ptr_d == next_seq_d) begin
      gbn_d = 1'b0;
    end

    if (timer_expired) begin
      timeout_pending_d = 1'b1;
    end

    // Resume after retrain
    if (link_ctrl_i.resume && !link_ctrl_i.partner_fresh) begin
      timeout_pending_d = 1'b0;
      replay_count_d = '0;
      resume_pass_d = 1'b0;
      nak_push = 1'b0;
      if (resume_ok) begin
        acked_d = link_ctrl_i.resume_seq - SEQ_W'(1);
        gbn_d = (link_ctrl_i.resume_seq != next_seq_q);
        gbn_ptr_d = link_ctrl_i.resume_seq;
        resume_pass_d = 1'b1;
      end else begin
        proto_error = 1'b1;
      end
    end
    if (fresh) begin
      next_seq_d = '0;
      acked_d = '1;
      gbn_d = 1'b0;
      gbn_ptr_d = '0;
      timeout_pending_d = 1'b0;
      replay_count_d = '0;
      nak_push = 1'b0;
    end
    resume_pass_d = resume_pass_d && gbn_d;
  end

  // Selective NAK FIFO, dropped when full because a re-NAK will follow
  logic nak_room;

  always_comb begin
    nak_fifo_d  = nak_fifo_q;
    nak_count_d = nak_count_q;
    if (nak_pop) begin
      for (int unsigned i = 0; i + 1 < NAK_FIFO_DEPTH; i++) begin
        nak_fifo_d[i] = nak_fifo_q[i+1];
      end
      nak_count_d = nak_count_q - NAK_PTR_W'(1);
    end
    nak_room = nak_count_d < NAK_PTR_W'(NAK_FIFO_DEPTH);
    if (nak_push && nak_room) begin
      nak_fifo_d[nak_count_d] = fb_i.nak_seq;
      nak_count_d = nak_count_d + NAK_PTR_W'(1);
    end
    if (link_ctrl_i.resume) begin
      nak_count_d = '0;
    end
  end

  // Replay timer restarts when the ack moves or the oldest flit is resent
  always_comb begin
    timer_d = timer_q;
    if (outstanding == '0 || ack_moves || issue_oldest || timer_expired || link_ctrl_i.resume ||
        cfg_i.replay_timeout == '0) begin
      timer_d = '0;
    end else if (link_ctrl_i.active) begin
      timer_d = timer_q + 16'd1;
    end
  end

  assign issue_o = can_issue;

  // Discarded entries at a partner restart, saturated to the event width
  assign discard_count = (outstanding > SEQ_W'(255)) ? 8'd255 : outstanding[7:0];

  // Stage A: new flit image and RAM access
  cll_lcw_t new_lcw;
  logic [FLIT_BITS-1:0] new_image;
  logic [BEATS_PER_FLIT-1:0][BEAT_BITS-1:0] new_beats;
  logic ram_req;
  logic ram_we;
  logic [ROW_ADDR_W-1:0] ram_addr;
  logic [BEAT_BITS-1:0] ram_rdata;

  always_comb begin
    new_lcw = '0;
    new_lcw.is_data = 1'b1;
    new_lcw.seq = a_seq_q;
    new_lcw.slot_vc = flit_q.slot_vc;
    new_lcw.slot_count = flit_q.slot_count;
    new_lcw.slot_last = flit_q.slot_last;
    new_image = '0;
    new_image[PAYLOAD_BITS-1:0] = flit_q.payload;
    new_image[LCW_BYTE*8+:LCW_BITS] = new_lcw;
  end

  assign new_beats = new_image;
  // A new flit writes every beat even when flushed, because go-back-N after the
  // retrain reads its entry back whole. Only replay reads stop at the flush.
  assign ram_req = a_valid_q && ((a_kind_q == KIND_NEW) || (a_kind_q == KIND_REPLAY && !a_abort_q));
  assign ram_we = (a_kind_q == KIND_NEW);
  assign ram_addr = ROW_ADDR_W'((ROW_ADDR_W'(entry_of(
      a_seq_q
  )) * ROW_ADDR_W'(BEATS_PER_FLIT)) + ROW_ADDR_W'(a_beat_q));

  cll_ram_sp #(
      .WIDTH(BEAT_BITS),
      .DEPTH(ROWS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(new_beats[a_beat_q]),
      .rdata_o(ram_rdata)
  );

  // Stage B: beat out, with the control word of an idle flit
  logic mid_flit_q;
  logic b_send;
  logic b_last;
  logic [BEAT_BITS-1:0] b_data;
  cll_lcw_t b_lcw;
  cll_beat_t beat_d;

  assign b_send = b_valid_q && !link_ctrl_i.flush;
  assign b_last = (b_beat_q == LAST_BEAT);
  assign b_data = (b_kind_q == KIND_REPLAY) ? ram_rdata : b_data_q;

  always_comb begin
    b_lcw = b_data[LCW_OFFSET+:LCW_BITS];
    if (b_kind_q == KIND_IDLE) begin
      b_lcw = '0;
      b_lcw.seq = b_seq_q;
    end

    beat_d.first = (b_beat_q == '0);
    beat_d.last  = b_last;
    beat_d.data  = b_data;
    if (b_last) begin
      beat_d.data[LCW_OFFSET+:LCW_BITS] = b_lcw;
    end
  end

  // Events
  cll_tx_events_t events_d;

  always_comb begin
    events_d = '0;
    events_d.data_flit = b_send && b_last && (b_kind_q == KIND_NEW);
    events_d.idle_flit = b_send && b_last && (b_kind_q == KIND_IDLE);
    events_d.replay_flit = b_send && b_last && (b_kind_q == KIND_REPLAY);
    if (b_send && b_last && b_kind_q == KIND_NEW) begin
      events_d.slots = b_lcw.slot_count;
    end
    events_d.nak_rx = fb_has_nak && !fb_i.nak_gbn;
    events_d.gbn_rx = fb_has_nak && fb_i.nak_gbn;
    events_d.replay_timeout = timer_expired;
    events_d.proto_error = proto_error;
    events_d.replay_limit = replay_limit_hit;
    events_d.fresh_discard = fresh && (outstanding != '0);
    events_d.fresh_discard_count = fresh ? discard_count : 8'd0;
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q        <= '0;
      acked_q           <= '1;
      nak_fifo_q        <= '0;
      nak_count_q       <= '0;
      gbn_q             <= 1'b0;
      gbn_ptr_q         <= '0;
      timeout_pending_q <= 1'b0;
      timer_q           <= '0;
      replay_count_q    <= '0;
      count_age_q       <= '1;
      count_open_q      <= 1'b1;
      resume_pass_q     <= 1'b0;
      resent_valid_q    <= '0;
      resent_seq_q      <= '0;
      a_valid_q         <= 1'b0;
      a_kind_q          <= KIND_IDLE;
      a_beat_q          <= '0;
      a_seq_q           <= '0;
      a_abort_q         <= 1'b0;
      b_valid_q         <= 1'b0;
      b_kind_q          <= KIND_IDLE;
      b_beat_q          <= '0;
      b_seq_q           <= '0;
      mid_flit_q        <= 1'b0;
      retrain_req_o     <= 1'b0;
      events_o          <= '0;
    end else begin
      next_seq_q        <= next_seq_d;
      acked_q           <= acked_d;
      nak_fifo_q        <= nak_fifo_d;
      nak_count_q       <= nak_count_d;
      gbn_q             <= gbn_d;
      gbn_ptr_q         <= gbn_ptr_d;
      timeout_pending_q <= timeout_pending_d;
      timer_q           <= timer_d;
      replay_count_q    <= replay_count_d;
      count_age_q       <= count_age_d;
      count_open_q      <= count_open_d;
      resume_pass_q     <= resume_pass_d;

      // Resend history, emptied at resume because a flush may have dropped
      // the resends it holds
      if (link_ctrl_i.resume) begin
        resent_valid_q <= '0;
      end else if (can_issue) begin
        resent_valid_q <= {resent_valid_q[RESEND_FILTER_MAX-2:0], issue_kind == KIND_REPLAY};
        resent_seq_q   <= {resent_seq_q[RESEND_FILTER_MAX-2:0], issue_seq};
      end

      // Stage A; a new flit that is flushed still finishes its RAM writes
      if (can_issue) begin
        a_valid_q <= 1'b1;
        a_kind_q  <= issue_kind;
        a_beat_q  <= '0;
        a_seq_q   <= issue_seq;
        a_abort_q <= 1'b0;
      end else if (a_valid_q && a_beat_q != LAST_BEAT) begin
        a_beat_q  <= a_beat_q + BEAT_IDX_W'(1);
        a_abort_q <= a_abort_q || link_ctrl_i.flush;
      end else begin
        a_valid_q <= 1'b0;
      end
      if (fresh) begin
        a_abort_q <= 1'b1;
      end

      b_valid_q     <= a_valid_q && !a_abort_q && !link_ctrl_i.flush && !fresh;
      b_kind_q      <= a_kind_q;
      b_beat_q      <= a_beat_q;
      b_seq_q       <= a_seq_q;
      mid_flit_q    <= b_send && !b_last;
      retrain_req_o <= replay_limit_hit;
      events_o      <= events_d;
    end
  end

  // Wide data registers carry no reset
  always_ff @(posedge clk_i) begin
    if (take_new) begin
      flit_q <= flit_i;
    end
    b_data_q <= (a_kind_q == KIND_NEW) ? new_beats[a_beat_q] : '0;
  end

  // The beat leaves unregistered, so the CRC and FEC stage takes the RAM data
  // in the cycle it is read. That saves a cycle on every flit's way to the
  // lane FIFOs and one lane word of the queue that covers it.
  assign beat_valid_o = b_send;
  assign beat_o = beat_d;

  assign next_seq_o = next_seq_q;
  assign acked_o = acked_q;

  // Assertions
  `CLL_ASSERT_INIT(depth_power_of_two_a, REPLAY_DEPTH == (1 << IDX_W))
  `CLL_ASSERT_INIT(depth_range_a, REPLAY_DEPTH >= 32 && REPLAY_DEPTH <= 256)
  `CLL_ASSERT(window_bound_a, outstanding <= DEPTH_SEQ, clk_i, rst_ni)
  `CLL_ASSERT(issue_needs_room_a, !can_issue || lane_room_i, clk_i, rst_ni)
  `CLL_ASSERT(new_entry_free_a, !(can_issue && issue_kind == KIND_NEW) || outstanding < DEPTH_SEQ,
              clk_i, rst_ni)
  `CLL_ASSERT(replay_inside_window_a,
              !(can_issue && issue_kind == KIND_REPLAY) || ((issue_seq - oldest) < outstanding),
              clk_i, rst_ni)
  `CLL_ASSERT(replay_seq_matches_a,
              !(b_send && b_last && b_kind_q == KIND_REPLAY) || b_lcw.seq == b_seq_q, clk_i, rst_ni)
  `CLL_ASSERT(entry_freed_by_ack_a, (acked_d == acked_q) || ack_moves || link_ctrl_i.resume, clk_i,
              rst_ni)
  `CLL_ASSERT(
      feedback_fields_zero_a,
      !(b_send && b_last) || (b_lcw.ack == '0 && b_lcw.nak_seq == '0 && !b_lcw.nak_gbn && b_lcw.credit_vc == '0 && b_lcw.credit == '0),
      clk_i, rst_ni)
  `CLL_ASSERT(beats_back_to_back_a, !(mid_flit_q && !link_ctrl_i.flush) || b_send, clk_i, rst_ni)
  `CLL_ASSERT(nak_fifo_bound_a, nak_count_q <= NAK_PTR_W'(NAK_FIFO_DEPTH), clk_i, rst_ni)
  `CLL_ASSERT(count_rise_needs_resend_a, (replay_count_d <= replay_count_q) || count_resend, clk_i,
              rst_ni)
  `CLL_ASSERT(resume_pass_in_gbn_a, !resume_pass_q || gbn_q, clk_i, rst_ni)
  `CLL_ASSERT(resume_pass_set_at_resume_a, !resume_pass_d || resume_pass_q || link_ctrl_i.resume,
              clk_i, rst_ni)
  `CLL_ASSERT(resume_pass_uncounted_a,
              !resume_pass_q || (!replay_limit_hit && replay_count_d <= replay_count_q), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // Slot of the last resend of each number, kept apart from the filter
  localparam int unsigned SEQ_COUNT = 1 << SEQ_W;
  logic [31:0] slot_count_q;
  logic [31:0] resent_slot_q[SEQ_COUNT];
  logic [SEQ_COUNT-1:0] resent_known_q;
  logic selective_nak;
  logic nak_filtered;
  logic resent_in_window;
  logic nak_owed;
  logic [SEQ_W-1:0] newest_nak;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q   <= '0;
      resent_known_q <= '0;
    end else begin
      if (can_issue) begin
        slot_count_q <= slot_count_q + 32'd1;
      end
      if (link_ctrl_i.resume) begin
        resent_known_q <= '0;
      end else if (can_issue && issue_kind == KIND_REPLAY) begin
        resent_known_q[issue_seq] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (can_issue && issue_kind == KIND_REPLAY) begin
      resent_slot_q[issue_seq] <= slot_count_q;
    end
  end

  assign selective_nak = fb_has_nak && !fb_i.nak_gbn;
  assign nak_filtered = selective_nak && nak_in_window && resent_recently;
  assign resent_in_window = resent_known_q[fb_i.nak_seq] &&
      (slot_count_q - resent_slot_q[fb_i.nak_seq] <= 32'(filter_slots));
  assign nak_owed = selective_nak && nak_in_window && !resent_in_window && !link_ctrl_i.resume &&
      nak_room;
  assign newest_nak = nak_fifo_q[nak_count_q-NAK_PTR_W'(1)];

  `CLL_ASSERT(filtered_nak_resent_a, !nak_filtered || resent_in_window, clk_i, rst_ni)
  `CLL_ASSERT(resent_nak_dropped_a, !(selective_nak && resent_in_window) || !nak_push, clk_i,
              rst_ni)
  `CLL_ASSERT(unfiltered_nak_pushed_a, nak_owed |=> nak_count_q != '0, clk_i, rst_ni)
  `CLL_ASSERT(unfiltered_nak_last_a, nak_owed |=> newest_nak == $past(fb_i.nak_seq), clk_i, rst_ni)
`endif

endmodule
