// Unit testbench of the receive unpacker


module tb_cll_rx_unpacker
  import cll_pkg::*;
#(
    parameter int unsigned RX_VC_SLOTS = DEF_RX_VC_SLOTS,
    parameter int unsigned SEED = 1
);

  localparam int unsigned BANKS = BEAT_SLOTS;
  localparam int unsigned ROWS = RX_VC_SLOTS / BANKS;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef logic [SLOT_BITS-1:0] slot_t;

  // Expected message word
  typedef struct packed {
    logic [AXIS_SLOTS-1:0][SLOT_BITS-1:0] data;
    logic [2:0] count;
    logic last;
    logic may_end_empty;  // truncated here: TLAST, or no TLAST and an empty TLAST word next
  } word_t;

  // One cycle of stimulus
  typedef struct packed {
    logic valid;
    logic pulse;
    cll_rx_beat_t beat;
  } drive_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cll_link_ctrl_t link_ctrl;
  logic in_valid;
  cll_rx_beat_t in_beat;
  logic [NUM_VC-1:0] tvalid;
  logic [NUM_VC-1:0] tready;
  logic [NUM_VC-1:0][AXIS_DATA_W-1:0] tdata;
  logic [NUM_VC-1:0][AXIS_KEEP_W-1:0] tkeep;
  logic [NUM_VC-1:0] tlast;
  logic [NUM_VC-1:0][2:0] freed;
  logic [NUM_VC-1:0][SLOT_ACC_W-1:0] used;
  cll_up_events_t events;

  always #1.389 clk = ~clk;

  cll_rx_unpacker #(
      .RX_VC_SLOTS(RX_VC_SLOTS)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_ctrl_i    (link_ctrl),
      .in_valid_i     (in_valid),
      .in_i           (in_beat),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tlast_o (tlast),
      .freed_o        (freed),
      .used_o         (used),
      .events_o       (events)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;

  task automatic check(input string name, input bit condition);
    if (condition) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  function automatic void error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Traffic model
  int cycle = 0;
  drive_t drive_q[$];
  word_t expect_q[NUM_VC][$];
  bit pending_empty[NUM_VC];
  int msg_len[NUM_VC];
  int msg_pos[NUM_VC];
  slot_t chunk[NUM_VC][AXIS_SLOTS];
  int chunk_count[NUM_VC];
  int outstanding[NUM_VC];
  int written[NUM_VC];
  slot_t model_ram[NUM_VC][RX_VC_SLOTS];
  int max_msg_slots = MSG_MAX_SLOTS;
  int forced_length[NUM_VC];
  bit single_slot_msgs = 1'b0;
  bit allow_drop = 1'b0;
  int max_gap = 2;
  int ready_pct[NUM_VC];
  int stall_left[NUM_VC];

  // Observed counts
  int words_seen = 0;
  int msg_seen = 0;
  int msg_out_pulses = 0;
  int overflow_pulses = 0;
  int truncated_pulses = 0;
  int expect_overflow_pulses = 0;
  int expect_truncated = 0;
  int freed_errors = 0;
  int used_errors = 0;
  int axi_errors = 0;
  int valid_in_reset = 0;

  function automatic slot_t random_slot();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void push_word(input int vc, input bit last);
    word_t word;
    word = '0;
    for (int i = 0; i < chunk_count[vc]; i++) word.data[i] = chunk[vc][i];
    word.count = 3'(chunk_count[vc]);
    word.last  = last;
    expect_q[vc].push_back(word);
    chunk_count[vc] = 0;
  endfunction

  // Next slot of a channel's message stream, with its message end bit
  function automatic void next_slot(input int vc, output slot_t slot, output bit is_end);
    if (msg_pos[vc] == 0) begin
      if (forced_length[vc] != 0) msg_len[vc] = forced_length[vc];
      else msg_len[vc] = single_slot_msgs ? 1 : pick(1, max_msg_slots);
    end
    slot = random_slot();
    msg_pos[vc]++;
    is_end = (msg_pos[vc] == msg_len[vc]);
    chunk[vc][chunk_count[vc]] = slot;
    chunk_count[vc]++;
    if (is_end || chunk_count[vc] == AXIS_SLOTS) push_word(vc, is_end);
    if (is_end) msg_pos[vc] = 0;
  endfunction

  // Close every open message, as the unpacker does after a partner restart
  function automatic void truncate_model();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (msg_pos[vc] != 0) begin
        expect_truncated++;
        if (chunk_count[vc] != 0) begin
          push_word(vc, 1'b1);
        end else if (expect_q[vc].size() != 0) begin
          expect_q[vc][$].last = 1'b1;
          expect_q[vc][$].may_end_empty = 1'b1;
        end else begin
          push_word(vc, 1'b1);
        end
        msg_pos[vc] = 0;
      end
    end
  endfunction

  function automatic void enqueue_idle(input int cycles);
    drive_t entry;
    for (int i = 0; i < cycles; i++) begin
      logic [$bits(cll_rx_beat_t)+31:0] noise;
      for (int w = 0; w < $bits(cll_rx_beat_t); w += 32) noise[w+:32] = $urandom();
      entry = '0;
      entry.beat = noise[$bits(cll_rx_beat_t)-1:0];
      drive_q.push_back(entry);
    end
  endfunction

  function automatic void enqueue_pulse();
    drive_t entry;
    entry = '0;
    entry.pulse = 1'b1;
    drive_q.push_back(entry);
  endfunction

  // Build one flit of n slots for a channel and queue its beats. The pulse,
  // when asked for, goes between the first and second beat.
  function automatic void enqueue_flit(input int vc, input int n, input bit pulse_mid = 1'b0);
    logic [FLIT_BITS-1:0] flit;
    cll_lcw_t lcw;
    drive_t entry;
    bit dropped_in_beat[BEATS_PER_FLIT];
    flit = '0;
    lcw  = '0;
    for (int b = 0; b < BEATS_PER_FLIT; b++) dropped_in_beat[b] = 1'b0;
    for (int k = 0; k < n; k++) begin
      slot_t slot;
      bit is_end;
      next_slot(vc, slot, is_end);
      flit[k*SLOT_BITS+:SLOT_BITS] = slot;
      lcw.slot_last[k] = is_end;
      if (outstanding[vc] < RX_VC_SLOTS) begin
        outstanding[vc]++;
        model_ram[vc][written[vc]%RX_VC_SLOTS] = slot;
        written[vc]++;
      end else begin
        // Only single-slot messages are overflowed, so the dropped slot is a whole word
        if (!allow_drop) error("testbench overran the channel buffer outside the overflow case");
        dropped_in_beat[k/BANKS] = 1'b1;
        void'(expect_q[vc].pop_back());
      end
    end
    lcw.is_data = 1'b1;
    lcw.seq = 10'($urandom());
    lcw.ack = 10'($urandom());
    lcw.slot_count = SLOT_CNT_W'(n);
    lcw.slot_vc = 3'(vc);
    flit[LCW_BYTE*8+:LCW_BITS] = lcw;
    for (int i = CRC_BYTE; i < FLIT_BYTES; i++) flit[i*8+:8] = 8'($urandom());
    for (int b = 0; b < BEATS_PER_FLIT; b++) begin
      if (dropped_in_beat[b]) expect_overflow_pulses++;
      if (b == 1 && pulse_mid) begin
        enqueue_pulse();
        enqueue_idle(1);
      end else begin
        enqueue_idle(pick(0, max_gap));
      end
      entry = '0;
      entry.valid = 1'b1;
      entry.beat.first = (b == 0);
      entry.beat.last = (b == BEATS_PER_FLIT - 1);
      entry.beat.lcw = lcw;
      entry.beat.status.good = 1'b1;
      entry.beat.data = flit[b*BEAT_BITS+:BEAT_BITS];
      drive_q.push_back(entry);
    end
  endfunction

  // Per-cycle driver and monitor
  int beat_slots_1 = 0;
  int beat_vc_1 = 0;
  int accepted_2 = 0;
  int accepted_vc_2 = 0;
  int used_model[NUM_VC];
  int departed_1[NUM_VC];
  bit hold_valid[NUM_VC];
  logic [AXIS_DATA_W-1:0] hold_data[NUM_VC];
  logic [AXIS_KEEP_W-1:0] hold_keep[NUM_VC];
  logic hold_last[NUM_VC];
  int first_beat_cycle = 0;
  int first_valid_cycle[NUM_VC];

  function automatic int slots_in_beat(input cll_rx_beat_t beat, input int index);
    int first_position;
    int count;
    first_position = index * BANKS;
    count = int'(beat.lcw.slot_count) - first_position;
    if (count < 0) count = 0;
    if (count > BANKS) count = BANKS;
    return count;
  endfunction

  int beat_index_model = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    drive_t entry;
    entry = '0;
    if (rst_n && drive_q.size() != 0) entry = drive_q.pop_front();
    in_valid = entry.valid;
    in_beat = entry.beat;
    link_ctrl = '0;
    link_ctrl.partner_fresh = entry.pulse;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (stall_left[vc] > 0) begin
        stall_left[vc]--;
        tready[vc] = 1'b0;
      end else begin
        tready[vc] = (pick(0, 99) < ready_pct[vc]);
        if (ready_pct[vc] > 0 && ready_pct[vc] < 100 && pick(0, 199) == 0) begin
          stall_left[vc] = pick(5, 60);
        end
      end
    end
    #0.1;
    if (!rst_n) begin
      for (int vc = 0; vc < NUM_VC; vc++) if (tvalid[vc]) valid_in_reset++;
    end else begin
      monitor();
    end
  end

  function automatic void monitor();
    int accepted;
    // Receive accounting with the extraction stage: a beat counts two cycles
    // after it is presented, a departure one cycle after it happens
    if (accepted_2 != 0) used_model[accepted_vc_2] += accepted_2;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      used_model[vc] -= departed_1[vc];
      departed_1[vc] = 0;
      if (int'(used[vc]) != used_model[vc]) begin
        used_errors++;
        error($sformatf("vc %0d used %0d, expected %0d", vc, used[vc], used_model[vc]));
        used_model[vc] = int'(used[vc]);
      end
    end
    accepted = beat_slots_1;
    if (accepted > RX_VC_SLOTS - used_model[beat_vc_1]) begin
      accepted = RX_VC_SLOTS - used_model[beat_vc_1];
    end
    accepted_2 = accepted;
    accepted_vc_2 = beat_vc_1;
    beat_slots_1 = 0;
    if (in_valid) begin
      int index;
      index = in_beat.first ? 0 : beat_index_model;
      beat_index_model = index + 1;
      beat_slots_1 = slots_in_beat(in_beat, index);
      beat_vc_1 = int'(in_beat.lcw.slot_vc);
      if (in_beat.first) first_beat_cycle = cycle;
    end

    for (int vc = 0; vc < NUM_VC; vc++) begin
      // Master port rules
      if (hold_valid[vc] && !(tvalid[vc] && tdata[vc] == hold_data[vc] &&
                              tkeep[vc] == hold_keep[vc] && tlast[vc] == hold_last[vc])) begin
        axi_errors++;
        error($sformatf("vc %0d word changed before TREADY", vc));
      end
      hold_valid[vc] = tvalid[vc] && !tready[vc];
      hold_data[vc]  = tdata[vc];
      hold_keep[vc]  = tkeep[vc];
      hold_last[vc]  = tlast[vc];
      if (tvalid[vc] && first_valid_cycle[vc] < 0) first_valid_cycle[vc] = cycle;

      if (tvalid[vc] && tready[vc]) begin
        departed_1[vc] = check_word(vc);
      end else if (freed[vc] != 0) begin
        freed_errors++;
        error($sformatf("vc %0d freed %0d without a transfer", vc, freed[vc]));
      end
      if (events.msg_out[vc] != (tvalid[vc] && tready[vc] && tlast[vc])) begin
        error($sformatf("vc %0d msg_out pulse does not match TLAST transfer", vc));
      end
      if (events.msg_out[vc]) msg_out_pulses++;
      if (events.buf_overflow[vc]) overflow_pulses++;
      if (events.msg_truncated[vc]) truncated_pulses++;
    end
  endfunction

  function automatic int check_word(input int vc);
    int count;
    bit keep_ok;
    count   = 0;
    keep_ok = 1'b1;
    for (int i = 0; i < AXIS_SLOTS; i++) begin
      logic [SLOT_BYTES-1:0] keep;
      keep = tkeep[vc][i*SLOT_BYTES+:SLOT_BYTES];
      if (keep == '1 && count == i) count++;
      else if (keep != '0) keep_ok = 1'b0;
    end
    words_seen++;
    if (tlast[vc]) msg_seen++;
    outstanding[vc] -= count;
    if (!keep_ok) error($sformatf("vc %0d TKEEP %h is not whole slots from slot 0", vc, tkeep[vc]));
    if (int'(freed[vc]) != count) begin
      freed_errors++;
      error($sformatf("vc %0d freed %0d for a word of %0d slots", vc, freed[vc], count));
    end
    if (pending_empty[vc]) begin
      pending_empty[vc] = 1'b0;
      if (count != 0 || !tlast[vc]) error($sformatf("vc %0d expected an empty TLAST word", vc));
    end else if (expect_q[vc].size() == 0) begin
      error($sformatf(
            "vc %0d unexpected word of %0d slots, last %0d, slot 0 %h",
            vc,
            count,
            tlast[vc],
            tdata[vc][SLOT_BITS-1:0]
            ));
    end else begin
      word_t word;
      word = expect_q[vc].pop_front();
      if (count != int'(word.count)) begin
        error($sformatf("vc %0d word of %0d slots, expected %0d", vc, count, word.count));
      end
      for (int i = 0; i < count && i < AXIS_SLOTS; i++) begin
        if (tdata[vc][i*SLOT_BITS+:SLOT_BITS] != word.data[i]) begin
          error($sformatf("vc %0d slot %0d data mismatch", vc, i));
        end
      end
      if (word.may_end_empty && !tlast[vc]) pending_empty[vc] = 1'b1;
      else if (tlast[vc] != word.last)
        error($sformatf("vc %0d TLAST %0d, expected %0d", vc, tlast[vc], word.last));
    end
    return count;
  endfunction

  // Flow helpers
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_ready(input int pct);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      ready_pct[vc]  = pct;
      stall_left[vc] = 0;
    end
  endtask

  function automatic bit all_delivered();
    if (drive_q.size() != 0) return 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (expect_q[vc].size() != 0 || pending_empty[vc] || tvalid[vc]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(input string name);
    int limit;
    set_ready(100);
    limit = cycle + WATCHDOG_CYCLES;
    while (!all_delivered() && cycle < limit) @(posedge clk);
    wait_cycles(4);
    check({name, ": every expected word delivered before the watchdog"}, all_delivered());
  endtask

  // Credit: a sender never exceeds the channel buffer
  task automatic wait_room(input int vc, input int n);
    int limit;
    limit = cycle + WATCHDOG_CYCLES;
    while (outstanding[vc] + n > RX_VC_SLOTS && cycle < limit) @(posedge clk);
  endtask

  task automatic random_traffic(input int flits, input bit pulses);
    for (int f = 0; f < flits; f++) begin
      int vc;
      int n;
      vc = pick(0, NUM_VC - 1);
      n  = (pick(0, 3) == 0) ? pick(1, FLIT_SLOTS) : FLIT_SLOTS;
      wait_room(vc, n);
      while (drive_q.size() > 16) @(posedge clk);
      enqueue_flit(vc, n);
      if (pulses && pick(0, 150) == 0) begin
        enqueue_pulse();
        enqueue_idle(3);
        truncate_model();
      end
    end
  endtask

  // Finish every open message so that a directed case starts on a boundary
  task automatic close_messages();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      while (msg_pos[vc] != 0) begin
        int n;
        n = msg_len[vc] - msg_pos[vc];
        if (n > FLIT_SLOTS) n = FLIT_SLOTS;
        wait_room(vc, n);
        enqueue_flit(vc, n);
      end
    end
  endtask

  function automatic void reset_model();
    drive_q.delete();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      expect_q[vc].delete();
      pending_empty[vc] = 1'b0;
      msg_pos[vc] = 0;
      chunk_count[vc] = 0;
      outstanding[vc] = 0;
      written[vc] = 0;
      used_model[vc] = 0;
      departed_1[vc] = 0;
      hold_valid[vc] = 1'b0;
      first_valid_cycle[vc] = -1;
      forced_length[vc] = 0;
    end
    beat_slots_1 = 0;
    accepted_2 = 0;
    beat_index_model = 0;
  endfunction

  // Bank contents against the model: slot position p sits in bank p mod BANKS
  slot_t bank_image[NUM_VC][BANKS][ROWS];
  event  snapshot;

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_image_vc
    for (genvar j = 0; j < BANKS; j++) begin : g_image_bank
      always @(snapshot) begin
        for (int r = 0; r < ROWS; r++) begin
          bank_image[vc][j][r] = dut.g_vc[vc].u_vc.g_bank[j].u_ram.mem[r];
        end
      end
    end
  end

  task automatic bank_check(input string name);
    int mismatches;
    int compared;
    ->snapshot;
    #0.01;
    mismatches = 0;
    compared   = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      int low;
      low = (written[vc] > RX_VC_SLOTS) ? written[vc] - RX_VC_SLOTS : 0;
      for (int p = low; p < written[vc]; p++) begin
        int position;
        position = p % RX_VC_SLOTS;
        compared++;
        if (bank_image[vc][position%BANKS][position/BANKS] != model_ram[vc][position]) begin
          mismatches++;
        end
      end
    end
    $display("INFO %s: %0d slot positions compared", name, compared);
    check({name, ": slot p of a channel sits in bank p mod BANKS, row p / BANKS"},
          mismatches == 0 && compared > 0);
  endtask

  // Directed cases
  task automatic latency_case();
    int seen;
    set_ready(100);
    max_gap = 0;
    wait_cycles(4);

    // A two-slot message in one beat of an empty channel
    first_valid_cycle[0] = -1;
    force_length(0, 2);
    enqueue_flit(0, 2);
    wait_cycles(12);
    seen = first_valid_cycle[0] - first_beat_cycle;
    $display("INFO pass-through: TVALID %0d cycles after the beat", seen);
    check("pass-through: first word at most 2 cycles after its beat (extraction, port register)",
          seen >= 0 && seen <= 2);

    // A word completed by a later flit takes the RAM path
    force_length(0, 4);
    enqueue_flit(0, 2);
    wait_cycles(12);
    first_valid_cycle[0] = -1;
    enqueue_flit(0, 2);
    wait_cycles(12);
    seen = first_valid_cycle[0] - first_beat_cycle;
    $display("INFO RAM path: TVALID %0d cycles after the beat completing the word", seen);
    force_length(0, 0);
    drain("latency cases");
    max_gap = 2;
  endtask

  function automatic void force_length(input int vc, input int length);
    forced_length[vc] = length;
  endfunction

  task automatic overflow_case();
    int before_pulses;
    int vc;
    int total;
    vc = NUM_VC - 1;
    close_messages();
    drain("before overflow");
    before_pulses = overflow_pulses;
    expect_overflow_pulses = 0;
    single_slot_msgs = 1'b1;
    allow_drop = 1'b1;
    ready_pct[vc] = 0;
    stall_left[vc] = 0;
    total = 0;
    while (total < RX_VC_SLOTS + 2 * FLIT_SLOTS) begin
      enqueue_flit(vc, FLIT_SLOTS);
      total += FLIT_SLOTS;
    end
    // An odd-sized flit so that one beat is cut part way
    enqueue_flit(vc, 5);
    while (drive_q.size() != 0) @(posedge clk);
    wait_cycles(8);
    check("overflow: buffer holds exactly RX_VC_SLOTS slots while the port is blocked",
          int'(used[vc]) == RX_VC_SLOTS);
    single_slot_msgs = 1'b0;
    allow_drop = 1'b0;
    drain("overflow");
    $display("INFO overflow: %0d beats with dropped slots, %0d expected",
             overflow_pulses - before_pulses, expect_overflow_pulses);
    check("overflow: one buf_overflow pulse per beat with dropped slots",
          overflow_pulses - before_pulses == expect_overflow_pulses && expect_overflow_pulses > 0);
    // The channel carries on normally afterwards
    for (int f = 0; f < 6; f++) begin
      wait_room(vc, FLIT_SLOTS);
      enqueue_flit(vc, FLIT_SLOTS);
    end
    drain("after overflow");
  endtask

  task automatic truncate_cases();
    int earlier;
    close_messages();
    drain("before truncation");

    // Tail still in the buffer, port blocked
    earlier = truncated_pulses;
    ready_pct[0] = 0;
    force_length(0, 40);
    enqueue_flit(0, 10);
    while (drive_q.size() != 0) @(posedge clk);
    wait_cycles(4);
    enqueue_pulse();
    enqueue_idle(3);
    truncate_model();
    force_length(0, 6);
    while (drive_q.size() != 0) @(posedge clk);
    wait_cycles(4);
    enqueue_flit(0, 6);
    force_length(0, 0);
    drain("truncation with the tail buffered");
    check("truncation with the tail buffered: one msg_truncated pulse",
          truncated_pulses - earlier == 1);

    // Every slot already delivered, so an empty TLAST word closes the message
    earlier = truncated_pulses;
    force_length(1 % NUM_VC, 40);
    enqueue_flit(1 % NUM_VC, 8);
    while (drive_q.size() != 0) @(posedge clk);
    wait_cycles(10);
    enqueue_pulse();
    enqueue_idle(3);
    truncate_model();
    force_length(1 % NUM_VC, 3);
    enqueue_flit(1 % NUM_VC, 3);
    force_length(1 % NUM_VC, 0);
    drain("truncation after full delivery");
    check("truncation after full delivery: one msg_truncated pulse",
          truncated_pulses - earlier == 1);

    // Nothing open, nothing happens
    earlier = truncated_pulses;
    enqueue_pulse();
    enqueue_idle(6);
    truncate_model();
    drain("pulse with no open message");
    check("pulse with no open message: no msg_truncated pulse", truncated_pulses == earlier);

    // Pulse inside a flit: the rest of that flit still belongs to the old message
    if (BEATS_PER_FLIT > 1) begin
      earlier = truncated_pulses;
      force_length(0, 40);
      enqueue_flit(0, FLIT_SLOTS, 1'b1);
      enqueue_idle(3);
      truncate_model();
      force_length(0, 7);
      enqueue_flit(0, 7);
      force_length(0, 0);
      drain("pulse inside a flit");
      check("pulse inside a flit: one msg_truncated pulse", truncated_pulses - earlier == 1);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    link_ctrl = '0;
    in_valid = 1'b0;
    in_beat = '0;
    tready = '0;
    reset_model();
    set_ready(100);
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    latency_case();

    // Spanning messages, all ports ready
    random_traffic(1500, 1'b0);
    drain("random, ports always ready");
    bank_check("bank mapping after random traffic");

    // Backpressure
    set_ready(60);
    random_traffic(1500, 1'b0);
    drain("random with backpressure");
    set_ready(15);
    random_traffic(800, 1'b0);
    drain("random with heavy backpressure");

    // Each port at its own ready rate
    for (int vc = 0; vc < NUM_VC; vc++) begin
      ready_pct[vc]  = (vc % 4 == 0) ? 90 : (vc % 4 == 1) ? 50 : (vc % 4 == 2) ? 20 : 5;
      stall_left[vc] = 0;
    end
    random_traffic(800, 1'b0);
    drain("random with unequal backpressure");
    bank_check("bank mapping after backpressure");

    overflow_case();
    bank_check("bank mapping after overflow");

    truncate_cases();
    set_ready(50);
    random_traffic(2000, 1'b1);
    drain("random with partner restarts");
    check("partner restarts: msg_truncated pulses match the model",
          truncated_pulses == expect_truncated);

    // Core reset in mid-traffic
    set_ready(50);
    random_traffic(200, 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    #0.2;
    check("reset: no TVALID while in reset", tvalid == '0);
    reset_model();
    wait_cycles(3);
    check("reset: used is zero in reset", used == '0);
    @(negedge clk);
    rst_n = 1'b1;
    random_traffic(600, 1'b0);
    drain("random after a reset in mid-traffic");
    check("no TVALID seen while in reset", valid_in_reset == 0);

    check("no overflow outside the overflow case", overflow_pulses == expect_overflow_pulses);
    check("msg_out pulses match TLAST transfers", msg_out_pulses == msg_seen && msg_seen > 0);
    check("freed matches the slots of each departing word", freed_errors == 0);
    check("used matches written minus freed", used_errors == 0);
    check("master port holds TVALID and data until TREADY", axi_errors == 0);
    check("every word as expected", errors == 0);
    $display("INFO %0d words, %0d messages", words_seen, msg_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unpacker test failed");
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 60ns);
    $display("FAIL watchdog: test did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
