// One lane FIFO under resets placed at chosen phases of the other clock, with flushes and traffic

`timescale 1ns / 1ps

module cll_fifo_reset_bench #(
    parameter string NAME = "fifo",
    parameter real WRITE_PERIOD = 2.778,
    parameter real READ_PERIOD = 4.0,
    // The receive FIFOs are flushed and popped by the core on the read side,
    // the transmit FIFOs flushed by the core on the write side
    parameter bit READ_FLUSHES = 1'b0,
    parameter int unsigned DEPTH = 16,
    // Last write clock edge by which the write side must be ready after a reset
    parameter int unsigned RESTART_EDGES = 22,
    parameter int unsigned RESETS = 400,
    parameter int unsigned FLUSHES = 100,
    parameter int unsigned WINDOW_PS = 20
) (
    output logic done_o,
    output int unsigned errors_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned BINS = 10;
  localparam int unsigned STEER_ATTEMPTS = 100;
  localparam realtime NEVER = 1.0e12;

  typedef enum int {
    WRITE_RESET,
    READ_RESET,
    WRITE_FLUSH,
    READ_FLUSH
  } clear_kind_e;

  typedef struct {
    clear_kind_e kind;
    realtime start;
    realtime finish;
  } clear_t;

  // Clocks, each half period drawn within 10 ps of nominal so the phase
  // drifts. The time of the next rising edge is known from the falling edge.
  logic wclk = 1'b0;
  logic rclk = 1'b0;
  bit running = 1'b1;
  realtime write_rise_due = NEVER;
  realtime read_rise_due = NEVER;

  initial begin
    real start;
    start = ($urandom % 1000) / 1000.0 * WRITE_PERIOD;
    #(start);
    while (running) begin
      real half;
      int  jitter;
      jitter = $urandom % 21;
      half   = WRITE_PERIOD / 2 + (jitter - 10) / 1000.0;
      if (!wclk) write_rise_due = $realtime + half;
      #(half);
      wclk = !wclk;
    end
  end

  initial begin
    real start;
    start = ($urandom % 1000) / 1000.0 * READ_PERIOD;
    #(start);
    while (running) begin
      real half;
      int  jitter;
      jitter = $urandom % 21;
      half   = READ_PERIOD / 2 + (jitter - 10) / 1000.0;
      if (!rclk) read_rise_due = $realtime + half;
      #(half);
      rclk = !rclk;
    end
  end

  // Edge history, pushed by the write and read side blocks below
  realtime write_edges[$];
  realtime read_edges [$];

  // Time of the n-th edge after t (or at t as well when at_too), NEVER if it
  // has not come yet
  function automatic realtime nth_edge(bit read_clock, realtime t, int n, bit at_too);
    int low;
    int high;
    int size;
    size = read_clock ? read_edges.size() : write_edges.size();
    low  = 0;
    high = size;
    while (low < high) begin
      int      middle;
      realtime edge_time;
      middle = (low + high) / 2;
      edge_time = read_clock ? read_edges[middle] : write_edges[middle];
      if (edge_time > t || (edge_time == t && at_too)) high = middle;
      else low = middle + 1;
    end
    if (low + n - 1 >= size) return NEVER;
    return read_clock ? read_edges[low+n-1] : write_edges[low+n-1];
  endfunction

  // Resets as in the link: requests assert at once and release through
  // cll_rst_sync. They fall just after time zero so that the random initial
  // state of every flop is reset.
  logic wrst_request_n = 1'b1;
  logic rrst_request_n = 1'b1;
  logic wrst_n;
  logic rrst_n;

  cll_rst_sync u_wrst_sync (
      .clk_i (wclk),
      .rst_ni(wrst_request_n),
      .rst_no(wrst_n)
  );

  cll_rst_sync u_rrst_sync (
      .clk_i (rclk),
      .rst_ni(rrst_request_n),
      .rst_no(rrst_n)
  );

  // Unit under test
  logic wflush = 1'b0;
  logic rflush = 1'b0;
  logic wvalid_raw = 1'b0;
  logic wvalid;
  logic [TAG_W-1:0] wdata = '0;
  logic wready;
  logic [PTR_W-1:0] wfill;
  logic rvalid;
  logic [TAG_W-1:0] rdata;
  logic rready_raw = 1'b0;
  logic rready;

  assign wvalid = wvalid_raw && (wfill < PTR_W'(DEPTH));
  assign rready = rready_raw && rvalid;

  cll_async_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wclk_i  (wclk),
      .wrst_ni (wrst_n),
      .wflush_i(wflush),
      .wvalid_i(wvalid),
      .wdata_i (wdata),
      .wready_o(wready),
      .wfill_o (wfill),
      .rclk_i  (rclk),
      .rrst_ni (rrst_n),
      .rflush_i(rflush),
      .rvalid_o(rvalid),
      .rdata_o (rdata),
      .rready_i(rready)
  );

  bit started = 1'b0;
  bit quiet = 1'b0;
  bit quiet_end = 1'b0;
  bit finished = 1'b0;
  int unsigned errors = 0;
  string flush_side;

  initial flush_side = READ_FLUSHES ? "read" : "write";

  assign errors_o = errors;
  assign done_o   = finished;

  // Clear events and their edges
  clear_t clears[$];
  realtime last_clear = -1.0e9;

  function automatic string kind_name(clear_kind_e kind);
    case (kind)
      WRITE_RESET: return "write reset";
      READ_RESET: return "read reset";
      WRITE_FLUSH: return "write flush";
      default: return "read flush";
    endcase
  endfunction

  function automatic int open_clear(clear_kind_e kind);
    clear_t clear;
    clear.kind   = kind;
    clear.start  = $realtime;
    clear.finish = (kind == WRITE_FLUSH || kind == READ_FLUSH) ? $realtime : NEVER;
    clears.push_back(clear);
    last_clear = $realtime;
    return clears.size() - 1;
  endfunction

  // The side that is not reset or flushed takes part two or three of its
  // own edges later, as it sees the request through a two-flop synchronizer.
  // The specification gives no timing for a flush, so we allow it the same.
  // Reads after this time must not return a word written before the clear.
  function automatic realtime read_cut(clear_t clear);
    case (clear.kind)
      WRITE_RESET, WRITE_FLUSH: return nth_edge(1'b1, clear.start, 3, 1'b0);
      default: return clear.start;
    endcase
  endfunction

  // A word accepted at or before this time is surely from before the clear
  function automatic bit written_before(clear_t clear, realtime accepted);
    case (clear.kind)
      WRITE_RESET, WRITE_FLUSH: return accepted < clear.start;
      default: return accepted <= nth_edge(1'b0, clear.start, 3, 1'b1);
    endcase
  endfunction

  // A word accepted at or before this time may be dropped by the clear
  function automatic bit may_drop(clear_t clear, realtime accepted);
    case (clear.kind)
      WRITE_RESET, WRITE_FLUSH: return accepted <= clear.start;
      default: return accepted <= nth_edge(1'b0, clear.start, 3, 1'b0);
    endcase
  endfunction

  // Edges at which a side is in the reset of the other side: from the fourth
  // edge after the reset input falls to the fourth after it rises
  function automatic bit in_other_reset(bit read_clock, realtime edge_time);
    for (int index = clears.size() - 1; index >= 0; index--) begin
      if ((read_clock ? WRITE_RESET : READ_RESET) == clears[index].kind) begin
        realtime first;
        realtime last;
        first = nth_edge(read_clock, clears[index].start, 4, 1'b0);
        last = (clears[index].finish == NEVER) ? NEVER :
            nth_edge(read_clock, clears[index].finish, 4, 1'b1);
        if (edge_time >= first && edge_time <= last) return 1'b1;
      end
      if (clears[index].finish < edge_time - 100.0) break;
    end
    return 1'b0;
  endfunction

  // Outputs read by one side change only at that side's rising edge or in its
  // own reset. Each change is judged 1 ps later, once its time step has run.
  int unsigned write_glitches = 0;
  int unsigned read_glitches = 0;
  logic read_valid_last = 1'b0;

  task automatic check_write(realtime changed);
    #0.001;
    if (started && wrst_n && (write_edges[$] != changed)) begin
      write_glitches++;
      if (write_glitches <= 5) begin
        $display("%s: write side output changed at %0.3f ns between write clock edges", NAME,
                 changed);
      end
    end
  endtask

  task automatic check_read(realtime changed);
    #0.001;
    if (started && rrst_n && (read_edges[$] != changed)) begin
      read_glitches++;
      if (read_glitches <= 5) begin
        $display("%s: read side output changed at %0.3f ns between read clock edges", NAME,
                 changed);
      end
    end
  endtask

  initial begin
    forever begin
      @(wready or wfill);
      fork
        check_write($realtime);
      join_none
    end
  end

  initial begin
    forever begin
      @(rvalid or rdata);
      if (rvalid || read_valid_last) begin
        fork
          check_read($realtime);
        join_none
      end
      read_valid_last = rvalid;
    end
  end

  // After each reset a word written after it must be offered before the next
  // reset that is not a close one
  int resume_index = -1;
  logic [TAG_W-1:0] resume_tag = '0;
  bit resume_due = 1'b0;
  int unsigned resumed = 0;

  // The writer pushes on every edge once the restart bound has passed with
  // the resume still due, so a low drawn rate cannot leave it unmet
  function automatic bit resume_overdue();
    if (!resume_due || clears[resume_index].finish == NEVER) return 1'b0;
    return nth_edge(1'b0, clears[resume_index].finish, RESTART_EDGES, 1'b0) < $realtime;
  endfunction

  // Write side: tagged words, offered at a rate drawn for each reset
  realtime accepted_at[$];
  logic [TAG_W-1:0] next_tag = '0;
  int unsigned write_rate = 4;
  int unsigned read_rate = 4;
  int unsigned accepted_in_reset = 0;
  int unsigned first_cycle_accepts = 0;
  int unsigned flushes = 0;
  int unsigned flushes_near = 0;
  bit flush_near = 1'b0;
  realtime flush_due = NEVER;

  function automatic bit flush_allowed();
    return started && !quiet && ($realtime - last_clear > 100.0) && ($realtime >= flush_due);
  endfunction

  // A flush aimed near the other clock's next rising edge waits for an own
  // edge that lies within two windows before it
  function automatic bit flush_phase_ok(bit read_side);
    realtime ahead;
    if (!flush_near) return 1'b1;
    if (read_side ? wclk : rclk) return 1'b0;
    ahead = (read_side ? write_rise_due - read_rise_due : read_rise_due - write_rise_due);
    return ahead > 0.0 && ahead <= 2.0 * WINDOW_PS / 1000.0;
  endfunction

  function automatic void note_flush(bit read_side);
    realtime ahead;
    flushes++;
    void'(open_clear(read_side ? READ_FLUSH : WRITE_FLUSH));
    // The next rising edge of the other clock is only known while it is low
    if ((read_side ? wclk : rclk) == 1'b0) begin
      ahead = (read_side ? write_rise_due : read_rise_due) - $realtime;
      if (ahead <= WINDOW_PS / 1000.0) flushes_near++;
    end
  endfunction

  // Write side restart, by the side that was reset
  int restart_index = -1;
  int unsigned restart_edges;
  int unsigned restart_fastest[2] = '{1000, 1000};
  int unsigned restart_slowest[2] = '{0, 0};
  int unsigned late_restarts = 0;

  always @(posedge wclk) begin
    write_edges.push_back($realtime);

    // The interface specification (Clocks and resets) bounds the restart at
    // 22 core or 15 lane clock edges after the last domain leaves reset
    if (restart_index >= 0 && clears[restart_index].finish != NEVER) begin
      if (restart_index != clears.size() - 1) begin
        restart_index = -1;
      end else if (wready) begin
        bit read_reset;
        read_reset = clears[restart_index].kind == READ_RESET;
        restart_edges = 1;
        while (nth_edge(
            1'b0, clears[restart_index].finish, restart_edges, 1'b0
        ) < $realtime) begin
          restart_edges++;
        end
        if (restart_edges < restart_fastest[read_reset])
          restart_fastest[read_reset] = restart_edges;
        if (restart_edges > restart_slowest[read_reset])
          restart_slowest[read_reset] = restart_edges;
        if (restart_edges > RESTART_EDGES) begin
          late_restarts++;
          if (late_restarts <= 5) begin
            $display(
                "%s: write side first ready at %0.3f ns, edge %0d after the %s ended at %0.3f ns",
                NAME, $realtime, restart_edges, kind_name(clears[restart_index].kind),
                clears[restart_index].finish);
          end
        end
        if (wvalid) first_cycle_accepts++;
        restart_index = -1;
      end
    end

    if (wvalid && wready) begin
      accepted_at.push_back($realtime);
      next_tag <= next_tag + 1'b1;
      wdata <= next_tag + 1'b1;
      if (!wrst_n || in_other_reset(1'b0, $realtime)) begin
        accepted_in_reset++;
        if (accepted_in_reset <= 5) begin
          $display("%s: word %0d accepted at %0.3f ns with the write side in reset", NAME,
                   next_tag, $realtime);
        end
      end
    end
    wvalid_raw <= !quiet_end && ((($urandom % 4) < write_rate) || resume_overdue());
    if (wflush) note_flush(1'b0);
    wflush <= 1'b0;
  end

  // Flushes are raised at the falling edge, where the time of the next
  // rising edge is known, and taken by the FIFO at that rising edge
  always @(negedge wclk) begin
    if (!READ_FLUSHES && flush_allowed() && flush_phase_ok(1'b0)) begin
      wflush = 1'b1;
      flush_due = NEVER;
    end
  end

  // Read side: check every word offered, and the words skipped at each pop
  logic [TAG_W-1:0] last_tag = '0;
  bit popped = 1'b0;
  int unsigned pops = 0;
  int unsigned offers_in_reset = 0;
  int unsigned unwritten = 0;
  int unsigned repeated = 0;
  int unsigned stale = 0;
  int unsigned lost = 0;

  function automatic string last_clear_text(realtime moment);
    for (int index = clears.size() - 1; index >= 0; index--) begin
      if (clears[index].start <= moment) begin
        realtime ahead;
        bit other_read;
        string other_clock;
        string kind;
        other_read  = clears[index].kind == WRITE_RESET || clears[index].kind == WRITE_FLUSH;
        other_clock = "write";
        if (other_read) other_clock = "read";
        ahead = nth_edge(other_read, clears[index].start, 1, 1'b0) - clears[index].start;
        kind  = kind_name(clears[index].kind);
        return $sformatf(
            "%s at %0.3f ns, %0.0f ps before a %s clock edge",
            kind,
            clears[index].start,
            ahead * 1000.0,
            other_clock
        );
      end
    end
    return "no clear";
  endfunction

  // Bad words counted by the kind of the last clear before them
  int unsigned bad_after[4];

  function automatic void blame(realtime moment);
    for (int index = clears.size() - 1; index >= 0; index--) begin
      if (clears[index].start <= moment) begin
        bad_after[clears[index].kind]++;
        return;
      end
    end
  endfunction

  function automatic void check_offer(logic [TAG_W-1:0] tag);
    if (tag >= next_tag || accepted_at[tag] >= $realtime) begin
      unwritten++;
      blame($realtime);
      if (unwritten <= 5) begin
        $display("%s: offered %0h at %0.3f ns, never written (%0d written, after %s)", NAME, tag,
                 $realtime, next_tag, last_clear_text($realtime));
      end
      return;
    end
    if (popped && tag <= last_tag) begin
      repeated++;
      blame($realtime);
      if (repeated <= 5) begin
        $display("%s: offered word %0d at %0.3f ns after word %0d was popped (after %s)", NAME,
                 tag, $realtime, last_tag, last_clear_text($realtime));
      end
      return;
    end
    for (int index = clears.size() - 1; index >= 0; index--) begin
      if (read_cut(
              clears[index]
          ) < $realtime && written_before(
              clears[index], accepted_at[tag]
          )) begin
        stale++;
        blame($realtime);
        if (stale <= 5) begin
          $display(
              "%s: offered word %0d at %0.3f ns, written at %0.3f ns before the %s at %0.3f ns",
              NAME, tag, $realtime, accepted_at[tag], kind_name(clears[index].kind),
              clears[index].start);
        end
        return;
      end
      if (clears[index].start < accepted_at[tag] - 100.0) break;
    end
  endfunction

  // Words between the last pop and this one may only have gone with a clear
  function automatic void check_skipped(logic [TAG_W-1:0] first, logic [TAG_W-1:0] limit);
    for (logic [TAG_W-1:0] tag = first; tag < limit; tag++) begin
      bit dropped;
      dropped = 1'b0;
      for (int index = clears.size() - 1; index >= 0; index--) begin
        if (may_drop(clears[index], accepted_at[tag])) begin
          dropped = 1'b1;
          break;
        end
        if (clears[index].start < accepted_at[tag] - 100.0) break;
      end
      if (!dropped) begin
        lost++;
        blame(accepted_at[tag]);
        if (lost <= 5) begin
          $display("%s: word %0d accepted at %0.3f ns lost (missing at %0.3f ns, after %s)", NAME,
                   tag, accepted_at[tag], $realtime, last_clear_text(accepted_at[tag]));
        end
      end
    end
  endfunction

  always @(posedge rclk) begin
    read_edges.push_back($realtime);

    // A flop whose reset net is low from time zero sees no reset edge in
    // simulation, so it keeps its random state until its first clock edge.
    // The offer check in reset therefore starts after the first read edge.
    if (rvalid && !rrst_n && read_edges.size() > 1) begin
      offers_in_reset++;
      if (offers_in_reset <= 5) begin
        $display("%s: word offered at %0.3f ns in read side reset", NAME, $realtime);
      end
    end
    if (rvalid && rrst_n) begin
      if (in_other_reset(1'b1, $realtime)) begin
        offers_in_reset++;
        if (offers_in_reset <= 5) begin
          $display("%s: word offered at %0.3f ns with the read side in reset", NAME, $realtime);
        end
      end
      if (started) check_offer(rdata);
      if (resume_due && rdata >= resume_tag && rdata < next_tag) begin
        resumed++;
        resume_due = 1'b0;
      end
    end
    if (rready && rrst_n) begin
      pops++;
      if (rdata < next_tag && (!popped || rdata > last_tag)) begin
        check_skipped(popped ? last_tag + 1'b1 : '0, rdata);
        last_tag = rdata;
        popped   = 1'b1;
      end
    end
    rready_raw <= READ_FLUSHES || (($urandom % 4) < read_rate);
    if (rflush) note_flush(1'b1);
    rflush <= 1'b0;
  end

  always @(negedge rclk) begin
    if (READ_FLUSHES && flush_allowed() && flush_phase_ok(1'b1)) begin
      rflush = 1'b1;
      flush_due = NEVER;
    end
  end

  // Resets, one side at a time at a chosen phase of the other clock, with
  // the FIFO in use. Half are placed within two windows before the other
  // clock's next rising edge, the others anywhere in its period.
  int unsigned phase_hits[2][BINS];
  int unsigned near_window[2];
  int unsigned requested[2];
  int unsigned fill_at_reset[2][3];
  int unsigned close_resets = 0;
  int unsigned steered[2];
  int unsigned drawn_write_rate;
  int unsigned drawn_read_rate;
  real slower;

  initial begin
    slower = (WRITE_PERIOD > READ_PERIOD) ? WRITE_PERIOD : READ_PERIOD;
    #0.1;
    wrst_request_n = 1'b0;
    rrst_request_n = 1'b0;
    #(10 * slower);
    wrst_request_n = 1'b1;
    rrst_request_n = 1'b1;
    #(20 * slower);
    started = 1'b1;
    for (int n = 0; n < 2 * RESETS + FLUSHES; n++) begin
      int  side;
      int  index;
      bit  behind;
      bit  close;
      bit  near;
      real ahead;
      real period;
      real width;

      // Some steps are flushes, at an own edge near the other clock's edge
      // or anywhere
      if ($urandom % (2 * RESETS + FLUSHES) < FLUSHES) begin
        #(150.0 + ($urandom % 250));
        flush_near = ($urandom % 2) == 0;
        flush_due  = $realtime;
        wait (flush_due == NEVER);
        continue;
      end

      // At least half the resets of each side must find the FIFO partly full.
      // A close reset mostly finds it empty, so one is drawn only while the
      // count is ahead of that, and a reset that would fall behind it is
      // steered into a partly full FIFO.
      side   = $urandom % 2;
      behind = fill_at_reset[side][1] * 2 <= requested[side];
      close  = (($urandom % 4) == 0) && !behind;
      if (close) begin
        #(($urandom % 60) * 1.0);
        close_resets++;
      end else begin
        #(150.0 + ($urandom % 250));
        write_rate = 1 + $urandom % 4;
        read_rate  = 1 + $urandom % 4;
      end
      drawn_write_rate = write_rate;
      drawn_read_rate = read_rate;

      // Side 0 is the write reset, placed against the read clock
      period = (side == 0) ? READ_PERIOD : WRITE_PERIOD;
      near = ($urandom % 2) == 0;
      if (near) ahead = (1 + $urandom % (2 * WINDOW_PS)) / 1000.0;
      else ahead = (1 + $urandom % 998) / 1000.0 * period;
      for (int attempt = 0;; attempt++) begin
        if (near) begin
          if (side == 0) @(negedge rclk);
          else @(negedge wclk);
          #0.001;
          #((side == 0 ? read_rise_due : write_rise_due) - $realtime - ahead);
        end else begin
          if (side == 0) @(posedge rclk);
          else @(posedge wclk);
          #(period - ahead);
        end
        if (!behind || (wfill != 0 && wfill < PTR_W'(DEPTH))) break;

        // Fill or drain at full rate and try the same phase again
        if (attempt == STEER_ATTEMPTS) begin
          errors++;
          $display("%s: FIFO not partly full after %0d placements of a %s reset", NAME,
                   attempt + 1, side == 0 ? "write" : "read");
          break;
        end
        if (attempt == 0) steered[side]++;
        write_rate = (wfill == 0) ? 4 : 0;
        read_rate  = (wfill == 0) ? 0 : 4;
      end
      write_rate = drawn_write_rate;
      read_rate  = drawn_read_rate;
      if (wfill == 0) fill_at_reset[side][0]++;
      else if (wfill < PTR_W'(DEPTH)) fill_at_reset[side][1]++;
      else fill_at_reset[side][2]++;

      if (resume_due && !close) begin
        $display(
            "%s: no word written after the reset at %0.3f ns was offered before the next reset",
            NAME, clears[resume_index].start);
        errors++;
      end
      index = open_clear(side == 0 ? WRITE_RESET : READ_RESET);
      resume_index = index;
      resume_tag = next_tag;
      resume_due = 1'b1;
      requested[side]++;

      // Held two to seven periods of the slower clock
      width = slower * (2.0 + ($urandom % 5000) / 1000.0);
      if (side == 0) begin
        wrst_request_n = 1'b0;
        #(width);
        wrst_request_n = 1'b1;
        @(posedge wrst_n);
      end else begin
        rrst_request_n = 1'b0;
        #(width);
        rrst_request_n = 1'b1;
        @(posedge rrst_n);
      end
      clears[index].finish = $realtime;

      // Phase as it came out, against the other clock's next rising edge
      ahead = nth_edge(side == 0, clears[index].start, 1, 1'b0) - clears[index].start;
      phase_hits[side][$rtoi(ahead/period*BINS)%BINS]++;
      if (ahead <= WINDOW_PS / 1000.0) near_window[side]++;
      restart_index = index;
    end

    // Quiet end: every word accepted from here on is popped
    quiet = 1'b1;
    write_rate = 3;
    read_rate = 4;
    #(200 * slower);
    begin
      logic [TAG_W-1:0] first_quiet;
      first_quiet = next_tag;
      #(400 * slower);
      quiet_end = 1'b1;
      #(40 * slower);
      if (resume_due) begin
        errors++;
        $display("%s: traffic did not resume after the last reset", NAME);
      end
      if (!popped || (last_tag != next_tag - 1'b1) || (next_tag - first_quiet < 50)) begin
        errors++;
        $display("%s: quiet end popped up to %0d of %0d accepted", NAME, last_tag, next_tag);
      end
      if (popped) check_skipped(last_tag + 1'b1, next_tag);
    end

    for (int side = 0; side < 2; side++) begin
      for (int bin = 0; bin < BINS; bin++) begin
        if (phase_hits[side][bin] == 0) begin
          errors++;
          $display("%s: no %s reset in phase bin %0d", NAME, side == 0 ? "write" : "read", bin);
        end
      end
      if (fill_at_reset[side][1] * 2 < requested[side]) begin
        errors++;
        $display("%s: only %0d of %0d %s resets with the FIFO partly full", NAME,
                 fill_at_reset[side][1], requested[side], side == 0 ? "write" : "read");
      end
    end
    if (flushes_near == 0 || first_cycle_accepts == 0) begin
      errors++;
      $display("%s: %0d flushes near the other clock edge, %0d accepts in the first cycle", NAME,
               flushes_near, first_cycle_accepts);
    end
    errors += write_glitches + read_glitches + accepted_in_reset + offers_in_reset + unwritten +
        repeated + stale + lost + late_restarts;
    $display(
        "%s: %0d write and %0d read resets (%0d and %0d within %0d ps before the other clock edge, %0d within 60 ns of the last), fill empty/partial/full %0d/%0d/%0d and %0d/%0d/%0d, %0d and %0d steered",
        NAME, requested[0], requested[1], near_window[0], near_window[1], WINDOW_PS, close_resets,
        fill_at_reset[0][0], fill_at_reset[0][1], fill_at_reset[0][2], fill_at_reset[1][0],
        fill_at_reset[1][1], fill_at_reset[1][2], steered[0], steered[1]);
    $display(
        "%s: %0d %s flushes (%0d within %0d ps), %0d accepted, %0d popped, %0d resumed, %0d first-cycle accepts",
        NAME, flushes, flush_side, flushes_near, WINDOW_PS, next_tag, pops, resumed,
        first_cycle_accepts);
    $display(
        "%s: write side first ready %0d to %0d edges after a write reset and %0d to %0d after a read reset ended, %0d later than edge %0d",
        NAME, restart_fastest[0], restart_slowest[0], restart_fastest[1], restart_slowest[1],
        late_restarts, RESTART_EDGES);
    $display(
        "%s: glitches %0d write %0d read, in reset %0d accepted %0d offered, unwritten %0d, repeated %0d, stale %0d, lost %0d",
        NAME, write_glitches, read_glitches, accepted_in_reset, offers_in_reset, unwritten,
        repeated, stale, lost);
    $display(
        "%s: bad words after a write reset %0d, read reset %0d, write flush %0d, read flush %0d",
        NAME, bad_after[WRITE_RESET], bad_after[READ_RESET], bad_after[WRITE_FLUSH],
        bad_after[READ_FLUSH]);
    running  = 1'b0;
    finished = 1'b1;
  end

endmodule
