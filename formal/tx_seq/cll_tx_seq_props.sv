// Port-level properties of cll_tx_seq with one beat per flit

module cll_tx_seq_props
  import cll_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH = 32,
    parameter int unsigned DATA_W = 16
) (
    input logic clk_i,

    input logic                   flit_valid_i,
    input logic [     DATA_W-1:0] payload_raw_i,
    input logic [ SLOT_CNT_W-1:0] slot_count_i,
    input logic [            2:0] slot_vc_i,
    input logic [ FLIT_SLOTS-1:0] slot_last_i,
    input logic                   fb_valid_i,
    input logic [      SEQ_W-1:0] fb_ack_i,
    input logic [      SEQ_W-1:0] fb_nak_seq_i,
    input logic                   fb_nak_gbn_i,
    input logic                   lane_room_i,
    input logic                   retrain_raw_i,
    input logic                   resume_raw_i,
    input logic                   fresh_raw_i,
    input logic [      SEQ_W-1:0] resume_seq_i,
    input logic [            5:0] replay_timeout_i,
    input logic [            2:0] replay_limit_i,
    input logic [            5:0] renak_interval_i,
    input logic [WIDTH_LOG_W-1:0] width_pick_i
);

  localparam logic [SEQ_W-1:0] DEPTH_SEQ = SEQ_W'(REPLAY_DEPTH);
  localparam int unsigned LCW_OFFSET = LCW_BYTE * 8 - (BEATS_PER_FLIT - 1) * BEAT_BITS;

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Watched sequence number and the flit the packer gave for it
  logic [SEQ_W-1:0] watched_q;
  logic [5:0] timeout_q;
  logic [2:0] limit_q;
  logic [5:0] renak_q;

  // Register settings are taken in reset and held
  always_ff @(posedge clk_i) begin
    watched_q <= watched_q;
    timeout_q <= rst_n ? timeout_q : replay_timeout_i;
    limit_q   <= rst_n ? limit_q : replay_limit_i;
    renak_q   <= rst_n ? renak_q : renak_interval_i;
  end

  // Link control: a retrain drops active with a flush pulse, and active
  // returns with a resume pulse at least three cycles later, as after training.
  // The trained width changes only at a resume.
  logic active_q = 1'b0;
  logic [WIDTH_LOG_W-1:0] width_q;
  logic [1:0] idle_count_q = '0;
  cll_link_ctrl_t link_ctrl;
  logic flush;
  logic resume;
  logic fresh;

  assign flush  = active_q && retrain_raw_i;
  assign resume = !active_q && idle_count_q == 2'd3 && resume_raw_i;
  assign fresh  = resume && fresh_raw_i;

  always_comb begin
    link_ctrl = '0;
    link_ctrl.active = (active_q && !flush) || resume;
    link_ctrl.flush = flush;
    link_ctrl.resume = resume;
    link_ctrl.resume_seq = resume_seq_i;
    link_ctrl.partner_fresh = fresh;
    link_ctrl.width_log2 = resume ? width_pick_i : width_q;
  end

  always_ff @(posedge clk_i) begin
    width_q <= rst_n ? link_ctrl.width_log2 : width_pick_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      idle_count_q <= '0;
    end else begin
      active_q <= link_ctrl.active;
      if (link_ctrl.active) begin
        idle_count_q <= '0;
      end else if (idle_count_q != 2'd3) begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  cll_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.replay_timeout = 16'(timeout_q);
    cfg.replay_limit = 8'(limit_q);
    cfg.renak_interval = 16'(renak_q);
  end

  // Lane adapter room is a free input
  logic issue;
  logic beat_valid;
  cll_beat_t beat;
  logic flit_ready;
  logic retrain_req;
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] acked;
  cll_tx_events_t events;
  cll_feedback_t fb;

  always_comb begin
    fb = '0;
    fb.ack = fb_ack_i;
    fb.nak_seq = fb_nak_seq_i;
    fb.nak_gbn = fb_nak_gbn_i;
  end

  // The payload is DATA_W free bits, half at each end of the payload so a
  // beat or byte mix-up shows, and zero elsewhere to keep the replay RAM small
  cll_tx_flit_t flit;

  always_comb begin
    flit = '0;
    flit.payload[DATA_W/2-1:0] = payload_raw_i[DATA_W/2-1:0];
    flit.payload[PAYLOAD_BITS-1-:DATA_W/2] = payload_raw_i[DATA_W-1:DATA_W/2];
    flit.slot_count = slot_count_i;
    flit.slot_vc = slot_vc_i;
    flit.slot_last = slot_last_i;
  end

  cll_tx_seq #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .link_ctrl_i  (link_ctrl),
      .flit_valid_i (flit_valid_i),
      .flit_i       (flit),
      .flit_ready_o (flit_ready),
      .fb_valid_i   (fb_valid_i),
      .fb_i         (fb),
      .lane_room_i  (lane_room_i),
      .issue_o      (issue),
      .beat_valid_o (beat_valid),
      .beat_o       (beat),
      .retrain_req_o(retrain_req),
      .next_seq_o   (next_seq),
      .acked_o      (acked),
      .events_o     (events)
  );

  // Output flit fields
  cll_lcw_t out_lcw;
  logic out_data;
  logic take;

  assign out_lcw = beat.data[LCW_OFFSET+:LCW_BITS];
  assign out_data = beat_valid && out_lcw.is_data;
  assign take = flit_valid_i && flit_ready;

  // Tracking: issue decisions leave the port two cycles later
  localparam int unsigned LAG = 2;

  logic [LAG-1:0][SEQ_W-1:0] acked_pipe_q = '1;
  logic [LAG-1:0][SEQ_W-1:0] next_pipe_q = '0;
  logic [LAG-1:0] issued_pipe_q = '0;
  logic last_fb_valid_q = 1'b0;
  logic [SEQ_W-1:0] last_fb_ack_q;
  logic [SEQ_W-1:0] last_acked_q = '1;
  logic [SEQ_W-1:0] last_next_q = '0;
  logic last_take_q = 1'b0;
  logic last_flush_q = 1'b0;
  logic last_resume_q = 1'b0;
  logic last_fresh_q = 1'b0;
  logic [SEQ_W-1:0] last_resume_seq_q = '0;
  logic watched_taken_q = 1'b0;
  cll_tx_flit_t watched_flit_q;

  // Acks seen for the watched number since it was last taken
  logic watched_covered_q = 1'b0;

  // Selective NAK for the watched number waiting in the NAK FIFO. The FIFO
  // count follows the rules of the interface: one entry leaves at every flit
  // slot, a NAK is pushed after that pop and dropped when the FIFO is full.
  localparam int unsigned NAK_FIFO_DEPTH = 4;
  localparam logic [2:0] NAK_SLOTS = 3'(NAK_FIFO_DEPTH);

  logic [2:0] nak_fill_q = '0;
  logic watched_nak_q = 1'b0;
  logic [2:0] nak_slots_q = '0;
  logic [2:0] nak_slots_last_q = '0;

  // Derived window checks
  logic [SEQ_W-1:0] outstanding;
  logic [SEQ_W-1:0] issue_offset;
  logic [SEQ_W-1:0] issue_window;
  logic [SEQ_W-1:0] ack_step;
  logic [SEQ_W-1:0] ack_room;
  logic ack_source;
  logic payload_match;
  logic fields_zero;

  assign outstanding = next_seq - (acked + 1'b1);
  assign issue_offset = out_lcw.seq - (acked_pipe_q[LAG-1] + 1'b1);
  assign issue_window = next_pipe_q[LAG-1] - (acked_pipe_q[LAG-1] + 1'b1);
  assign ack_step = acked - last_acked_q;
  assign ack_room = last_next_q - last_acked_q;
  assign ack_source = (last_fb_valid_q && last_fb_ack_q == acked) ||
      (last_resume_q && last_resume_seq_q - 1'b1 == acked) || (last_fresh_q && acked == '1);
  assign payload_match = beat.data[PAYLOAD_BITS-1:0] == watched_flit_q.payload &&
      out_lcw.slot_count == watched_flit_q.slot_count &&
      out_lcw.slot_vc == watched_flit_q.slot_vc && out_lcw.slot_last == watched_flit_q.slot_last;

  // Window membership of the watched number, now and a cycle ago
  logic [SEQ_W-1:0] watched_offset;
  logic [SEQ_W-1:0] last_watched_offset;
  logic watched_in_window;
  logic last_watched_in_window;
  logic watched_freed;
  logic watched_acked_now;

  assign watched_offset = watched_q - (acked + 1'b1);
  assign last_watched_offset = watched_q - (last_acked_q + 1'b1);
  assign watched_in_window = watched_offset < outstanding;
  assign last_watched_in_window = last_watched_offset < (last_next_q - (last_acked_q + 1'b1));
  assign watched_freed = last_watched_in_window && !watched_in_window && !last_fresh_q;

  // An ack covers the watched number when it lies from that number up to the
  // last number sent, and a resume point counts as an ack of the number below
  assign watched_acked_now = watched_in_window && !fresh &&
      ((fb_valid_i && (fb_ack_i - watched_q) < (next_seq - watched_q)) ||
       (resume && (resume_seq_i - 1'b1 - watched_q) < (next_seq - watched_q)));

  // NAK FIFO model, with the NAK measured against the window left after the ack
  logic [SEQ_W-1:0] fb_step;
  logic fb_ack_moves;
  logic [SEQ_W-1:0] fb_oldest;
  logic nak_taken;
  logic [2:0] nak_fill_popped;
  logic nak_pushed;
  logic [2:0] nak_fill_next;
  logic watched_nak_push;
  logic watched_replayed;
  logic nak_cancel;

  assign fb_step = fb_ack_i - acked;
  assign fb_ack_moves = fb_valid_i && fb_step != '0 && fb_step <= outstanding;
  assign fb_oldest = (fb_ack_moves ? fb_ack_i : acked) + 1'b1;
  assign nak_taken = fb_valid_i && !fb_nak_gbn_i && fb_nak_seq_i != fb_ack_i &&
      (fb_nak_seq_i - fb_oldest) < (next_seq - fb_oldest) && !resume;
  assign nak_fill_popped = nak_fill_q - 3'(issue && nak_fill_q != '0);
  assign nak_pushed = nak_taken && nak_fill_popped < NAK_SLOTS;
  assign nak_fill_next = resume ? '0 : nak_fill_popped + 3'(nak_pushed);
  assign watched_nak_push = nak_pushed && fb_nak_seq_i == watched_q;
  assign watched_replayed = out_data && out_lcw.seq == watched_q;
  assign nak_cancel = flush || resume || !link_ctrl.active || !watched_in_window;

  // Resend filter: a selective NAK for a number resent in the last W issue
  // slots before its cycle is dropped. The kind of a flit shows in the events
  // a cycle after its beat, three cycles after the issue, so a watched NAK is
  // checked against the resends three cycles after it came.
  localparam int unsigned KIND_LAG = 3;

  function automatic logic [7:0] filter_slots(input logic [WIDTH_LOG_W-1:0] width_log2);
    case (width_log2)
      2'd0: return 8'd12;
      2'd1: return 8'd14;
      2'd2: return 8'd16;
      default: return 8'd20;
    endcase
  endfunction

  logic [7:0] issue_total_q = '0;
  logic [KIND_LAG-1:0] issue_pipe_q = '0;
  logic [KIND_LAG-1:0][7:0] issue_index_pipe_q;
  logic [SEQ_W-1:0] beat_seq_q;
  logic beat_data_q = 1'b0;
  logic resend_known_q = 1'b0;
  logic [7:0] resend_index_q;
  logic [KIND_LAG-1:0] push_pipe_q = '0;
  logic [KIND_LAG-1:0][7:0] push_total_pipe_q;
  logic watched_resend_seen;
  logic watched_filtered;

  assign watched_resend_seen = issue_pipe_q[KIND_LAG-1] && events.replay_flit && beat_data_q &&
      beat_seq_q == watched_q;
  assign watched_filtered = push_pipe_q[KIND_LAG-1] && resend_known_q &&
      (push_total_pipe_q[KIND_LAG-1] - resend_index_q) < filter_slots(
      width_q
  );

  assign fields_zero = out_lcw.ack == '0 && out_lcw.nak_seq == '0 && !out_lcw.nak_gbn &&
      out_lcw.credit == '0 && out_lcw.credit_vc == '0;

  // Tracking starts once the unit has been reset
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      acked_pipe_q <= {acked_pipe_q[LAG-2:0], acked};
      next_pipe_q <= {next_pipe_q[LAG-2:0], next_seq};
      issued_pipe_q <= {issued_pipe_q[LAG-2:0], issue && lane_room_i};
      last_fb_valid_q <= fb_valid_i;
      last_fb_ack_q <= fb_ack_i;
      last_acked_q <= acked;
      last_next_q <= next_seq;
      last_take_q <= take;
      last_flush_q <= flush;
      last_resume_q <= resume;
      last_fresh_q <= fresh;
      last_resume_seq_q <= resume_seq_i;

      if (take && next_seq == watched_q) begin
        watched_taken_q <= 1'b1;
        watched_flit_q  <= flit;
      end

      if (watched_acked_now) begin
        watched_covered_q <= 1'b1;
      end
      if (take && next_seq == watched_q) begin
        watched_covered_q <= 1'b0;
      end

      issue_total_q <= issue_total_q + 8'(issue);
      issue_pipe_q <= {issue_pipe_q[KIND_LAG-2:0], issue};
      issue_index_pipe_q <= {issue_index_pipe_q[KIND_LAG-2:0], issue_total_q + 8'd1};
      beat_seq_q <= out_lcw.seq;
      beat_data_q <= out_data;
      if (resume) begin
        resend_known_q <= 1'b0;
      end else if (watched_resend_seen) begin
        resend_known_q <= 1'b1;
        resend_index_q <= issue_index_pipe_q[KIND_LAG-1];
      end
      push_pipe_q <= {push_pipe_q[KIND_LAG-2:0], watched_nak_push && !watched_nak_q};
      push_total_pipe_q <= {push_total_pipe_q[KIND_LAG-2:0], issue_total_q};

      nak_fill_q <= nak_fill_next;
      nak_slots_last_q <= nak_slots_q;
      if (watched_nak_q && issue) begin
        nak_slots_q <= (nak_slots_q == '1) ? nak_slots_q : nak_slots_q + 1'b1;
      end
      if (watched_nak_push && !watched_nak_q) begin
        watched_nak_q <= 1'b1;
        nak_slots_q   <= '0;
      end
      if (watched_nak_q && (watched_replayed || nak_cancel || watched_filtered)) begin
        watched_nak_q <= 1'b0;
      end

      if (fresh) begin
        watched_taken_q   <= 1'b0;
        watched_covered_q <= 1'b0;
      end
    end
  end

`ifdef FORMAL

  always_comb begin
    if (rst_n) begin
      // The unacknowledged flits never exceed REPLAY_DEPTH
      window_bound_a : assert (outstanding <= DEPTH_SEQ);

      // The ack moves only to a number received as an ack or a resume point,
      // and never past the last number sent
      if (acked != last_acked_q) begin
        ack_from_partner_a : assert (ack_source);
        ack_within_sent_a : assert (last_fresh_q || ack_step < ack_room);
      end

      // A data flit leaves only if it was sent and not acknowledged at issue
      if (out_data) begin
        sent_not_acked_a : assert (issue_offset <= issue_window);
      end

      // Every copy of the watched flit carries what the packer gave for it
      if (out_data && out_lcw.seq == watched_q) begin
        resend_same_payload_a : assert (watched_taken_q && payload_match);
      end

      // A new flit takes the next number, one at a time
      if (!last_fresh_q) begin
        next_seq_step_a : assert (next_seq == last_next_q + SEQ_W'(last_take_q));
      end

      // Every flit leaves its feedback fields at zero for the control fill
      if (beat_valid) begin
        fields_left_zero_a : assert (fields_zero && beat.first && beat.last);
      end

      // Every flit was issued with lane room
      if (beat_valid) begin
        issued_with_room_a : assert (issued_pipe_q[LAG-1]);
      end

      // Nothing leaves while the link is inactive
      if (beat_valid) begin
        sent_while_active_a : assert (active_q);
      end

      // An entry leaves the window only once an ack covering it has come
      if (watched_freed) begin
        freed_by_covering_ack_a : assert (watched_covered_q);
      end

      // A selective NAK that enters the FIFO, and is not dropped by the resend
      // filter, is replayed within its four flit slots, the beat leaving two
      // cycles after the slot, unless the link leaves active or an ack covers
      // the flit first
      if (watched_nak_q && nak_slots_last_q >= NAK_SLOTS && !nak_cancel) begin
        nak_replay_bound_a : assert (watched_replayed);
      end
    end
  end

`else

  int unsigned fail_count[11];
  int unsigned hit_count [11];

  window_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) outstanding <= DEPTH_SEQ)
  else fail_count[0]++;

  ack_from_partner_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) acked != last_acked_q |-> ack_source)
  else fail_count[1]++;

  ack_within_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      acked != last_acked_q && !last_fresh_q |-> ack_step < ack_room)
  else fail_count[2]++;

  sent_not_acked_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) out_data |-> (out_lcw.seq - ($past(
      acked, LAG
  ) + 1'b1)) <= ($past(
      next_seq, LAG
  ) - ($past(
      acked, LAG
  ) + 1'b1)))
  else fail_count[3]++;

  resend_same_payload_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      out_data && out_lcw.seq == watched_q |-> watched_taken_q && payload_match)
  else fail_count[4]++;

  next_seq_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !fresh |=> next_seq == $past(
      next_seq
  ) + SEQ_W'($past(
      take
  )))
  else fail_count[5]++;

  fields_left_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      beat_valid |-> fields_zero && beat.first && beat.last)
  else fail_count[6]++;

  issued_with_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) beat_valid |-> $past(
      issue && lane_room_i, LAG
  ))
  else fail_count[7]++;

  sent_while_active_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) beat_valid |-> active_q)
  else fail_count[8]++;

  freed_by_covering_ack_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_in_window && !fresh ##1 !watched_in_window |-> watched_covered_q)
  else fail_count[9]++;

  nak_replay_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_nak_q && nak_slots_last_q >= NAK_SLOTS && !nak_cancel |-> watched_replayed)
  else fail_count[10]++;

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (outstanding > SEQ_W'(REPLAY_DEPTH - 2)) hit_count[0]++;
      if (acked != last_acked_q) hit_count[1]++;
      if (acked != last_acked_q && !last_fresh_q) hit_count[2]++;
      if (out_data && events.replay_flit) hit_count[3]++;
      if (out_data && out_lcw.seq == watched_q && watched_taken_q) hit_count[4]++;
      if (take) hit_count[5]++;
      if (beat_valid) hit_count[6]++;
      if (beat_valid && !$past(lane_room_i)) hit_count[7]++;
      if (last_flush_q) hit_count[8]++;
      if (watched_freed) hit_count[9]++;
      if (watched_nak_q && watched_replayed && nak_slots_last_q != 0) hit_count[10]++;
    end
  end

`endif

endmodule
