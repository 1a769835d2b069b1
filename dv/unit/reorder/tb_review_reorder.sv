// Directed same-cycle cases of the reorder engine's NAK tracker and copy queue

module tb_review_reorder
  import cll_pkg::*;
#(
    parameter int unsigned REORDER_DEPTH = 32
);

  localparam int unsigned FULL_WIDTH_LOG2 = $clog2(MAX_LANES);
  // Flit time of the full width in hundredths of a core cycle
  localparam int unsigned FLIT_TIME_X100 = 144 << (3 - FULL_WIDTH_LOG2);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = !clk;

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
  cll_ro_events_t events;

  cll_rx_reorder #(
      .REORDER_DEPTH(REORDER_DEPTH)
  ) dut (
      .clk_i      (clk),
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

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // NAKs taken by outgoing flits
  typedef struct {
    logic [SEQ_W-1:0] seq;
    bit gbn;
    bit copy;
    longint unsigned at;
    int step;
    int unsigned flit;
  } nak_rec_t;
  nak_rec_t nak_log[$];
  int unsigned flit_count = 0;
  int unsigned renak_events = 0;
  int step = 0;

  // Beats delivered to the unpacker
  typedef struct {
    logic [SEQ_W-1:0] seq;
    bit first;
    bit last;
    logic [31:0] word;
  } out_rec_t;
  out_rec_t out_log[$];

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      out_log.push_back('{out_beat.lcw.seq, out_beat.first, out_beat.last, out_beat.data[31:0]});
    end
  end

  function automatic logic [31:0] beat_word(input int unsigned seq, input int unsigned beat);
    return {8'ha5, 6'd0, SEQ_W'(seq), 8'(beat)};
  endfunction

  // Every flit of the list delivered whole, once and in order, and nothing else
  task automatic check_delivered(input int unsigned seqs[$]);
    int unsigned seq;
    int unsigned beat;
    int unsigned expected_beats;
    bit match;
    expected_beats = seqs.size() * BEATS_PER_FLIT;
    if (out_log.size() != expected_beats) begin
      fail($sformatf("%0d beats delivered, expected %0d", out_log.size(), expected_beats));
      foreach (out_log[i]) $display("  delivered beat %0d: seq %0d", i, out_log[i].seq);
      return;
    end
    foreach (out_log[i]) begin
      seq   = seqs[i/BEATS_PER_FLIT];
      beat  = i % BEATS_PER_FLIT;
      match = out_log[i].seq == SEQ_W'(seq) && out_log[i].word == beat_word(seq, beat);
      match &= out_log[i].first == (beat == 0) && out_log[i].last == (beat == BEATS_PER_FLIT - 1);
      if (!match)
        fail($sformatf(
             "delivered beat %0d is seq %0d, word %h, expected beat %0d of %0d",
             i,
             out_log[i].seq,
             out_log[i].word,
             beat,
             seq
             ));
    end
  endtask

  always @(posedge clk) if (rst_n) renak_events += events.renak;

  function automatic int nak_count(input logic [SEQ_W-1:0] seq);
    int n = 0;
    foreach (nak_log[i]) if (!nak_log[i].gbn && nak_log[i].seq == seq) n++;
    return n;
  endfunction

  // An outgoing flit in the current cycle takes the NAK on offer, as the control
  // fill does. Called between a falling edge and the next rising edge.
  function automatic void take_flit();
    nak_rec_t rec;
    flit_sent = 1'b1;
    nak_pop   = nak_valid;
    if (nak_valid) begin
      rec.seq  = nak.seq;
      rec.gbn  = nak.gbn;
      rec.copy = !nak.gbn && dut.u_nak.copy_live;
      rec.at   = cycle;
      rec.step = step;
      rec.flit = flit_count;
      nak_log.push_back(rec);
    end
    flit_count++;
  endfunction

  task automatic idle_cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic out_flit();
    take_flit();
    @(negedge clk);
    flit_sent = 1'b0;
    nak_pop   = 1'b0;
  endtask

  // Outgoing flits three cycles apart, the spacing of x4
  task automatic out_flits(input int unsigned n);
    repeat (n) begin
      out_flit();
      idle_cycles(2);
    end
  endtask

  // One received flit, beat by beat. With flit_on_last an outgoing flit leaves in
  // the cycle of its last beat, the cycle in which the engine commits it.
  task automatic send_flit(input int unsigned seq, input bit is_data, input bit good,
                           input bit flit_on_last);
    cll_lcw_t lcw;
    lcw = '0;
    lcw.is_data = is_data;
    lcw.seq = SEQ_W'(seq);
    lcw.ack = SEQ_W'(1023);
    lcw.nak_seq = SEQ_W'(1023);
    if (is_data) lcw.slot_count = 4'd14;
    for (int unsigned b = 0; b < BEATS_PER_FLIT; b++) begin
      in_valid = 1'b1;
      in_beat = '0;
      in_beat.first = (b == 0);
      in_beat.last = (b == BEATS_PER_FLIT - 1);
      in_beat.lcw = lcw;
      in_beat.status.good = good;
      in_beat.status.crc_fail = !good;
      in_beat.data[31:0] = beat_word(seq, b);
      // Let the engine's outputs settle on this beat before the flit takes a NAK
      #0.1;
      if (flit_on_last && b == BEATS_PER_FLIT - 1) take_flit();
      @(negedge clk);
      flit_sent = 1'b0;
      nak_pop   = 1'b0;
    end
    in_valid = 1'b0;
    in_beat  = '0;
  endtask

  task automatic send_data(input int unsigned seq);
    send_flit(seq, 1'b1, 1'b1, 1'b0);
  endtask

  task automatic reset_all(input int unsigned width_log2);
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    nak_pop = 1'b0;
    flit_sent = 1'b0;
    link_ctrl = '0;
    cfg = '0;
    idle_cycles(3);
    cfg.renak_interval = 16'd200;
    link_ctrl.active = 1'b1;
    link_ctrl.width_log2 = WIDTH_LOG_W'(width_log2);
    rst_n = 1'b1;
    nak_log.delete();
    out_log.delete();
    flit_count   = 0;
    renak_events = 0;
    idle_cycles(2);
  endtask

  task automatic finish_test(input string name, input int unsigned errors_before);
    idle_cycles(10);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Flit 1 is missing and its NAK waits at the head. The resend of 1 commits in
  // the cycle an outgoing flit takes a NAK. Contention table: the NAK of an
  // arriving flit is withheld and the flit is used.
  // The control case sends the outgoing flit one cycle after the commit instead.
  task automatic test_head_withheld_on_arrival(input bit same_cycle);
    int unsigned e0 = errors;
    reset_all(FULL_WIDTH_LOG2);
    send_data(0);
    send_data(2);
    idle_cycles(6);
    if (!(nak_valid && !nak.gbn && nak.seq == SEQ_W'(1))) fail("NAK of 1 not on offer");
    send_flit(1, 1'b1, 1'b1, same_cycle);
    if (!same_cycle) out_flit();
    idle_cycles(4);
    if (nak_count(1) != 0)
      fail($sformatf("NAK of 1 taken in the cycle its flit arrived (%0d NAKs)", nak_count(1)));
    idle_cycles(40);
    check_delivered('{0, 1, 2});
    finish_test(same_cycle ? "head_withheld_on_arrival" : "head_withheld_after_arrival", e0);
  endtask

  // The NAK of 1 leaves on flit 0 and the link retrains. Flit 1 ends in the
  // cycle of the resume, which makes every number that is NAKed and still
  // missing due again. The flit is used and 1 is not NAKed again. The control
  // case sends no flit 1, so 1 is NAKed again after the resume.
  task automatic test_head_withheld_on_resume(input bit arrive);
    int unsigned e0 = errors;
    reset_all(FULL_WIDTH_LOG2);
    send_data(0);
    send_data(2);
    idle_cycles(6);
    out_flits(1);
    if (nak_count(1) != 1) fail("first NAK of 1 not taken by flit 0");

    // Retrain
    link_ctrl.active = 1'b0;
    link_ctrl.flush  = 1'b1;
    @(negedge clk);
    link_ctrl.flush = 1'b0;
    idle_cycles(20);

    // Resume in the cycle of the last beat
    for (int unsigned b = 0; b < BEATS_PER_FLIT; b++) begin
      in_valid = arrive;
      in_beat = '0;
      in_beat.first = (b == 0);
      in_beat.last = (b == BEATS_PER_FLIT - 1);
      in_beat.lcw.is_data = 1'b1;
      in_beat.lcw.seq = SEQ_W'(1);
      in_beat.lcw.ack = SEQ_W'(1023);
      in_beat.lcw.nak_seq = SEQ_W'(1023);
      in_beat.lcw.slot_count = 4'd14;
      in_beat.status.good = 1'b1;
      in_beat.data[31:0] = beat_word(1, b);
      if (b == BEATS_PER_FLIT - 1) begin
        link_ctrl.active = 1'b1;
        link_ctrl.resume = 1'b1;
        link_ctrl.resume_seq = '0;
      end
      @(negedge clk);
    end
    link_ctrl.resume = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    idle_cycles(2);
    out_flits(6);

    if (arrive) begin
      if (nak_count(1) != 1)
        fail($sformatf(
             "1 NAKed again after its flit arrived in the resume cycle (%0d NAKs)", nak_count(1)));
      idle_cycles(40);
      check_delivered('{0, 1, 2});
    end else begin
      if (nak_count(1) != 2) fail("1 not NAKed again after the resume");
      check_delivered('{0});
    end
    finish_test(arrive ? "head_filled_on_resume" : "head_due_after_resume", e0);
  endtask

  // The first NAK of 1 leaves on flit 0 and its copy is ripe from flit 9. The
  // resend of 1 commits in the cycle flit 9 leaves. Contention table: a copy ripe
  // in the cycle its number's flit arrives is dropped.
  task automatic test_copy_dropped_on_arrival(input bit same_cycle);
    int unsigned e0 = errors;
    reset_all(FULL_WIDTH_LOG2);
    send_data(0);
    send_data(2);
    idle_cycles(6);
    out_flits(1);
    if (nak_count(1) != 1) fail("first NAK of 1 not taken by flit 0");
    out_flits(8);
    idle_cycles(2);
    if (!(nak_valid && !nak.gbn && nak.seq == SEQ_W'(1))) fail("copy of 1 not ripe on flit 9");
    send_flit(1, 1'b1, 1'b1, same_cycle);
    out_flits(4);
    if (nak_count(1) != 1)
      fail($sformatf("copy of 1 sent in the cycle its flit arrived (%0d NAKs of 1)", nak_count(1)));
    idle_cycles(40);
    check_delivered('{0, 1, 2});
    finish_test(same_cycle ? "copy_dropped_on_arrival" : "copy_dropped_after_arrival", e0);
  endtask

  // Flits 1 and 2 are missing, their first NAKs leave on flits 0 and 1, and S is
  // 4. The resend of 2 commits in the cycle flit 9 leaves with the ripe copy of 1,
  // and it renews the NAK of 1. Contention table: the copy is dropped and the
  // number is NAKed as a re-NAK in its place, so 1 is NAKed twice in all.
  task automatic test_copy_dropped_on_renewal(input bit same_cycle);
    int unsigned e0 = errors;
    int unsigned renaks;
    reset_all(FULL_WIDTH_LOG2);
    send_data(0);
    send_data(3);
    idle_cycles(6);
    out_flits(2);
    if (nak_count(1) != 1 || nak_count(2) != 1) fail("first NAKs of 1 and 2 not on flits 0 and 1");
    out_flits(7);
    idle_cycles(2);
    if (!(nak_valid && !nak.gbn && nak.seq == SEQ_W'(1))) fail("copy of 1 not ripe on flit 9");
    renaks = renak_events;
    send_flit(2, 1'b1, 1'b1, same_cycle);
    out_flits(6);
    if (renak_events - renaks != 1)
      fail($sformatf("%0d re-NAKs after the renewal", renak_events - renaks));
    if (nak_count(1) != 2)
      fail($sformatf("%0d NAKs of 1, copy sent in the cycle its number was renewed", nak_count(1)));
    check_delivered('{0});
    send_data(1);
    idle_cycles(40);
    check_delivered('{0, 1, 2, 3});
    finish_test(same_cycle ? "copy_dropped_on_renewal" : "copy_dropped_after_renewal", e0);
  endtask

  // x8 with REORDER_DEPTH 32. The first NAK of 1 leaves on flit 0. On flit 9 a
  // reorder overflow's go-back-N NAK goes first and flit 10 leaves in the next
  // cycle under the hold, so the copy of 1 waits for flit 11, its last ripe one.
  // The link retrains before flit 11 and comes back at x4, where the last ripe
  // flit is 10. No flit leaves until the resume empties the queue, so the copy
  // queue's own check that no flit leaves with a head past its last flit must
  // hold throughout.
  bit late_seen = 1'b0;
  always @(posedge clk) begin
    if (rst_n && dut.u_nak.u_copy.head_live && dut.u_nak.u_copy.flit_sent_i &&
        dut.u_nak.u_copy.head_age > dut.u_nak.u_copy.latest) begin
      late_seen <= 1'b1;
    end
  end

  // The control case retrains and resumes at x8.
  task automatic test_copy_age_across_degrade(input bit degrade);
    int unsigned e0 = errors;
    reset_all(3);
    send_data(0);
    send_data(2);
    idle_cycles(6);
    out_flits(1);
    if (nak_count(1) != 1) fail("first NAK of 1 not taken by flit 0");
    out_flits(8);
    send_data(REORDER_DEPTH + 8);
    idle_cycles(2);
    if (!(nak_valid && nak.gbn)) fail("go-back-N NAK not on offer");
    out_flit();
    out_flit();
    if (dut.u_nak.u_copy.head_age != 4'd11) begin
      fail($sformatf("copy head at age %0d before the retrain, not 11", dut.u_nak.u_copy.head_age));
    end

    // Retrain, degrade to x4, resume
    late_seen = 1'b0;
    link_ctrl.active = 1'b0;
    link_ctrl.flush = 1'b1;
    @(negedge clk);
    link_ctrl.flush = 1'b0;
    idle_cycles(20);
    if (degrade) link_ctrl.width_log2 = WIDTH_LOG_W'(2);
    idle_cycles(20);
    link_ctrl.active = 1'b1;
    link_ctrl.resume = 1'b1;
    link_ctrl.resume_seq = expected;
    @(negedge clk);
    link_ctrl.resume = 1'b0;
    idle_cycles(4);
    if (late_seen) fail("copy head past its last ripe flit after the width change (head_late_a)");
    finish_test(degrade ? "copy_age_across_degrade" : "copy_age_across_retrain", e0);
  endtask

  // Outgoing flits at the line rate of the full width, flit k in cycle
  // ceil(k + phase flit times) less that of flit 0. The pattern repeats every 25 flits.
  function automatic int paced_cycle(input int unsigned k, input int unsigned phase);
    return int'((FLIT_TIME_X100 * (k + phase) + 99) / 100 - (FLIT_TIME_X100 * phase + 99) / 100);
  endfunction

  // The NAK on offer in the cycle of an arrival, sampled before its last beat is driven
  bit offered_valid;
  bit offered_copy;
  logic [SEQ_W-1:0] offered_seq;

  // Paced outgoing flits from cycle BEATS_PER_FLIT of the run on. With arrive_at at
  // 0 or more, good data flit arrive_seq arrives with its last beat in that cycle.
  task automatic paced_run(input int unsigned phase, input int unsigned flits, input int arrive_at,
                           input int unsigned arrive_seq);
    int unsigned next_flit = 0;
    int beat;
    bit outgoing;
    cll_lcw_t lcw;
    lcw = '0;
    lcw.is_data = 1'b1;
    lcw.seq = SEQ_W'(arrive_seq);
    lcw.ack = SEQ_W'(1023);
    lcw.nak_seq = SEQ_W'(1023);
    lcw.slot_count = 4'd14;
    offered_valid = 1'b0;
    offered_copy = 1'b0;
    offered_seq = '0;
    step = 0;
    while (next_flit < flits) begin
      outgoing = paced_cycle(next_flit, phase) + BEATS_PER_FLIT == step;
      in_valid = 1'b0;
      in_beat  = '0;
      #0.05;
      if (step == arrive_at) begin
        offered_valid = nak_valid && !nak.gbn;
        offered_copy  = dut.u_nak.copy_live;
        offered_seq   = nak.seq;
      end
      beat = step + BEATS_PER_FLIT - 1 - arrive_at;
      if (arrive_at >= 0 && beat >= 0 && beat < BEATS_PER_FLIT) begin
        in_valid = 1'b1;
        in_beat.first = (beat == 0);
        in_beat.last = (beat == BEATS_PER_FLIT - 1);
        in_beat.lcw = lcw;
        in_beat.status.good = 1'b1;
        in_beat.data[31:0] = beat_word(arrive_seq, beat);
      end
      #0.05;
      if (outgoing) begin
        take_flit();
        next_flit++;
      end
      @(negedge clk);
      flit_sent = 1'b0;
      nak_pop   = 1'b0;
      step++;
    end
    in_valid = 1'b0;
    in_beat  = '0;
  endtask

  // First selective NAK of seq in the log, a first NAK or a copy as asked
  function automatic int nak_index(input logic [SEQ_W-1:0] seq, input bit copy);
    foreach (nak_log[i]) begin
      if (!nak_log[i].gbn && nak_log[i].seq == seq && nak_log[i].copy == copy) return i;
    end
    return -1;
  endfunction

  function automatic int nak_step(input logic [SEQ_W-1:0] seq, input bit copy);
    int index = nak_index(seq, copy);
    return (index < 0) ? -1 : nak_log[index].step;
  endfunction

  function automatic int nak_flit(input logic [SEQ_W-1:0] seq, input bit copy);
    int index = nak_index(seq, copy);
    return (index < 0) ? -1 : int'(nak_log[index].flit);
  endfunction

  function automatic int unsigned copy_latest();
    return (FULL_WIDTH_LOG2 == 3) ? NAK_COPY_LATEST_X8 : NAK_COPY_LATEST;
  endfunction

  task automatic dump_naks();
    string kind;
    foreach (nak_log[i]) begin
      kind = nak_log[i].gbn ? "go-back-N NAK" : nak_log[i].copy ? "copy of" : "NAK";
      $display("  flit %0d, run cycle %0d: %s %0d", nak_log[i].flit, nak_log[i].step, kind,
               nak_log[i].seq);
    end
  endtask

  // Flits 1 to 3 are missing and outgoing flits leave at the line rate of the
  // full width. A run without the resend finds the outgoing flit that takes the
  // NAK of 3, and in a second run flit 3 ends in exactly that cycle, at every
  // clock phase of the pacing. Contention table: the NAK of an arriving flit is
  // withheld and the flit is used.
  task automatic test_head_paced();
    int unsigned e0 = errors;
    int target;
    for (int unsigned phase = 0; phase < 25; phase++) begin
      reset_all(FULL_WIDTH_LOG2);
      send_data(0);
      send_data(4);
      idle_cycles(6);
      paced_run(phase, 24, -1, 0);
      target = nak_step(3, 1'b0);
      if (target < 0 || nak_count(1) != 2 || nak_count(2) != 2) begin
        fail($sformatf("phase %0d setup: NAKs of 1 to 3 not sent as expected", phase));
        dump_naks();
        continue;
      end

      reset_all(FULL_WIDTH_LOG2);
      send_data(0);
      send_data(4);
      idle_cycles(6);
      paced_run(phase, 24, target, 3);
      if (!(offered_valid && !offered_copy && offered_seq == SEQ_W'(3)))
        fail($sformatf("phase %0d setup: NAK of 3 not on offer as flit 3 ends", phase));
      if (nak_count(3) != 0) begin
        fail($sformatf("phase %0d: NAK of 3 taken in the cycle flit 3 arrived", phase));
        dump_naks();
      end
      check_delivered('{0});
      send_data(1);
      send_data(2);
      idle_cycles(40);
      check_delivered('{0, 1, 2, 3, 4});
    end
    finish_test("head_withheld_on_paced_arrival", e0);
  endtask

  // Flit 1 is missing and outgoing flits leave at the line rate of the full
  // width. A run without the resend finds the flit that takes the copy of the
  // NAK of 1, and in a second run flit 1 ends in exactly that cycle. Contention
  // table: a copy ripe in the cycle its number's flit arrives is dropped.
  task automatic test_copy_paced();
    int unsigned e0 = errors;
    int target;
    int first;
    int spacing;
    for (int unsigned phase = 0; phase < 25; phase++) begin
      reset_all(FULL_WIDTH_LOG2);
      send_data(0);
      send_data(2);
      idle_cycles(6);
      paced_run(phase, 16, -1, 0);
      target  = nak_step(1, 1'b1);
      first   = nak_flit(1, 1'b0);
      spacing = nak_flit(1, 1'b1) - first;
      if (target < 0 || first < 0 || spacing < NAK_COPY_SPACING || spacing > copy_latest()) begin
        fail($sformatf("phase %0d setup: copy of 1 not sent on a ripe flit", phase));
        dump_naks();
        continue;
      end

      reset_all(FULL_WIDTH_LOG2);
      send_data(0);
      send_data(2);
      idle_cycles(6);
      paced_run(phase, 16, target, 1);
      if (!(offered_valid && offered_copy && offered_seq == SEQ_W'(1)))
        fail($sformatf("phase %0d setup: copy of 1 not on offer as flit 1 ends", phase));
      if (nak_count(1) != 1) begin
        fail($sformatf("phase %0d: copy of 1 sent in the cycle flit 1 arrived", phase));
        dump_naks();
      end
      idle_cycles(40);
      check_delivered('{0, 1, 2});
    end
    finish_test("copy_dropped_on_paced_arrival", e0);
  endtask

  // Flits 1 and 2 are missing, S is 4, and outgoing flits leave at the line rate
  // of the full width. The resend of 2 ends in exactly the cycle that a run
  // without it sends the copy of 1, and it renews the NAK of 1. Contention
  // table: the copy is dropped and 1 is NAKed as a re-NAK in its place.
  task automatic test_renewal_paced();
    int unsigned e0 = errors;
    int target;
    int unsigned renewals;
    bit late;
    int unsigned renaks;
    int unsigned naks_1;
    int unsigned naks_2;
    for (int unsigned phase = 0; phase < 25; phase++) begin
      reset_all(FULL_WIDTH_LOG2);
      send_data(0);
      send_data(3);
      idle_cycles(6);
      paced_run(phase, 20, -1, 0);
      target = nak_step(1, 1'b1);
      if (target < 0 || nak_step(2, 1'b0) < 0) begin
        fail($sformatf("phase %0d setup: first NAK of 2 or copy of 1 not sent", phase));
        dump_naks();
        continue;
      end

      reset_all(FULL_WIDTH_LOG2);
      send_data(0);
      send_data(3);
      idle_cycles(6);
      renaks = renak_events;
      paced_run(phase, 20, target, 2);
      if (!(offered_valid && offered_copy && offered_seq == SEQ_W'(1)))
        fail($sformatf("phase %0d setup: copy of 1 not on offer as flit 2 ends", phase));
      // Exactly one NAK of 1 from the arrival on, a re-NAK on a later flit
      renewals = 0;
      late = 1'b0;
      foreach (nak_log[i]) begin
        if (!nak_log[i].gbn && nak_log[i].seq == SEQ_W'(1) && nak_log[i].step >= target) begin
          renewals++;
          if (nak_log[i].step == target || nak_log[i].copy) late = 1'b1;
        end
      end
      renaks = renak_events - renaks;
      naks_1 = nak_count(1);
      naks_2 = nak_count(2);
      if (renewals != 1 || late || renaks != 1 || naks_1 != 2 || naks_2 != 1) begin
        fail($sformatf(
             "phase %0d: %0d re-NAKs, %0d NAKs of 1 and %0d of 2, expected the copy of 1 replaced by one re-NAK",
             phase,
             renaks,
             naks_1,
             naks_2
             ));
        dump_naks();
      end
      check_delivered('{0});
      send_data(1);
      idle_cycles(40);
      check_delivered('{0, 1, 2, 3});
    end
    finish_test("copy_dropped_on_paced_renewal", e0);
  endtask

  // +only=head, arrival, renewal or degrade runs one group of cases
  string only;

  function automatic bit selected(input string group);
    return only == "" || only == group;
  endfunction

  initial begin
    if (!$value$plusargs("only=%s", only)) only = "";
    $display("REORDER_DEPTH %0d, MAX_LANES %0d", REORDER_DEPTH, MAX_LANES);
    if (selected("head")) begin
      test_head_withheld_on_arrival(1'b0);
      test_head_withheld_on_arrival(1'b1);
      test_head_paced();
      test_head_withheld_on_resume(1'b0);
      test_head_withheld_on_resume(1'b1);
    end
    if (selected("arrival")) begin
      test_copy_dropped_on_arrival(1'b0);
      test_copy_dropped_on_arrival(1'b1);
      test_copy_paced();
    end
    if (selected("renewal")) begin
      test_copy_dropped_on_renewal(1'b0);
      test_copy_dropped_on_renewal(1'b1);
      test_renewal_paced();
    end
    if (selected("degrade")) begin
      if (MAX_LANES == 8 && REORDER_DEPTH == 32) begin
        test_copy_age_across_degrade(1'b0);
        test_copy_age_across_degrade(1'b1);
      end else if (only == "degrade") begin
        failed++;
        $display("FAIL copy_age_across_degrade: needs MAX_LANES 8 and REORDER_DEPTH 32");
      end else begin
        $display("SKIP copy_age_across_degrade: needs MAX_LANES 8 and REORDER_DEPTH 32");
      end
    end
    if (passed + failed == 0) begin
      failed++;
      $display("FAIL no case selected by +only=%s", only);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "review cases failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: review bench did not finish");
  end

endmodule
