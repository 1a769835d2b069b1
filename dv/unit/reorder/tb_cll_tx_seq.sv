// Small sequencer testbench: window, ack, NAK, go-back-N, timer, lane room and idle numbering

module tb_cll_tx_seq
  import cll_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH = 32
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = !clk;

  cll_cfg_t cfg;
  cll_link_ctrl_t link_ctrl;
  logic flit_valid;
  cll_tx_flit_t flit;
  logic flit_ready;
  logic fb_valid;
  cll_feedback_t fb;
  logic beat_valid;
  cll_beat_t beat;
  logic lane_room;
  logic issue;
  logic retrain_req;
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] acked;
  cll_tx_events_t events;

  cll_tx_seq #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .link_ctrl_i  (link_ctrl),
      .flit_valid_i (flit_valid),
      .flit_i       (flit),
      .flit_ready_o (flit_ready),
      .fb_valid_i   (fb_valid),
      .fb_i         (fb),
      .lane_room_i  (lane_room),
      .issue_o      (issue),
      .beat_valid_o (beat_valid),
      .beat_o       (beat),
      .retrain_req_o(retrain_req),
      .next_seq_o   (next_seq),
      .acked_o      (acked),
      .events_o     (events)
  );

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // +max_errors=N shows more than the first 19 errors
  int unsigned max_errors = 20;
  initial void'($value$plusargs("max_errors=%d", max_errors));

  task automatic fail(input string msg);
    errors++;
    if (errors < max_errors) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // Packer model: flit k carries tag k in its first payload word
  int unsigned tag = 0;
  always @(posedge clk) begin
    if (rst_n && flit_valid && flit_ready) tag <= tag + 1;
  end
  always_comb begin
    flit = '0;
    flit.payload[31:0] = tag;
    flit.slot_count = 4'd14;
    flit.slot_vc = 3'd2;
  end

  // Lane adapter model: room is given or withheld by the test
  always @(posedge clk) begin
    if (rst_n && issue && !lane_room) fail("flit issued without lane room");
  end

  // Flit monitor
  typedef struct {
    bit is_data;
    int unsigned seq;
    int unsigned tag;
    longint unsigned at;
    int unsigned slot;
  } flit_rec_t;
  flit_rec_t flits[$];
  int unsigned tag_of_seq[SEQ_SPACE];
  int unsigned beat_index = 0;
  int unsigned cur_tag;
  int unsigned line_flits = 0;  // flits on the line since reset, the slot of each
  // A flush cuts the flit on the line; the units after the mux drop it
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index = 0;
      line_flits = 0;
    end else if (link_ctrl.flush) begin
      beat_index = 0;
    end else if (beat_valid) begin
      if (beat.first != (beat_index == 0)) fail("first flag out of place");
      if (beat.first) cur_tag = beat.data[31:0];
      if (beat.last != (beat_index == BEATS_PER_FLIT - 1)) fail("last flag out of place");
      if (beat.last) begin
        flit_rec_t rec;
        cll_lcw_t  lcw;
        lcw = beat.data[LCW_BYTE*8-(BEATS_PER_FLIT-1)*BEAT_BITS+:LCW_BITS];
        rec.is_data = lcw.is_data;
        rec.seq = lcw.seq;
        rec.tag = cur_tag;
        rec.at = cycle;
        rec.slot = line_flits;
        line_flits++;
        if (lcw.ack != 0 || lcw.nak_seq != 0 || lcw.nak_gbn || lcw.credit_vc != 0 ||
            lcw.credit != 0)
          fail("feedback fields not left at zero for the control fill");
        if (lcw.is_data && lcw.slot_count != 4'd14) fail("slot map lost");
        if (!lcw.is_data && (lcw.slot_count != 0 || cur_tag != 0)) fail("idle flit not empty");
        flits.push_back(rec);
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
  end

  // Flit events against the flits that left, counted even when a flush drops them later.
  // The events come one cycle after the beat, so they are held against the line
  // counts of the cycle before.
  int unsigned line_new = 0;
  int unsigned line_replay = 0;
  int unsigned line_idle = 0;
  int unsigned line_slots = 0;
  int unsigned event_new = 0;
  int unsigned event_replay = 0;
  int unsigned event_idle = 0;
  int unsigned event_slots = 0;
  int unsigned seen_new = 0;
  int unsigned seen_replay = 0;
  int unsigned seen_idle = 0;
  int unsigned seen_slots = 0;
  bit sent_before[SEQ_SPACE];

  always @(posedge clk) begin
    seen_new = line_new;
    seen_replay = line_replay;
    seen_idle = line_idle;
    seen_slots = line_slots;
    if (rst_n && link_ctrl.resume && link_ctrl.partner_fresh) begin
      foreach (sent_before[i]) sent_before[i] = 1'b0;
    end
    if (rst_n && beat_valid && beat.last) begin
      cll_lcw_t lcw;
      lcw = beat.data[LCW_BYTE*8-(BEATS_PER_FLIT-1)*BEAT_BITS+:LCW_BITS];
      if (!lcw.is_data) begin
        line_idle++;
      end else if (sent_before[lcw.seq]) begin
        line_replay++;
      end else begin
        line_new++;
        line_slots += lcw.slot_count;
        sent_before[lcw.seq] = 1'b1;
      end
    end
    if (rst_n) begin
      event_new += events.data_flit;
      event_replay += events.replay_flit;
      event_idle += events.idle_flit;
      event_slots += events.slots;
    end
  end

  task automatic cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic send_fb(input int unsigned ack, input int unsigned nak_seq, input bit gbn);
    fb = '0;
    fb.ack = SEQ_W'(ack);
    fb.nak_seq = SEQ_W'(nak_seq);
    fb.nak_gbn = gbn;
    fb_valid = 1'b1;
    @(negedge clk);
    fb_valid = 1'b0;
  endtask

  task automatic retrain(input int unsigned resume_seq, input bit fresh);
    link_ctrl.active = 1'b0;
    link_ctrl.flush  = 1'b1;
    @(negedge clk);
    link_ctrl.flush = 1'b0;
    cycles(10);
    flits.delete();
    link_ctrl.active = 1'b1;
    link_ctrl.resume = 1'b1;
    link_ctrl.resume_seq = SEQ_W'(resume_seq);
    link_ctrl.partner_fresh = fresh;
    @(negedge clk);
    link_ctrl.resume = 1'b0;
    link_ctrl.partner_fresh = 1'b0;
  endtask

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input string name, input int unsigned e0);
    if (errors == e0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Resend filter and replay count. Each case starts from reset with a full
  // window of new flits 0 to REPLAY_DEPTH-1, and lane room given one issue slot
  // at a time, so that every NAK arrives at a known slot distance from the
  // resend it follows. Distance k means the resend is the k-th latest slot
  // issued before the NAK's cycle.
  localparam int unsigned LANE_GBPS = 64;
  localparam int unsigned CORE_MHZ = 360;
  localparam int unsigned FULL_WIDTH_LOG2 = $clog2(MAX_LANES);
  // The specification's least round trip after a resend: 400 ns from the
  // sender's transmit port back to its receive port, and 17 cycles more inside
  // the sender
  localparam int unsigned ROUND_TRIP_CYCLES = 400 * CORE_MHZ / 1000 + 17;
  // Cycles held beyond the interval by the age counter and its flag
  localparam int unsigned COUNT_EXTRA = 2;
  // Reset value of RENAK_INTERVAL
  localparam int unsigned RENAK_RESET = 200;

  int unsigned issued = 0;
  longint unsigned issue_at[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      issued = 0;
      issue_at.delete();
    end else if (issue) begin
      issued++;
      issue_at.push_back(cycle);
    end
  end

  int unsigned count_nak_rx = 0;
  int unsigned count_gbn_rx = 0;
  int unsigned count_proto = 0;
  int unsigned count_retrain = 0;
  int unsigned count_timeout = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      count_nak_rx += events.nak_rx;
      count_gbn_rx += events.gbn_rx;
      count_proto += events.proto_error;
      count_retrain += retrain_req;
      count_timeout += events.replay_timeout;
    end
  end

  // Resend filter window W in issue slots, by trained width
  function automatic int unsigned filter_slots(input int unsigned width_log2);
    case (width_log2)
      0: return 12;
      1: return 14;
      2: return 16;
      default: return 20;
    endcase
  endfunction

  // Three flits over the trained width in core cycles, rounded up
  function automatic int unsigned three_flit_times(input int unsigned width_log2);
    int unsigned lanes = 1 << width_log2;
    return (3 * FLIT_BITS * CORE_MHZ + 1000 * LANE_GBPS * lanes - 1) / (1000 * LANE_GBPS * lanes);
  endfunction

  // Whole flit times of the trained width in a span of core cycles
  function automatic int unsigned flit_times(input int unsigned span,
                                             input int unsigned width_log2);
    return span * 1000 * LANE_GBPS * (1 << width_log2) / (FLIT_BITS * CORE_MHZ);
  endfunction

  // Lets exactly n more flits issue, then withholds lane room
  task automatic issue_slots(input int unsigned n);
    int unsigned target = issued + n;
    int unsigned waited = 0;
    while (issued < target && waited < 4 * (n + 4) * BEATS_PER_FLIT) begin
      lane_room = 1'b1;
      @(negedge clk);
      waited++;
    end
    lane_room = 1'b0;
    if (issued != target)
      fail($sformatf("%0d of %0d flits issued with lane room", issued + n - target, n));
    // Let the last flit reach the line
    cycles(BEATS_PER_FLIT + 2);
  endtask

  task automatic restart(input int unsigned width_log2);
    rst_n = 1'b0;
    cfg = '0;
    link_ctrl = '0;
    fb_valid = 1'b0;
    flit_valid = 1'b0;
    lane_room = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    cycles(2);
    flits.delete();
    link_ctrl.active = 1'b1;
    link_ctrl.width_log2 = WIDTH_LOG_W'(width_log2);
    flit_valid = 1'b1;
    issue_slots(REPLAY_DEPTH + 2);
    if (issued != line_flits) fail("issue pulses and flits on the line differ");
  endtask

  // The flit of the last slot issued must be a resend of seq
  task automatic last_slot_resends(input string label, input int unsigned seq,
                                   output int unsigned slot);
    slot = 0;
    if (flits.size() == 0 || !flits[$].is_data || flits[$].seq != seq) begin
      fail($sformatf("%s: slot after the NAK does not resend %0d", label, seq));
    end else begin
      slot = flits[$].slot;
      if (slot != issued - 1) fail($sformatf("%s: resend not in the last slot", label));
    end
  endtask

  // Resends of seq among the flits from index first on
  function automatic int unsigned resends_of(input int unsigned seq, input int unsigned first);
    int unsigned n = 0;
    foreach (flits[i]) if (i >= first && flits[i].is_data && flits[i].seq == seq) n++;
    return n;
  endfunction

  // Slot of the latest resend of seq
  function automatic int unsigned last_resend_slot(input int unsigned seq);
    int unsigned slot = 0;
    foreach (flits[i]) if (flits[i].is_data && flits[i].seq == seq) slot = flits[i].slot;
    return slot;
  endfunction

  // Data flits from index first on must be from_seq to REPLAY_DEPTH-1 in order
  task automatic check_pass(input string label, input int unsigned first,
                            input int unsigned from_seq);
    int unsigned next = from_seq;
    for (int unsigned i = first; i < flits.size(); i++) begin
      if (flits[i].is_data) begin
        if (flits[i].seq != next) begin
          fail($sformatf("%s: resent %0d, expected %0d", label, flits[i].seq, next));
          return;
        end
        next++;
      end
    end
    // New flits may follow once a resume has freed entries
    if (next < REPLAY_DEPTH) fail($sformatf("%s: go-back-N stopped at %0d", label, next));
  endtask

  // A selective NAK of seq, then its resend in the next slot
  task automatic nak_and_resend(input string label, input int unsigned seq,
                                output int unsigned slot);
    send_fb(1023, seq, 1'b0);
    cycles(6);
    issue_slots(1);
    last_slot_resends(label, seq, slot);
  endtask

  // A selective NAK of seq that arrives with the resend at slot distance k,
  // then observe slots: one resend if it is acted on, none if it is filtered.
  // It is counted as received and never as a protocol error.
  task automatic nak_at_distance(input string label, input int unsigned seq,
                                 input int unsigned slot, input int unsigned k, input bit acted,
                                 input int unsigned observe = 20);
    int unsigned nak_before;
    int unsigned proto_before;
    int unsigned first;
    if (issued - slot > k) begin
      fail($sformatf("%s: already %0d slots past the resend", label, issued - slot));
      return;
    end
    issue_slots(k - (issued - slot));
    nak_before = count_nak_rx;
    proto_before = count_proto;
    first = flits.size();
    send_fb(1023, seq, 1'b0);
    cycles(6);
    issue_slots(observe);
    if (resends_of(seq, first) != (acted ? 1 : 0))
      fail($sformatf(
           "%s: NAK of %0d at slot distance %0d gave %0d resends, expected %0d",
           label,
           seq,
           k,
           resends_of(
               seq, first
           ),
           acted ? 1 : 0
           ));
    if (count_nak_rx - nak_before != 1) fail($sformatf("%s: NAK not counted as received", label));
    if (count_proto != proto_before) fail($sformatf("%s: NAK counted as a protocol error", label));
  endtask

  // A NAK of a number resent within the window, for a NAK, by the replay timer
  // or by a go-back-N, is dropped, at every width of the build
  task automatic test_filter_copy();
    int unsigned e0 = errors;
    int unsigned slot;
    int unsigned first;
    int unsigned proto_before = count_proto;
    int unsigned timeouts_before;
    for (int unsigned width_log2 = 0; width_log2 <= FULL_WIDTH_LOG2; width_log2++) begin
      string label = $sformatf("filter_copy x%0d", 1 << width_log2);
      int unsigned distances[4] = '{1, 6, 10, filter_slots(width_log2)};
      foreach (distances[d]) begin
        restart(width_log2);
        nak_and_resend(label, 5, slot);
        nak_at_distance(label, 5, slot, distances[d], 1'b0);
      end

      restart(width_log2);
      cfg.replay_timeout = 16'd200;
      timeouts_before = count_timeout;
      while (count_timeout == timeouts_before && issue_at[$] + 400 > cycle) @(negedge clk);
      if (count_timeout == timeouts_before) fail($sformatf("%s: no replay timeout", label));
      cfg.replay_timeout = 16'hFFFF;
      issue_slots(1);
      last_slot_resends({label, " timer"}, 0, slot);
      nak_at_distance({label, " timer"}, 0, slot, filter_slots(width_log2), 1'b0);

      // The filtered NAK of 5 leaves the go-back-N pass in order
      restart(width_log2);
      send_fb(1023, 2, 1'b1);
      cycles(6);
      issue_slots(4);
      last_slot_resends({label, " go-back-N"}, 5, slot);
      issue_slots(5);
      first = flits.size();
      send_fb(1023, 5, 1'b0);
      cycles(6);
      issue_slots(REPLAY_DEPTH);
      check_pass({label, " go-back-N"}, first, 11);
    end
    if (count_proto != proto_before) fail("filter_copy: protocol error counted");
    check("filter_copy", e0);
  endtask

  // Just past the window, in the resend's own cycle, and after a resume the NAK
  // is acted on
  task automatic test_filter_edge();
    int unsigned e0 = errors;
    int unsigned slot;
    int unsigned first;
    for (int unsigned width_log2 = 0; width_log2 <= FULL_WIDTH_LOG2; width_log2++) begin
      string label = $sformatf("filter_edge x%0d", 1 << width_log2);
      for (int unsigned k = 1; k <= 2; k++) begin
        restart(width_log2);
        nak_and_resend(label, 5, slot);
        nak_at_distance(label, 5, slot, filter_slots(width_log2) + k, 1'b1);
      end
    end

    // Only resends enter the record: a NAK of the last new flit, sent three
    // slots earlier, is acted on
    restart(FULL_WIDTH_LOG2);
    first = flits.size();
    send_fb(1023, REPLAY_DEPTH - 1, 1'b0);
    cycles(6);
    issue_slots(4);
    if (resends_of(REPLAY_DEPTH - 1, first) != 1)
      fail("filter_edge: NAK of a new flit sent within the window not acted on");

    // The second NAK arrives in the cycle that issues the resend of the first
    restart(FULL_WIDTH_LOG2);
    send_fb(1023, 5, 1'b0);
    cycles(6);
    first = flits.size();
    fb = '0;
    fb.ack = '1;
    fb.nak_seq = SEQ_W'(5);
    fb_valid = 1'b1;
    lane_room = 1'b1;
    @(negedge clk);
    fb_valid  = 1'b0;
    lane_room = 1'b0;
    if (issued == 0 || issue_at[$] != cycle - 1)
      fail("filter_edge: resend not issued with the NAK");
    cycles(6);
    issue_slots(20);
    if (resends_of(5, first) != 2)
      fail($sformatf(
           "filter_edge: NAK in the resend's cycle gave %0d resends in all, expected 2",
           resends_of(
               5, first
           )
           ));

    // Resume empties the record: a NAK of 25 just after the resume is acted on
    // ahead of the go-back-N from 5, which later resends 25 again
    restart(FULL_WIDTH_LOG2);
    nak_and_resend("filter_edge resume", 25, slot);
    retrain(5, 1'b0);
    lane_room = 1'b0;
    send_fb(1023, 25, 1'b0);
    cycles(6);
    first = flits.size();
    issue_slots(1);
    last_slot_resends("filter_edge resume", 25, slot);
    issue_slots(REPLAY_DEPTH);
    check_pass("filter_edge resume", first + 1, 5);
    check("filter_edge", e0);
  endtask

  // A go-back-N NAK of a number just resent starts the go-back-N
  task automatic test_filter_gbn();
    int unsigned e0 = errors;
    int unsigned slot;
    int unsigned first;
    int unsigned gbn_before;
    int unsigned proto_before = count_proto;
    int unsigned distances[2] = '{1, filter_slots(FULL_WIDTH_LOG2)};
    foreach (distances[d]) begin
      restart(FULL_WIDTH_LOG2);
      nak_and_resend("filter_gbn", 7, slot);
      issue_slots(distances[d] - 1);
      first = flits.size();
      gbn_before = count_gbn_rx;
      send_fb(1023, 7, 1'b1);
      cycles(6);
      issue_slots(REPLAY_DEPTH);
      check_pass($sformatf("filter_gbn at slot distance %0d", distances[d]), first, 7);
      if (count_gbn_rx - gbn_before != 1) fail("filter_gbn: go-back-N NAK not counted");
    end
    if (count_proto != proto_before) fail("filter_gbn: protocol error counted");
    check("filter_gbn", e0);
  endtask

  // First NAK, its copy 10 slots after the resend dropped, then the renewal
  // one least round trip after the resend, at every width of the build
  task automatic test_renewal_kept();
    int unsigned e0 = errors;
    int unsigned slot;
    for (int unsigned width_log2 = 0; width_log2 <= FULL_WIDTH_LOG2; width_log2++) begin
      string label = $sformatf("renewal_kept x%0d", 1 << width_log2);
      restart(width_log2);
      nak_and_resend(label, 9, slot);
      nak_at_distance({label, " copy"}, 9, slot, 10, 1'b0, 2);
      nak_at_distance(label, 9, slot, flit_times(ROUND_TRIP_CYCLES, width_log2), 1'b1);
    end
    check("renewal_kept", e0);
  endtask

  // After the renewal's resend, re-NAKs one interval I at the reset value of
  // RENAK_INTERVAL apart are each acted on
  task automatic test_renak_kept();
    int unsigned e0 = errors;
    int unsigned slot;
    for (int unsigned width_log2 = 0; width_log2 <= FULL_WIDTH_LOG2; width_log2++) begin
      string label = $sformatf("renak_kept x%0d", 1 << width_log2);
      int unsigned interval = RENAK_RESET + three_flit_times(width_log2);
      restart(width_log2);
      nak_and_resend(label, 9, slot);
      nak_at_distance(label, 9, slot, flit_times(ROUND_TRIP_CYCLES, width_log2), 1'b1);
      for (int unsigned n = 0; n < 2; n++) begin
        nak_at_distance(label, 9, last_resend_slot(9), flit_times(interval, width_log2), 1'b1);
      end
    end
    check("renak_kept", e0);
  endtask

  // Two resends of the oldest flit with replay_limit 1: the second one counts,
  // and asks for retrain, when it comes at least the count interval after the
  // first. The NAKs are more than the window apart so that none is filtered.
  task automatic count_trial(input int unsigned width_log2, input int unsigned interval,
                             input int unsigned spacing, output longint unsigned measured,
                             output bit retrained);
    int unsigned slot_a;
    int unsigned retrain_before;
    longint unsigned a_at;
    restart(width_log2);
    cfg.renak_interval = 16'(interval);
    cfg.replay_limit = 8'd1;
    retrain_before = count_retrain;
    nak_and_resend("count_interval", 0, slot_a);
    a_at = issue_at[slot_a];
    issue_slots(filter_slots(width_log2) + 2);
    measured  = 0;
    retrained = 0;
    if (cycle + 8 > a_at + spacing) begin
      fail($sformatf("count_interval: spacing %0d too short for the filter", spacing));
      return;
    end
    while (cycle + 8 < a_at + spacing) @(negedge clk);
    send_fb(1023, 0, 1'b0);
    while (cycle < a_at + spacing) @(negedge clk);
    issue_slots(1);
    last_slot_resends("count_interval", 0, slot_a);
    measured = issue_at[issued-1] - a_at;
    cycles(10);
    retrained = count_retrain != retrain_before;
    if (count_retrain - retrain_before > 1) fail("count_interval: more than one retrain request");
  endtask

  // A first counted resend A, a second B just short of the interval, then a
  // third C short of the interval after B but past it after A: C counts
  task automatic count_from_counted(input int unsigned width_log2, input int unsigned interval,
                                    input int unsigned threshold);
    int unsigned slot;
    int unsigned retrain_before;
    longint unsigned a_at;
    restart(width_log2);
    cfg.renak_interval = 16'(interval);
    cfg.replay_limit = 8'd1;
    retrain_before = count_retrain;
    nak_and_resend("count_interval", 0, slot);
    a_at = issue_at[slot];
    issue_slots(filter_slots(width_log2) + 2);
    while (cycle + 8 < a_at + threshold - 1) @(negedge clk);
    send_fb(1023, 0, 1'b0);
    while (cycle < a_at + threshold - 1) @(negedge clk);
    issue_slots(1);
    last_slot_resends("count_interval", 0, slot);
    if (issue_at[issued-1] - a_at >= threshold)
      fail("count_interval: B not placed short of the interval");
    cycles(4);
    if (count_retrain != retrain_before) fail("count_interval: B counted inside the interval");
    issue_slots(filter_slots(width_log2) + 2);
    send_fb(1023, 0, 1'b0);
    cycles(6);
    issue_slots(1);
    last_slot_resends("count_interval", 0, slot);
    cycles(10);
    if (count_retrain - retrain_before != 1)
      fail("count_interval: C past the interval from the last counted resend did not count");
  endtask

  task automatic test_count_interval();
    int unsigned e0 = errors;
    int unsigned widths[2] = '{FULL_WIDTH_LOG2, 0};
    foreach (widths[w]) begin
      int unsigned interval = 100;
      int unsigned threshold = interval + three_flit_times(widths[w]) + COUNT_EXTRA;
      bit below = 1'b0;
      bit above = 1'b0;
      longint unsigned measured;
      bit retrained;
      for (int unsigned spacing = threshold - 3; spacing <= threshold + 3; spacing++) begin
        count_trial(widths[w], interval, spacing, measured, retrained);
        if (measured != 0) begin
          if (measured < threshold) below = 1'b1;
          else above = 1'b1;
          if (retrained != (measured >= threshold))
            fail($sformatf(
                 "count_interval x%0d: resends %0d cycles apart %0s, the interval is %0d",
                 1 << widths[w],
                 measured,
                 retrained ? "counted" : "not counted",
                 threshold
                 ));
        end
      end
      if (!below || !above) fail("count_interval: spacings did not straddle the interval");
      count_from_counted(widths[w], interval, threshold);

      // With renak_interval at 0 every resend counts
      count_trial(widths[w], 0, 2 * BEATS_PER_FLIT * (filter_slots(widths[w]) + 4), measured,
                  retrained);
      if (measured != 0 && !retrained)
        fail($sformatf(
             "count_interval x%0d: resend with the interval off not counted", 1 << widths[w]));
    end
    check("count_interval", e0);
  endtask

  // Cycle of the last feedback and of the last resume
  longint unsigned fb_at = 0;
  longint unsigned resume_at = 0;
  always @(posedge clk) begin
    if (fb_valid) fb_at = cycle;
    if (link_ctrl.resume) resume_at = cycle;
  end

  // The count is cleared when the ack moves, and the first resend after that
  // counts. With replay_limit 0 that resend asks for retrain. The resend is
  // placed in the cycle right after the clear.
  task automatic test_count_after_clear();
    int unsigned e0 = errors;
    int unsigned widths[2] = '{FULL_WIDTH_LOG2, 0};
    int unsigned slot;
    int unsigned retrain_before;
    foreach (widths[w]) begin
      string label = $sformatf("count_after_clear x%0d", 1 << widths[w]);

      // Ack of 0 to 2 with a NAK of 3, the new oldest flit
      restart(widths[w]);
      cfg.renak_interval = 16'(RENAK_RESET);
      cfg.replay_limit = 8'd0;
      retrain_before = count_retrain;
      send_fb(2, 3, 1'b0);
      issue_slots(1);
      last_slot_resends({label, " ack"}, 3, slot);
      if (issue_at[issued-1] != fb_at + 1)
        fail($sformatf(
             "%s ack: resend %0d cycles after the ack moved, expected 1",
             label,
             issue_at[issued-1] - fb_at
             ));
      cycles(10);
      if (count_retrain - retrain_before != 1)
        fail($sformatf("%s ack: first resend after the ack moved not counted", label));
    end
    check("count_after_clear", e0);
  endtask

  // With replay_limit 0 the first counted resend asks for retrain. The
  // go-back-N of the resume then resends the whole window, and none of it
  // counts, so no second retrain follows. The pass restarts the count interval
  // like a counted resend: a NAK of the oldest flit inside the interval is
  // resent without a count (with renak_interval 0 it counts), one past it
  // counts, and so does a timer replay.
  task automatic test_limit_zero_resume();
    int unsigned e0 = errors;
    int unsigned widths[2] = '{FULL_WIDTH_LOG2, 0};
    int unsigned intervals[2] = '{RENAK_RESET, 0};
    int unsigned slot;
    int unsigned first;
    int unsigned retrain_before;
    longint unsigned pass_at;
    foreach (widths[w]) begin
      foreach (intervals[r]) begin
        string label = $sformatf("limit_zero_resume x%0d renak %0d", 1 << widths[w], intervals[r]);
        restart(widths[w]);
        cfg.renak_interval = 16'(intervals[r]);
        cfg.replay_limit = 8'd0;
        retrain_before = count_retrain;
        nak_and_resend(label, 0, slot);
        cycles(4);
        if (count_retrain - retrain_before != 1)
          fail($sformatf("%s: first resend of the oldest flit not counted", label));

        // Resume at 0
        retrain_before = count_retrain;
        retrain(0, 1'b0);
        issue_slots(REPLAY_DEPTH);
        pass_at = issue_at[issued-REPLAY_DEPTH];
        check_pass(label, 0, 0);
        cycles(4);
        if (count_retrain != retrain_before)
          fail($sformatf("%s: go-back-N of the resume asked for retrain", label));

        // NAK of 0 inside the interval that the pass restarted
        if (intervals[r] != 0) begin
          send_fb(1023, 0, 1'b0);
          cycles(6);
          issue_slots(1);
          last_slot_resends({label, " inside"}, 0, slot);
          cycles(4);
          if (count_retrain != retrain_before)
            fail($sformatf("%s: resend inside the interval after the pass counted", label));
          issue_slots(filter_slots(widths[w]) + 2);
          while (cycle < pass_at + intervals[r] + three_flit_times(
              widths[w]
          ) + COUNT_EXTRA + 8)
          @(negedge clk);
        end

        // NAK of 0 past the interval
        send_fb(1023, 0, 1'b0);
        cycles(6);
        issue_slots(1);
        last_slot_resends({label, " past"}, 0, slot);
        cycles(4);
        if (count_retrain - retrain_before != 1)
          fail($sformatf("%s: resend past the interval after the pass not counted", label));

        // Timer replay
        retrain_before = count_retrain;
        first = flits.size();
        cfg.replay_timeout = 16'd100;
        lane_room = 1'b1;
        cycles(120);
        lane_room = 1'b0;
        cfg.replay_timeout = '0;
        cycles(BEATS_PER_FLIT + 4);
        if (resends_of(0, first) != 1)
          fail($sformatf("%s: %0d timer replays of 0, expected 1", label, resends_of(0, first)));
        if (count_retrain - retrain_before != 1)
          fail($sformatf("%s: timer replay after the pass not counted", label));
      end
    end
    check("limit_zero_resume", e0);
  endtask

  // With replay_limit 0 nothing counts while the go-back-N of a resume is
  // under way. A NAK of the oldest flit before the pass reaches it, a NAK after
  // the pass has resent it and a timer replay all resend it without a retrain.
  // The first NAK of it past the count interval after the pass counts.
  task automatic test_limit_zero_pass();
    int unsigned e0 = errors;
    int unsigned intervals[2] = '{0, RENAK_RESET};
    int unsigned window = filter_slots(FULL_WIDTH_LOG2);
    int unsigned slot;
    int unsigned timeouts_before;
    int unsigned retrain_before;
    foreach (intervals[r]) begin
      string label = $sformatf("limit_zero_pass renak %0d", intervals[r]);
      restart(FULL_WIDTH_LOG2);
      cfg.renak_interval = 16'(intervals[r]);
      cfg.replay_limit   = 8'd0;
      nak_and_resend(label, 0, slot);
      cycles(4);

      // NAK ahead of the pass
      retrain_before = count_retrain;
      retrain(0, 1'b0);
      nak_and_resend({label, " before the pass"}, 0, slot);

      // NAK after the pass resent 0, outside the resend filter
      issue_slots(window + 2);
      nak_and_resend({label, " after the pass resent 0"}, 0, slot);

      // Timer replay
      timeouts_before = count_timeout;
      cfg.replay_timeout = 16'd20;
      cycles(30);
      cfg.replay_timeout = '0;
      if (count_timeout - timeouts_before != 1)
        fail($sformatf("%s: %0d timer expiries, expected 1", label, count_timeout - timeouts_before
             ));
      issue_slots(1);
      last_slot_resends({label, " timer"}, 0, slot);

      // Rest of the pass
      issue_slots(REPLAY_DEPTH - window - 2);
      cycles(4);
      if (resends_of(0, 0) != 4)
        fail($sformatf("%s: %0d resends of 0 after the resume, expected 4", label, resends_of(0, 0)
             ));
      if (last_resend_slot(REPLAY_DEPTH - 1) != issued - 1)
        fail($sformatf("%s: pass did not end in the last slot", label));
      if (count_retrain != retrain_before)
        fail($sformatf("%s: resend during the pass asked for retrain", label));

      // Past the pass, the filter window and the interval
      issue_slots(window);
      cycles(intervals[r] + three_flit_times(FULL_WIDTH_LOG2) + COUNT_EXTRA + 8);
      nak_and_resend({label, " after the pass"}, 0, slot);
      cycles(4);
      if (count_retrain - retrain_before != 1)
        fail($sformatf("%s: resend after the pass not counted", label));
    end
    check("limit_zero_pass", e0);
  endtask

  initial begin
    int unsigned e0;
    int unsigned n;
    int unsigned burst_gap;
    int unsigned spaced_gap;
    rst_n = 1'b0;
    cfg = '0;
    link_ctrl = '0;
    fb_valid = 1'b0;
    fb = '0;
    flit_valid = 1'b0;
    lane_room = 1'b1;
    cycles(3);
    rst_n = 1'b1;
    cycles(2);

    // Window fills with REPLAY_DEPTH flits, then idles carry the next number
    e0 = errors;
    link_ctrl.active = 1'b1;
    flit_valid = 1'b1;
    cycles(REPLAY_DEPTH * BEATS_PER_FLIT * 4 + 100);
    n = 0;
    foreach (flits[i]) begin
      if (flits[i].is_data) begin
        if (flits[i].seq != n || flits[i].tag != n) fail("new flit numbering");
        tag_of_seq[flits[i].seq] = flits[i].tag;
        n++;
      end else if (flits[i].seq != REPLAY_DEPTH && n == REPLAY_DEPTH) begin
        fail("idle flit does not carry the next number");
      end
    end
    if (n != REPLAY_DEPTH) fail($sformatf("%0d flits sent into a %0d window", n, REPLAY_DEPTH));
    if (flit_ready) fail("ready with a full window");
    check("window_full_idle_seq", e0);

    // Back to back: while the window was open no flit slot went empty
    e0 = errors;
    for (int unsigned i = 1; i < REPLAY_DEPTH; i++) begin
      if (flits[i].at - flits[i-1].at != BEATS_PER_FLIT) fail("gap between flits under backlog");
    end
    check("no_bubble_under_backlog", e0);

    // Ack retires entries and opens the window by the same count
    e0 = errors;
    flits.delete();
    send_fb(9, 9, 1'b0);
    cycles(60 * BEATS_PER_FLIT);
    if (acked != 10'd9) fail("ack not taken");
    n = 0;
    foreach (flits[i])
    if (flits[i].is_data) begin
      if (flits[i].seq != REPLAY_DEPTH + n) fail("numbering after ack");
      tag_of_seq[flits[i].seq] = flits[i].tag;
      n++;
    end
    if (n != 10) fail($sformatf("%0d new flits after acking 10", n));
    check("ack_retirement", e0);

    // Selective NAK resends that flit with its payload
    e0 = errors;
    flits.delete();
    send_fb(9, 12, 1'b0);
    cycles(20);
    n = 0;
    foreach (flits[i])
    if (flits[i].is_data) begin
      n++;
      if (flits[i].seq != 12 || flits[i].tag != tag_of_seq[12]) fail("wrong flit resent");
    end
    if (n != 1) fail("NAK did not resend exactly one flit");
    check("nak_resend", e0);

    // A selective NAK at or past the next number is ignored without a count,
    // a go-back-N NAK past it is a protocol error
    e0 = errors;
    flits.delete();
    begin
      automatic int unsigned errors_seen = 0;
      automatic int unsigned naks_seen = 0;
      automatic int unsigned next_before = next_seq;
      fork
        begin
          send_fb(9, next_before, 1'b0);
          send_fb(9, next_before + 3, 1'b0);
          send_fb(9, 9 + REPLAY_DEPTH + 20, 1'b0);
        end
        begin
          repeat (6) begin
            @(negedge clk);
            errors_seen += events.proto_error;
            naks_seen += events.nak_rx;
          end
        end
      join
      cycles(10);
      foreach (flits[i]) if (flits[i].is_data) fail("resend for a NAK past the next number");
      if (errors_seen != 0) fail("selective NAK past the next number counted as an error");
      if (naks_seen != 3) fail($sformatf("%0d of 3 selective NAKs counted as received", naks_seen));
      if (acked != 10'd9) fail("ignored NAK moved the ack");
      flits.delete();
      errors_seen = 0;
      fork
        send_fb(9, 9 + REPLAY_DEPTH + 20, 1'b1);
        begin
          repeat (4) begin
            @(negedge clk);
            errors_seen += events.proto_error;
          end
        end
      join
      cycles(10);
      foreach (flits[i]) if (flits[i].is_data) fail("resend for a go-back-N NAK past the window");
      if (errors_seen != 1) fail("go-back-N NAK past the next number not counted");
    end
    check("nak_past_next_number", e0);

    // Without lane room no flit is issued, and issue resumes with it
    e0 = errors;
    flits.delete();
    lane_room = 1'b0;
    cycles(4 * BEATS_PER_FLIT);
    flits.delete();
    cycles(20 * BEATS_PER_FLIT);
    if (flits.size() != 0) fail("flits left without lane room");
    for (int unsigned i = 0; i < 40 * BEATS_PER_FLIT; i++) begin
      lane_room = $urandom_range(0, 2) != 0;
      @(negedge clk);
    end
    lane_room = 1'b1;
    cycles(4 * BEATS_PER_FLIT);
    if (flits.size() == 0) fail("no flit after lane room came back");
    check("lane_room", e0);

    // Go-back-N resends everything from the NAKed number in order
    e0 = errors;
    flits.delete();
    send_fb(9, 20, 1'b1);
    cycles((REPLAY_DEPTH + 20) * BEATS_PER_FLIT * 3);
    n = 20;
    foreach (flits[i])
    if (flits[i].is_data) begin
      if (flits[i].seq != n || flits[i].tag != tag_of_seq[n]) fail("go-back-N order or payload");
      n++;
    end
    if (n != REPLAY_DEPTH + 10) fail($sformatf("go-back-N stopped at %0d", n));
    check("go_back_n", e0);

    // Timer expiry resends the oldest flit, and the replay limit asks for retrain
    e0 = errors;
    flits.delete();
    cfg.replay_timeout = 16'd100;
    cfg.replay_limit = 8'd2;
    n = 0;
    fork
      begin
        repeat (450) begin
          @(negedge clk);
          n += retrain_req;
        end
      end
    join
    cfg.replay_timeout = '0;
    begin
      automatic int unsigned resends = 0;
      foreach (flits[i])
      if (flits[i].is_data) begin
        resends++;
        if (flits[i].seq != 10 || flits[i].tag != tag_of_seq[10])
          fail("timer resent the wrong flit");
      end
      if (resends != 4) fail($sformatf("%0d timer resends in 450 cycles at 100", resends));
    end
    if (n != 1) fail($sformatf("%0d retrain requests, expected 1", n));
    check("timer_and_replay_limit", e0);

    // NAKs of the oldest flit closer together than the re-NAK interval count once
    // toward the replay limit, and spaced ones count each. The NAKs of the burst
    // come more than the resend filter's window apart, so that each is resent.
    e0 = errors;
    send_fb(10, 10, 1'b0);
    cycles(4 * BEATS_PER_FLIT);
    flits.delete();
    cfg.replay_limit = 8'd2;
    cfg.renak_interval = 16'd300;
    burst_gap = (filter_slots(link_ctrl.width_log2) + 4) * BEATS_PER_FLIT;
    spaced_gap = 300 + three_flit_times(link_ctrl.width_log2) + COUNT_EXTRA + 20;
    n = 0;
    fork
      begin
        repeat (6) begin
          send_fb(10, 11, 1'b0);
          cycles(burst_gap);
        end
        if (n != 0) fail($sformatf("%0d retrain requests from one burst of NAKs", n));
        cycles(spaced_gap);
        send_fb(10, 11, 1'b0);
        cycles(spaced_gap);
        send_fb(10, 11, 1'b0);
        cycles(4 * BEATS_PER_FLIT);
      end
      begin
        repeat (6 * (burst_gap + 1) + 2 * (spaced_gap + 1) + 6 * BEATS_PER_FLIT + 8) begin
          @(negedge clk);
          n += retrain_req;
        end
      end
    join
    cfg.renak_interval = '0;
    begin
      automatic int unsigned resends = 0;
      foreach (flits[i])
      if (flits[i].is_data) begin
        resends++;
        if (flits[i].seq != 11 || flits[i].tag != tag_of_seq[11]) fail("NAK resent the wrong flit");
      end
      if (resends != 8) fail($sformatf("%0d resends for 8 NAKs", resends));
    end
    if (n != 1) fail($sformatf("%0d retrain requests, expected 1", n));
    check("replay_limit_spacing", e0);

    // Resume frees everything below the partner's E and goes back N from it
    e0 = errors;
    retrain(30, 1'b0);
    cycles((REPLAY_DEPTH + 20) * BEATS_PER_FLIT * 3);
    if (acked != 10'd29) fail("resume did not free below E");
    n = 30;
    foreach (flits[i])
    if (flits[i].is_data && n < REPLAY_DEPTH + 10) begin
      if (flits[i].seq != n || flits[i].tag != tag_of_seq[n]) fail("resume go-back-N");
      n++;
    end
    check("resume_go_back_n", e0);

    // Partner restart discards the window and starts again at 0
    e0 = errors;
    retrain(0, 1'b1);
    cycles(20);
    if (acked != '1) fail("ack not restarted");
    if (flits.size() == 0 || !flits[0].is_data || flits[0].seq != 0) fail("no restart at seq 0");
    check("partner_fresh", e0);

    // Every flit that left is counted once, by kind
    e0 = errors;
    cycles(4);
    if (event_new != seen_new || event_replay != seen_replay || event_idle != seen_idle) begin
      fail($sformatf(
           "flit events new %0d replay %0d idle %0d, line new %0d replay %0d idle %0d",
           event_new,
           event_replay,
           event_idle,
           seen_new,
           seen_replay,
           seen_idle
           ));
    end
    if (event_slots != seen_slots)
      fail($sformatf("slot event sum %0d, line %0d", event_slots, seen_slots));
    if (line_new == 0 || line_replay == 0 || line_idle == 0) fail("a flit kind never left");
    check("flit_events", e0);

    test_filter_copy();
    test_filter_edge();
    test_filter_gbn();
    test_renewal_kept();
    test_renak_kept();
    test_count_interval();
    test_count_after_clear();
    test_limit_zero_resume();
    test_limit_zero_pass();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sequencer testbench failed");
    $finish;
  end

  initial begin
    #(2.778 * 200000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: testbench did not finish");
  end

endmodule
