// Directed probe cases of the reorder engine at resume and behind dead copy heads

module tb_probe_reorder
  import cll_pkg::*;
#(
    parameter int unsigned REORDER_DEPTH = 32
);

  localparam int unsigned FULL_WIDTH_LOG2 = $clog2(MAX_LANES);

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
    int unsigned flit;
  } nak_rec_t;
  nak_rec_t nak_log[$];
  int unsigned flit_count = 0;
  int unsigned renak_events = 0;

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


  // Outgoing flits at the x8 line rate, flit k in cycle ceil(1.44 (k + phase)) less
  // that of flit 0. The pattern repeats every 25 flits. At phase 15 the gaps run 2,
  // 1, 1, 2, 1, 2, 1, 2, 1, 1, 2, 1, 2 from flit 0.
  function automatic int unsigned paced_cycle(input int unsigned k, input int unsigned phase);
    return (144 * (k + phase) + 99) / 100 - (144 * phase + 99) / 100;
  endfunction

  task automatic dump_naks();
    string kind;
    foreach (nak_log[i]) begin
      kind = nak_log[i].gbn ? "go-back-N NAK" : nak_log[i].copy ? "copy of" : "NAK";
      $display("  flit %0d, cycle %0d: %s %0d", nak_log[i].flit, nak_log[i].at, kind,
               nak_log[i].seq);
    end
  endtask

  // One cycle at MAX_LANES 8, where a flit is a single beat. A good data flit may
  // arrive and an outgoing flit may leave in the same cycle.
  task automatic cycle_step(input bit outgoing, input bit arrive, input int unsigned seq);
    cll_lcw_t lcw;
    if (arrive) begin
      lcw = '0;
      lcw.is_data = 1'b1;
      lcw.seq = SEQ_W'(seq);
      lcw.ack = SEQ_W'(1023);
      lcw.nak_seq = SEQ_W'(1023);
      lcw.slot_count = 4'd14;
      in_valid = 1'b1;
      in_beat = '0;
      in_beat.first = 1'b1;
      in_beat.last = 1'b1;
      in_beat.lcw = lcw;
      in_beat.status.good = 1'b1;
    end
    #0.1;
    if (outgoing) take_flit();
    @(negedge clk);
    flit_sent = 1'b0;
    nak_pop   = 1'b0;
    in_valid  = 1'b0;
    in_beat   = '0;
  endtask

  function automatic int nak_flit(input logic [SEQ_W-1:0] seq, input int unsigned nth);
    int unsigned n = 0;
    foreach (nak_log[i]) begin
      if (!nak_log[i].gbn && nak_log[i].seq == seq) begin
        if (n == nth) return int'(nak_log[i].flit);
        n++;
      end
    end
    return -1;
  endfunction

  function automatic int gbn_flit();
    foreach (nak_log[i]) if (nak_log[i].gbn) return int'(nak_log[i].flit);
    return -1;
  endfunction

  // A reorder overflow queues a go-back-N NAK for E, and no outgoing flit takes it
  // before the retrain. The resume resends go-back-N from E (Retrain and resume),
  // which answers the overflow, as the Contention table has the resume's go-back-N
  // replace a go-back-N NAK of the resume cycle. A go-back-N NAK for the same E on
  // the first flit after the resume asks for nothing new and restarts the partner's
  // go-back-N half a round trip into it.
  // Variant 0 has the overflowing flit finish decoding after the flush, variant 1
  // starts the retrain in the cycle after it, and variant 2 is the control, in
  // which an outgoing flit takes the NAK before the retrain.
  task automatic test_gbn_across_resume(input int unsigned variant);
    int unsigned e0 = errors;
    longint unsigned resume_cycle;
    int unsigned flits_before;
    string name;
    reset_all(FULL_WIDTH_LOG2);

    if (variant == 0) begin
      link_ctrl.active = 1'b0;
      link_ctrl.flush  = 1'b1;
      @(negedge clk);
      link_ctrl.flush = 1'b0;
      send_data(REORDER_DEPTH);
    end else begin
      send_data(REORDER_DEPTH);
      if (variant == 2) out_flit();
      link_ctrl.active = 1'b0;
      link_ctrl.flush  = 1'b1;
      @(negedge clk);
      link_ctrl.flush = 1'b0;
    end
    if ((variant == 2) != (gbn_flit() == 0)) fail("go-back-N NAK before the retrain not as set up");
    if (variant != 2 && !dut.u_nak.gbn_pending_q) fail("no go-back-N NAK pending in the retrain");

    idle_cycles(20);
    flits_before = flit_count;
    link_ctrl.active = 1'b1;
    link_ctrl.resume = 1'b1;
    link_ctrl.resume_seq = expected;
    resume_cycle = cycle;
    @(negedge clk);
    link_ctrl.resume = 1'b0;
    idle_cycles(2);
    out_flits(4);

    foreach (nak_log[i]) begin
      if (nak_log[i].gbn && nak_log[i].at >= resume_cycle) begin
        fail($sformatf(
             "go-back-N NAK for %0d on outgoing flit %0d after the resume",
             nak_log[i].seq,
             nak_log[i].flit - flits_before
             ));
      end
    end
    case (variant)
      0: name = "gbn_pending_after_flush";
      1: name = "gbn_pending_at_retrain";
      default: name = "gbn_taken_before_retrain";
    endcase
    finish_test(name, e0);
  endtask

  // MAX_LANES 8. Flits 1 to 19 are missing, their first NAKs go out lowest first,
  // and the copies of 1 and 2 sit at the head of the copy queue from flits 0 and 1.
  // The hold after flit 8 takes flit 9 and a reorder overflow's go-back-N NAK
  // takes flit 10, so the copy of 1 waits for flit 11. Flit 1 then arrives in the
  // cycle with no outgoing flit before flit 11. NAK order and copy: a copy whose
  // number no longer waits is dropped as it comes up, so the copy of 2 is the head
  // on flit 11, its own flit 10, and goes ahead of the due numbers. A dead head
  // dropped a cycle late would give flit 11 to a due number and flit 12 to the
  // hold, and the copy of 2 would be lost at its last ripe flit.
  // The control case has flit 1 arrive one cycle earlier, with flit 10.
  task automatic test_copy_behind_dead_head(input bit control);
    int unsigned e0 = errors;
    int unsigned fill_cycle;
    int unsigned next_flit;
    int first_nak_1;
    int first_nak_2;
    int copy_2;
    bit outgoing;
    bit arrive;
    fill_cycle = control ? 14 : 15;
    reset_all(3);
    send_data(0);
    send_data(20);
    idle_cycles(3);

    next_flit = 0;
    for (int unsigned c = 0; c < 24; c++) begin
      outgoing = paced_cycle(next_flit, 15) == c;
      arrive   = (c == 12) || (c == fill_cycle);
      cycle_step(outgoing, arrive, (c == 12) ? 40 : 1);
      if (outgoing) next_flit++;
    end
    out_flits(4);

    first_nak_1 = nak_flit(1, 0);
    first_nak_2 = nak_flit(2, 0);
    if (first_nak_1 != 0 || first_nak_2 != 1 || gbn_flit() != 10) begin
      fail($sformatf(
           "setup: first NAKs of 1 and 2 on flits %0d and %0d, go-back-N on flit %0d",
           first_nak_1,
           first_nak_2,
           gbn_flit()
           ));
    end
    copy_2 = nak_flit(2, 1);
    if (copy_2 < 0) fail("copy of 2 not sent, lost behind the dead head of 1");
    else if (copy_2 - first_nak_2 != 10)
      fail($sformatf("copy of 2 on its flit %0d, not 10", copy_2 - first_nak_2));
    if (errors != e0) dump_naks();
    finish_test(control ? "copy_after_head_dies_early" : "copy_behind_dead_head", e0);
  endtask

  // MAX_LANES 8. Flits 1 to 5 and 7 are missing and 6 is stored, so the copies of
  // 1 to 5 queue ahead of the copy of 7. A duplicate of 6 renews 1 to 5 at once,
  // and their copies die together, kill_delay cycles after the first NAK of 7. The
  // dead heads leave one per cycle, and the copy of 7 must still go on the first
  // flit from its flit 9 on that no other copy takes and no hold blocks, by its flit
  // 11 (NAK order and copy).
  int unsigned most_dead = 0;

  task automatic test_copies_die_together(input int unsigned phase, input int unsigned kill_delay);
    int unsigned e0 = errors;
    int unsigned next_flit;
    int unsigned dead;
    int first_nak_7;
    int copy_7;
    longint unsigned first_cycle;
    bit outgoing;
    bit arrive;
    bit killed;
    reset_all(3);
    send_data(0);
    send_data(6);
    send_data(8);
    idle_cycles(3);

    next_flit = 0;
    dead = 0;
    first_nak_7 = -1;
    killed = 1'b0;
    for (int unsigned c = 0; c < 60; c++) begin
      outgoing = paced_cycle(next_flit, phase) == c;
      arrive   = !killed && first_nak_7 >= 0 && cycle >= first_cycle + kill_delay;
      if (arrive) begin
        killed = 1'b1;
        dead   = 0;
        for (int unsigned k = 0; k < NAK_COPY_DEPTH; k++) begin
          if (k < dut.u_nak.u_copy.used_q && dut.u_nak.u_copy.slot_q[k].seq != SEQ_W'(7)) dead++;
        end
        if (dead > most_dead) most_dead = dead;
      end
      cycle_step(outgoing, arrive, 6);
      if (outgoing) next_flit++;
      if (first_nak_7 < 0 && nak_flit(7, 0) >= 0) begin
        first_nak_7 = nak_flit(7, 0);
        first_cycle = cycle;
      end
    end

    copy_7 = nak_flit(7, 1);
    if (first_nak_7 < 0) fail("setup: no first NAK of 7");
    else if (copy_7 < 0) fail($sformatf("copy of 7 lost, %0d copies died ahead of it", dead));
    else begin
      if (copy_7 - first_nak_7 < 9 || copy_7 - first_nak_7 > 11)
        fail($sformatf("copy of 7 on its flit %0d", copy_7 - first_nak_7));
      // A due number on a ripe flit of 7 before its copy took a flit the copy wins
      foreach (nak_log[i]) begin
        if (int'(nak_log[i].flit) >= first_nak_7 + 9 && int'(nak_log[i].flit) < copy_7 &&
            !nak_log[i].copy && !nak_log[i].gbn)
          fail($sformatf(
               "NAK of %0d took flit %0d, ripe for the copy of 7",
               nak_log[i].seq,
               nak_log[i].flit - first_nak_7
               ));
      end
    end
    if (errors != e0) begin
      $display("phase %0d, kill_delay %0d, %0d copies died ahead of the copy of 7", phase,
               kill_delay, dead);
      dump_naks();
    end
    finish_test($sformatf("copies_die_together_p%0d_d%0d", phase, kill_delay), e0);
  endtask

  // +only=resume, dead or burst runs one group
  string only;

  function automatic bit selected(input string group);
    return only == "" || only == group;
  endfunction

  function automatic bit needs_x8(input string group);
    if (MAX_LANES == 8 && REORDER_DEPTH == 32) return 1'b1;
    failed++;
    $display("FAIL %s: needs MAX_LANES 8 and REORDER_DEPTH 32", group);
    return 1'b0;
  endfunction

  initial begin
    if (!$value$plusargs("only=%s", only)) only = "";
    $display("REORDER_DEPTH %0d, MAX_LANES %0d", REORDER_DEPTH, MAX_LANES);
    if (selected("resume")) begin
      test_gbn_across_resume(2);
      test_gbn_across_resume(0);
      test_gbn_across_resume(1);
    end
    if (selected("dead") && needs_x8("dead")) begin
      test_copy_behind_dead_head(1'b1);
      test_copy_behind_dead_head(1'b0);
    end
    if (selected("burst") && needs_x8("burst")) begin
      for (int unsigned p = 0; p < 25; p++) begin
        for (int unsigned d = 0; d <= 14; d++) test_copies_die_together(p, d);
      end
      $display("most copies dead at once ahead of the copy of 7: %0d", most_dead);
      if (most_dead < 4) begin
        fail("setup: fewer than four copies died at once ahead of the live one");
        failed++;
      end
    end
    if (passed + failed == 0) begin
      failed++;
      $display("FAIL no case selected by +only=%s", only);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "probe cases failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (40000) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: probe bench did not finish");
  end

endmodule
