// Receive reorder engine. A good data flit numbered E goes straight to the unpacker
// while nothing is buffered, and any other good data flit inside the window is
// written to the reorder RAM at entry seq mod REORDER_DEPTH and released in order once
// E has passed it. Flit E also passes while the release of E-1 is under way, with
// its beats held in a small skid until the release is out, so that the receiver
// gets back to pass-through under backlog. A flit is classified on its first beat
// and committed on its last.
// A failed flit NAKs the NAK front on its first beat, because it most often is the
// next new data flit. The decode section finishes every flit it has started to emit,
// so a flush never reaches this engine, and only a partner restart drops a flit in
// progress.

`include "cll_assert.svh"

module cll_rx_reorder
  import cll_pkg::*;
#(
    parameter int unsigned REORDER_DEPTH = DEF_REORDER_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Only a few fields of the shared control structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cll_cfg_t       cfg_i,
    input cll_link_ctrl_t link_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic         in_valid_i,
    input cll_rx_beat_t in_i,

    output logic         out_valid_o,
    output cll_rx_beat_t out_o,

    output logic          fb_valid_o,
    output cll_feedback_t fb_o,

    output logic [SEQ_W-1:0] ack_o,
    output logic [SEQ_W-1:0] expected_o,

    output logic     nak_valid_o,
    output cll_nak_t nak_o,
    input  logic     nak_pop_i,
    // One pulse per outgoing flit whose link control is filled
    input  logic     flit_sent_i,

    output cll_ro_events_t events_o
);

  localparam int unsigned IDX_W = $clog2(REORDER_DEPTH);
  localparam int unsigned ROWS = REORDER_DEPTH * BEATS_PER_FLIT;
  localparam int unsigned ROW_W = $bits(cll_rx_status_t) + LCW_BITS + BEAT_BITS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam logic [SEQ_W-1:0] DEPTH_SEQ = SEQ_W'(REORDER_DEPTH);
  localparam logic [SEQ_W-1:0] HALF_SEQ = SEQ_W'(SEQ_HALF);
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(BEATS_PER_FLIT - 1);
  // A flit that passes behind the release of E-1 waits for at most the BEATS_PER_FLIT
  // release beats, and one more beat of the next flit can arrive before the skid drains
  localparam int unsigned SKID_DEPTH = BEATS_PER_FLIT + 1;
  localparam int unsigned SKID_W = $clog2(SKID_DEPTH + 1);

  typedef enum logic [1:0] {
    ACT_DROP  = 2'd0,
    ACT_PASS  = 2'd1,
    ACT_STORE = 2'd2
  } action_e;

  // Range of missing numbers marked, each starting at the NAK front
  typedef enum logic [1:0] {
    MARK_GAP    = 2'd0,
    MARK_WINDOW = 2'd1,
    MARK_FRONT  = 2'd2
  } mark_case_e;

  typedef struct packed {
    cll_rx_status_t status;
    cll_lcw_t lcw;
    logic [BEAT_BITS-1:0] data;
  } row_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_W-1:0] entry_of(logic [SEQ_W-1:0] seq);
    return seq[IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_ADDR_W-1:0] row_of(logic [IDX_W-1:0] entry,
                                                   logic [BEAT_IDX_W-1:0] beat);
    return ROW_ADDR_W'((ROW_ADDR_W'(entry) * ROW_ADDR_W'(BEATS_PER_FLIT)) + ROW_ADDR_W'(beat));
  endfunction

  // Window state
  logic [SEQ_W-1:0] expected_q;
  logic [SEQ_W-1:0] expected_d;
  logic [SEQ_W-1:0] release_q;
  logic [SEQ_W-1:0] release_d;
  logic [SEQ_W-1:0] nak_hi_q;
  logic [SEQ_W-1:0] nak_hi_d;
  logic [SEQ_W-1:0] sent_q;
  logic [SEQ_W-1:0] sent_d;
  logic [REORDER_DEPTH-1:0] occupied_q;
  logic [REORDER_DEPTH-1:0] occupied_d;
  logic [REORDER_DEPTH-1:0] complete_q;
  logic [REORDER_DEPTH-1:0] complete_d;

  // Flit in progress at the input
  logic in_beat_valid;
  logic [BEAT_IDX_W-1:0] in_beat_q;
  logic [BEAT_IDX_W-1:0] in_beat;
  action_e action_q;
  action_e action_d;
  action_e action;

  // Write stage
  logic write_valid_q;
  logic [ROW_ADDR_W-1:0] write_row_q;
  row_t write_data_q;
  logic write_last_q;
  logic [IDX_W-1:0] write_entry_q;

  // Release stage
  logic [BEAT_IDX_W-1:0] release_beat_q;
  logic [BEAT_IDX_W-1:0] release_beat_d;
  logic read_valid_q;
  logic [BEAT_IDX_W-1:0] read_beat_q;
  row_t read_data;

  // Pass skid
  cll_rx_beat_t skid_q[SKID_DEPTH];
  cll_rx_beat_t skid_d[SKID_DEPTH];
  logic [SKID_W-1:0] skid_count_q;
  logic [SKID_W-1:0] skid_count_d;
  logic skid_empty;

  assign skid_empty = skid_count_q == '0;

  logic read_enable;
  logic fresh;
  logic resume;
  assign fresh = link_ctrl_i.resume && link_ctrl_i.partner_fresh;
  assign resume = link_ctrl_i.resume && !link_ctrl_i.partner_fresh;

  // Input beat numbering
  assign in_beat_valid = in_valid_i && in_i.status.good;
  assign in_beat = in_i.first ? '0 : in_beat_q;

  // Classification on the first beat
  logic [SEQ_W-1:0] seq;
  logic [SEQ_W-1:0] ahead;
  logic [SEQ_W-1:0] from_release;
  logic [SEQ_W-1:0] held;
  logic in_window;
  logic is_ahead;
  logic [REORDER_DEPTH-1:0] release_onehot;
  logic others_stored;
  logic pass_ready;
  logic class_pass;
  logic class_store;
  logic class_duplicate;
  logic class_overflow;
  logic idle_nak;
  logic idle_behind;
  logic seen_sent;

  assign seq = in_i.lcw.seq;
  assign ahead = seq - expected_q;
  assign from_release = seq - release_q;
  assign held = expected_q - release_q;
  assign in_window = from_release < DEPTH_SEQ;
  assign is_ahead = (ahead != '0) && (ahead < HALF_SEQ);
  assign release_onehot = REORDER_DEPTH'(1) << entry_of(release_q);
  assign others_stored = |(occupied_q & ~release_onehot);

  // E may pass once every earlier flit is released or in its last release, which
  // then ends by the flit's last beat. The release of E-1 starts only on an empty
  // skid, so its beats are all older than the skid's.
  assign pass_ready = !others_stored &&
      ((held == '0) || ((held == SEQ_W'(1)) && complete_q[entry_of(
      release_q
  )] && skid_empty));
  assign seen_sent = (ahead < HALF_SEQ);

  always_comb begin
    class_pass      = 1'b0;
    class_store     = 1'b0;
    class_duplicate = 1'b0;
    class_overflow  = 1'b0;
    idle_nak        = 1'b0;
    idle_behind     = 1'b0;
    if (in_i.lcw.is_data) begin
      if (ahead == '0) begin
        class_pass = pass_ready;
        class_store = !pass_ready && in_window;
        class_overflow = !pass_ready && !in_window;
      end else if (is_ahead) begin
        class_store = in_window && !occupied_q[entry_of(seq)];
        class_duplicate = in_window && occupied_q[entry_of(seq)];
        class_overflow = !in_window;
      end else begin
        class_duplicate = 1'b1;
      end
    end else begin
      idle_nak = is_ahead;
      idle_behind = (ahead != '0) && !is_ahead;
    end
  end

  always_comb begin
    action = action_q;
    if (in_beat_valid && in_i.first) begin
      if (class_pass) begin
        action = ACT_PASS;
      end else if (class_store) begin
        action = ACT_STORE;
      end else begin
        action = ACT_DROP;
      end
    end
    action_d = action;
    if ((in_beat_valid && in_i.last) || fresh) begin
      action_d = ACT_DROP;
    end
  end

  // Commit on the last beat
  logic commit;
  logic [SEQ_W-1:0] commit_seq_q;
  logic [SEQ_W-1:0] commit_seq;
  logic idle_nak_q;
  logic commit_idle_nak;
  logic seen_sent_q;
  logic commit_seen_sent;
  logic is_data_q;
  logic commit_is_data;

  assign commit_idle_nak = in_i.first ? idle_nak : idle_nak_q;
  assign commit_seen_sent = in_i.first ? seen_sent : seen_sent_q;
  assign commit_is_data = in_i.first ? in_i.lcw.is_data : is_data_q;
  assign commit = in_beat_valid && in_i.last && !fresh;
  assign commit_seq = in_i.first ? seq : commit_seq_q;

  // Run of buffered successors after E
  logic [REORDER_DEPTH-1:0] free_entries;
  logic run_found;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IDX_W-1:0] run_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IDX_W-1:0] run_length;

  assign free_entries = ~occupied_q;

  cll_rx_reorder_first #(
      .WIDTH(REORDER_DEPTH)
  ) u_run_first (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .bits_i    (free_entries),
      .start_i   (entry_of(expected_q + SEQ_W'(1))),
      .found_o   (run_found),
      .index_o   (run_index),
      .distance_o(run_length)
  );

  // A failed flit most often is new data only while the sender sends new data,
  // which the last good data flit shows by raising the sent bound. Resends in a
  // long go-back-N would otherwise NAK numbers the sender has not reached.
  logic new_data_q;

  // The forget of a resume waits for a cycle with no flit at the input
  logic resume_pending_q;
  logic resume_forget;

  assign resume_forget = (resume || resume_pending_q) && !in_valid_i;

  // Failed flit while active, the whole flit known bad on its first beat
  logic failed_flit;
  logic early_nak;

  assign failed_flit = in_valid_i && in_i.first && !in_i.status.good &&
      !in_i.status.train_seen && link_ctrl_i.active && !link_ctrl_i.resume;
  assign early_nak = failed_flit && new_data_q && ((nak_hi_q - release_q) < DEPTH_SEQ);

  assign read_enable = (release_q != expected_q) && complete_q[entry_of(
      release_q
  )] && (skid_empty || release_beat_q != '0) && !fresh;

  // Missing numbers and window update
  logic mark_valid;
  mark_case_e mark_case;
  logic [SEQ_W-1:0] mark_end;
  logic [REORDER_DEPTH-1:0] mark_bits;
  logic fill_valid;
  logic [IDX_W-1:0] fill_entry;
  logic gbn_request;
  logic [SEQ_W-1:0] window_end;
  logic [SEQ_W-1:0] advanced;
  logic forget_valid;
  logic [IDX_W:0] forget_count;
  logic [SEQ_W-1:0] sent_seen;
  logic sent_raise;
  logic renew_valid;
  logic [IDX_W:0] renew_count;
  logic [SEQ_W-1:0] commit_ahead;
  logic [SEQ_W-1:0] held_ahead;
  logic [SEQ_W-1:0] front_ahead;
  logic store_gap;
  logic expected_moves;

  assign front_ahead = nak_hi_q - expected_q;
  assign held_ahead = commit_seq_q - expected_q;
  assign store_gap = commit && action == ACT_STORE && commit_seq != expected_q;
  assign expected_moves = commit && (action == ACT_PASS ||
                                     (action == ACT_STORE && commit_seq == expected_q));

  assign window_end = release_q + DEPTH_SEQ;

  always_comb begin
    expected_d   = expected_q;
    release_d    = release_q;
    nak_hi_d     = nak_hi_q;
    sent_d       = sent_q;
    forget_valid = 1'b0;
    occupied_d   = occupied_q;
    complete_d   = complete_q;
    mark_valid   = 1'b0;
    mark_case    = MARK_GAP;
    mark_end     = nak_hi_q;
    fill_valid   = 1'b0;
    fill_entry   = entry_of(commit_seq);
    advanced     = expected_q;

    // Store completes on the write of its last beat
    if (write_valid_q && write_last_q) begin
      complete_d[write_entry_q] = 1'b1;
    end

    if (commit && action == ACT_PASS) begin
      expected_d = commit_seq + SEQ_W'(1);
      release_d  = commit_seq + SEQ_W'(1);
      fill_valid = 1'b1;
    end

    if (commit && action == ACT_STORE) begin
      occupied_d[entry_of(commit_seq)] = 1'b1;
      fill_valid = 1'b1;
      if (commit_seq == expected_q) begin
        // E moves past this flit and every buffered successor, up to the window end
        advanced = expected_q + SEQ_W'(1) + SEQ_W'(run_length);
        if (!run_found || (SEQ_W'(run_length) >= (DEPTH_SEQ - held - SEQ_W'(1)))) begin
          advanced = window_end;
        end
        expected_d = advanced;
      end
    end

    // NAK front. Each case needs one compare against the registered front. When E
    // moves, the run it passes ends at or below a front ahead of E, because nothing
    // from the front on is stored, so the front only follows E when it equals E.
    if (store_gap && (commit_seq - expected_q) >= front_ahead) begin
      mark_valid = (commit_seq != nak_hi_q);
      mark_end   = commit_seq;
      nak_hi_d   = commit_seq + SEQ_W'(1);
    end

    if (commit && commit_idle_nak) begin
      if ((commit_seq - release_q) > DEPTH_SEQ) begin
        mark_valid = (nak_hi_q != window_end);
        mark_case  = MARK_WINDOW;
        mark_end   = window_end;
      end else begin
        mark_valid = (commit_seq - expected_q) > front_ahead;
        mark_end   = commit_seq;
      end
      if (mark_valid) begin
        nak_hi_d = mark_end;
      end
    end

    if (early_nak) begin
      mark_valid = 1'b1;
      mark_case  = MARK_FRONT;
      mark_end   = nak_hi_q + SEQ_W'(1);
      nak_hi_d   = mark_end;
    end

    if (expected_moves && front_ahead == '0) begin
      nak_hi_d = expected_d;
    end

    // A data flit below S is a resend. The sender resends in the order of the
    // NAKs it took, so a NAKed number below it that is still missing lost its
    // NAK or its replay and is NAKed again now.
    commit_ahead = in_i.first ? ahead : held_ahead;
    renew_valid = commit && commit_is_data && commit_seen_sent && commit_ahead != '0 &&
        commit_ahead < (sent_q - expected_q);
    renew_count = (commit_ahead >= DEPTH_SEQ) ? (IDX_W + 1)'(REORDER_DEPTH) : (IDX_W + 1)'(commit_ahead);

    // Sent bound: a data flit s shows s sent, an idle shows its seq the next. It
    // only moves up, so stored flits stay below it even from a broken partner.
    sent_seen = commit_is_data ? commit_seq + SEQ_W'(1) : commit_seq;
    sent_raise = commit && commit_seen_sent && (sent_seen - expected_q) < HALF_SEQ &&
        (sent_seen - expected_q) > (sent_q - expected_q);
    if (sent_raise) begin
      sent_d = sent_seen;
    end

    // Early NAKs from the sent bound up named numbers never sent, so forget them
    // after a good idle and at resume. Neither moves E or marks a number.
    forget_count = (IDX_W + 1)'(nak_hi_q - sent_d);
    forget_valid = (front_ahead > (sent_q - expected_q)) &&
        ((commit && commit_seen_sent && !commit_is_data && front_ahead > (sent_seen - expected_q)) ||
         resume_forget);
    if (forget_valid) begin
      nak_hi_d = sent_d;
    end

    // Release reads the oldest complete entry, one beat a cycle. A flit passing
    // behind it commits no earlier than the last read, and then R moves past both.
    if (read_enable && release_beat_q == LAST_BEAT) begin
      occupied_d[entry_of(release_q)] = 1'b0;
      complete_d[entry_of(release_q)] = 1'b0;
      if (!(commit && action == ACT_PASS)) begin
        release_d = release_q + SEQ_W'(1);
      end
    end

    if (fresh) begin
      expected_d   = '0;
      release_d    = '0;
      nak_hi_d     = '0;
      sent_d       = '0;
      forget_valid = 1'b0;
      occupied_d   = '0;
      complete_d   = '0;
      mark_valid   = 1'b0;
      fill_valid   = 1'b0;
    end
  end

  // Mark decode. Each case decodes its own range from the front, so the case,
  // which the classification of the flit settles late, only picks a vector at the
  // end. A range from the front to a flit's seq serves a gap and an idle inside
  // the window alike.
  logic [IDX_W:0] gap_count;
  logic [IDX_W:0] window_count;
  logic [REORDER_DEPTH-1:0] gap_bits;
  logic [REORDER_DEPTH-1:0] window_bits;
  logic [REORDER_DEPTH-1:0] front_bits;

  assign gap_count = (IDX_W + 1)'(commit_seq - nak_hi_q);
  assign window_count = (IDX_W + 1)'(window_end - nak_hi_q);

  always_comb begin
    for (int unsigned i = 0; i < REORDER_DEPTH; i++) begin
      logic [IDX_W-1:0] offset;
      offset         = IDX_W'(i) - entry_of(nak_hi_q);
      gap_bits[i]    = {1'b0, offset} < gap_count;
      window_bits[i] = {1'b0, offset} < window_count;
      front_bits[i]  = offset == '0;
    end
  end

  always_comb begin
    mark_bits = '0;
    if (mark_valid) begin
      unique case (mark_case)
        MARK_WINDOW: mark_bits = window_bits;
        MARK_FRONT:  mark_bits = front_bits;
        default:     mark_bits = gap_bits;
      endcase
    end
  end

  assign gbn_request = in_beat_valid && in_i.first && class_overflow && !fresh;

  // Release read, starting a flit only once the skid is out
  assign release_beat_d = fresh ? '0 :
      !read_enable ? release_beat_q :
      (release_beat_q == LAST_BEAT) ? '0 : release_beat_q + BEAT_IDX_W'(1);

  row_t write_data;

  assign write_data.status = in_i.status;
  assign write_data.lcw = in_i.lcw;
  assign write_data.data = in_i.data;

  cll_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_valid_q),
      .waddr_i(write_row_q),
      .wdata_i(write_data_q),
      .re_i   (read_enable),
      .raddr_i(row_of(entry_of(release_q), release_beat_q)),
      .rdata_o(read_data)
  );

  // NAK tracker
  logic nak_sent;
  logic renak;

  cll_rx_reorder_nak #(
      .DEPTH(REORDER_DEPTH)
  ) u_nak (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (fresh),
      .expected_i       (expected_q),
      .occupied_i       (occupied_d),
      .renak_interval_i (cfg_i.renak_interval),
      .width_log2_i     (link_ctrl_i.width_log2),
      .flit_sent_i      (flit_sent_i),
      .mark_valid_i     (mark_valid),
      .mark_first_i     (entry_of(nak_hi_q)),
      .mark_bits_i      (mark_bits),
      .forget_valid_i   (forget_valid),
      .renew_valid_i    (renew_valid),
      .range_first_i    (renew_valid ? entry_of(expected_q) : entry_of(sent_d)),
      .range_count_i    (renew_valid ? renew_count : forget_count),
      .renew_count_i    (renew_count),
      .fill_valid_i     (fill_valid),
      .fill_entry_i     (fill_entry),
      .arrive_valid_i   (commit && commit_is_data),
      .arrive_first_i   (in_i.first),
      .arrive_beat_seq_i(seq),
      .arrive_held_seq_i(commit_seq_q),
      .gbn_request_i    (gbn_request),
      .resume_i         (resume),
      .nak_valid_o      (nak_valid_o),
      .nak_o            (nak_o),
      .nak_pop_i        (nak_pop_i),
      .nak_sent_o       (nak_sent),
      .renak_o          (renak)
  );

  // Output beat: release, then skid, then pass-through. A passing beat goes into
  // the skid while a release beat or an older skid beat is due or a release read
  // starts, and the skid drains on cycles without a release beat.
  logic pass_beat;
  logic pass_direct;
  logic skid_push;
  logic skid_pop;
  logic out_valid_d;
  cll_rx_beat_t out_d;

  assign pass_beat = in_beat_valid && action == ACT_PASS && !fresh;
  assign pass_direct = pass_beat && skid_empty && !read_valid_q && !read_enable;
  assign skid_push = pass_beat && !pass_direct;
  assign skid_pop = !skid_empty && !read_valid_q;

  always_comb begin
    out_valid_d = 1'b0;
    out_d = in_i;
    if (read_valid_q) begin
      out_valid_d = 1'b1;
      out_d.first = (read_beat_q == '0);
      out_d.last = (read_beat_q == LAST_BEAT);
      out_d.lcw = read_data.lcw;
      out_d.status = read_data.status;
      out_d.data = read_data.data;
    end else if (!skid_empty) begin
      out_valid_d = 1'b1;
      out_d = skid_q[0];
    end else if (pass_direct) begin
      out_valid_d = 1'b1;
    end
  end

  // Skid shifts toward entry 0, and a restart empties it
  always_comb begin
    logic [SKID_W-1:0] fill;
    skid_d = skid_q;
    fill   = skid_count_q;
    if (skid_pop) begin
      for (int unsigned i = 0; i + 1 < SKID_DEPTH; i++) begin
        skid_d[i] = skid_q[i+1];
      end
      fill = skid_count_q - SKID_W'(1);
    end
    for (int unsigned i = 0; i < SKID_DEPTH; i++) begin
      if (skid_push && fill == SKID_W'(i)) begin
        skid_d[i] = in_i;
      end
    end
    skid_count_d = fill + SKID_W'(skid_push);
    if (fresh) begin
      skid_count_d = '0;
    end
  end

  // Feedback from every good flit
  cll_feedback_t fb_d;

  assign fb_d.ack = in_i.lcw.ack;
  assign fb_d.nak_seq = in_i.lcw.nak_seq;
  assign fb_d.nak_gbn = in_i.lcw.nak_gbn;
  assign fb_d.credit_vc = in_i.lcw.credit_vc;
  assign fb_d.credit = in_i.lcw.credit;

  // Events
  cll_ro_events_t events_d;
  logic first_good;

  assign first_good = in_beat_valid && in_i.first;

  always_comb begin
    events_d = '0;
    events_d.good_flit = first_good;
    events_d.data_flit = first_good && in_i.lcw.is_data;
    events_d.idle_flit = first_good && !in_i.lcw.is_data;
    events_d.duplicate = first_good && class_duplicate;
    events_d.overflow_gbn = first_good && class_overflow;
    events_d.nak_sent = nak_sent;
    events_d.renak = renak;
    events_d.proto_error = first_good && idle_behind;
    events_d.fresh_discard = fresh && (|occupied_q);
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q       <= '0;
      release_q        <= '0;
      nak_hi_q         <= '0;
      sent_q           <= '0;
      resume_pending_q <= 1'b0;
      new_data_q       <= 1'b0;
      occupied_q       <= '0;
      complete_q       <= '0;
      in_beat_q        <= '0;
      action_q         <= ACT_DROP;
      commit_seq_q     <= '0;
      idle_nak_q       <= 1'b0;
      seen_sent_q      <= 1'b0;
      is_data_q        <= 1'b0;
      release_beat_q   <= '0;
      skid_count_q     <= '0;
      read_valid_q     <= 1'b0;
      read_beat_q      <= '0;
      write_valid_q    <= 1'b0;
      write_last_q     <= 1'b0;
      write_row_q      <= '0;
      write_entry_q    <= '0;
      out_valid_o      <= 1'b0;
      fb_valid_o       <= 1'b0;
      fb_o             <= '0;
      events_o         <= '0;
    end else begin
      expected_q       <= expected_d;
      release_q        <= release_d;
      nak_hi_q         <= nak_hi_d;
      sent_q           <= sent_d;
      resume_pending_q <= (resume || resume_pending_q) && in_valid_i && !fresh;
      if (link_ctrl_i.resume) begin
        new_data_q <= 1'b0;
      end else if (commit && commit_is_data) begin
        new_data_q <= sent_raise;
      end
      occupied_q     <= occupied_d;
      complete_q     <= complete_d;
      action_q       <= action_d;
      release_beat_q <= release_beat_d;
      skid_count_q   <= skid_count_d;
      read_valid_q   <= read_enable;
      read_beat_q    <= release_beat_q;
      out_valid_o    <= out_valid_d;
      fb_valid_o     <= first_good && !fresh;
      events_o       <= events_d;

      if (in_beat_valid) begin
        in_beat_q <= in_beat + BEAT_IDX_W'(1);
      end
      if (in_beat_valid && in_i.first) begin
        commit_seq_q <= seq;
        idle_nak_q   <= idle_nak;
        seen_sent_q  <= seen_sent;
        is_data_q    <= in_i.lcw.is_data;
        fb_o         <= fb_d;
      end
      // A restart drops the flit in progress, so its last beat must not NAK
      if (fresh) begin
        idle_nak_q  <= 1'b0;
        seen_sent_q <= 1'b0;
      end

      write_valid_q <= in_beat_valid && action == ACT_STORE && !fresh;
      write_last_q  <= in_i.last;
      write_row_q   <= row_of(entry_of(commit_seq), in_beat);
      write_entry_q <= entry_of(commit_seq);
    end
  end

  // Wide data registers carry no reset
  always_ff @(posedge clk_i) begin
    if (in_beat_valid) begin
      write_data_q <= write_data;
    end
    skid_q <= skid_d;
    out_o  <= out_d;
  end

  assign ack_o = release_q - SEQ_W'(1);
  assign expected_o = expected_q;

  // Assertions
  logic [SEQ_W-1:0] last_out_seq_q;
  logic out_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_out_seq_q <= '0;
      out_seen_q     <= 1'b0;
    end else if (fresh) begin
      out_seen_q <= 1'b0;
    end else if (out_valid_o && out_o.first) begin
      last_out_seq_q <= out_o.lcw.seq;
      out_seen_q     <= 1'b1;
    end
  end

  // Back to pass-through. Once nothing is stored or being read, every cycle without
  // a passing beat drains one skid beat and no cycle adds one, so the skid is out
  // within SKID_DEPTH such cycles. Under backlog at x4 most flits bring one.
  logic [SKID_W:0] drain_gaps_q;
  logic settled;

  assign settled = (held == '0) && !(|occupied_q) && !read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_gaps_q <= '0;
    end else if (!settled || skid_empty || fresh) begin
      drain_gaps_q <= '0;
    end else if (!pass_beat && drain_gaps_q <= (SKID_W + 1)'(SKID_DEPTH)) begin
      drain_gaps_q <= drain_gaps_q + 1'b1;
    end
  end

  `CLL_ASSERT(back_to_pass_a, drain_gaps_q <= (SKID_W + 1)'(SKID_DEPTH), clk_i, rst_ni)

  `CLL_ASSERT_INIT(depth_power_of_two_a, REORDER_DEPTH == (1 << IDX_W))
  `CLL_ASSERT_INIT(depth_range_a, REORDER_DEPTH >= 32 && REORDER_DEPTH <= 256)
  `CLL_ASSERT(released_in_order_a,
              !(out_valid_o && out_o.first && out_seen_q) || out_o.lcw.seq == last_out_seq_q + 1'b1,
              clk_i, rst_ni)
  `CLL_ASSERT(release_not_past_expected_a, (expected_q - release_q) <= DEPTH_SEQ, clk_i, rst_ni)
  `CLL_ASSERT(sent_not_behind_a, (sent_q - expected_q) < HALF_SEQ, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(early_nak_with_commit_a, early_nak && commit, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(forget_with_mark_a, forget_valid && mark_valid, clk_i, rst_ni)
  `CLL_ASSERT(front_bounds_run_a,
              !expected_moves || front_ahead == '0 || (expected_d - expected_q) <= front_ahead,
              clk_i, rst_ni)
  `CLL_ASSERT(nak_hi_in_window_a, (nak_hi_q - expected_q) <= (release_q + DEPTH_SEQ - expected_q),
              clk_i, rst_ni)
  `CLL_ASSERT_NEVER(store_twice_a, commit && action == ACT_STORE && occupied_q[entry_of(commit_seq
                    )], clk_i, rst_ni)
  `CLL_ASSERT_NEVER(skid_overflow_a, skid_push && !skid_pop && skid_count_q == SKID_W'(SKID_DEPTH),
                    clk_i, rst_ni)
  `CLL_ASSERT(
      pass_after_release_a,
      !(commit && action == ACT_PASS) || (held == '0) || ((held == SEQ_W'(1)) && read_enable && release_beat_q == LAST_BEAT),
      clk_i, rst_ni)
  `CLL_ASSERT_NEVER(write_read_same_entry_a,
                    write_valid_q && read_enable && write_entry_q == entry_of(release_q), clk_i,
                    rst_ni)
  `CLL_ASSERT(released_data_only_a, !out_valid_o || (out_o.lcw.is_data && out_o.status.good),
              clk_i, rst_ni)
  `CLL_ASSERT(
      nak_in_window_a,
      !(nak_valid_o && !nak_o.gbn) || ((nak_o.seq - expected_q) < (release_q + DEPTH_SEQ - expected_q)),
      clk_i, rst_ni)
  `CLL_ASSERT(first_beat_starts_flit_a, !(in_beat_valid && !in_i.first) || in_beat_q != '0, clk_i,
              rst_ni)

  // Every beat of a passed flit reaches the unpacker, even across a flush, and no
  // other flit starts before its last beat, because the first beats cannot be
  // recalled from the unpacker.
  `CLL_ASSERT(
      passed_flit_whole_a,
      !(action_q == ACT_PASS && in_valid_i) || fresh || (in_beat_valid && !in_i.first && (pass_direct || skid_push)),
      clk_i, rst_ni)

endmodule
