// One lane FIFO between two free-running clocks, with traffic, flushes and resets

`timescale 1ns / 1ps

module cll_fifo_cdc_bench #(
    parameter string NAME = "fifo",
    parameter real WRITE_PERIOD = 2.778,
    parameter real READ_PERIOD = 4.0,
    // The receive FIFOs are flushed and popped on the read side, the
    // transmit FIFOs flushed on the write side and popped in lockstep
    parameter bit READ_FLUSHES = 1'b0,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned RESETS = 300
) (
    output logic done_o,
    output int unsigned errors_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned BINS = 10;

  // Clocks, each half period drawn within 10 ps of nominal so the phase drifts
  logic wclk = 1'b0;
  logic rclk = 1'b0;
  logic running = 1'b1;

  initial begin
    real start;
    start = ($urandom % 1000) / 1000.0 * WRITE_PERIOD;
    #(start);
    while (running) begin
      real half;
      int  jitter;
      jitter = $urandom % 21;
      half   = WRITE_PERIOD / 2 + (jitter - 10) / 1000.0;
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
      #(half);
      rclk = !rclk;
    end
  end

  // Reset requests, asserted at once and released on their own clock as in
  // the link. They fall just after time zero, so that the random initial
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

  // Never offer a word to a full FIFO, never pop an empty one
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

  int unsigned errors = 0;
  bit started = 1'b0;
  bit quiet = 1'b0;
  bit quiet_end = 1'b0;

  bit finished = 1'b0;

  assign errors_o = errors;
  assign done_o   = finished;

  // Outputs read by one side change only on that side's rising edge or in
  // that side's own reset. Data counts only where it is valid. Each change is
  // judged 1 ps later, once every process of its time step has run.
  realtime write_edge = -1.0;
  realtime read_edge = -1.0;
  int unsigned write_glitches = 0;
  int unsigned read_glitches = 0;
  logic read_valid_last = 1'b0;

  always @(posedge wclk) write_edge = $realtime;
  always @(posedge rclk) read_edge = $realtime;

  task automatic check_write(realtime changed);
    #0.001;
    if (started && wrst_n && (write_edge != changed)) begin
      write_glitches++;
      if (write_glitches <= 5) begin
        $display("%s: write side output changed at %0.3f ns between write clock edges (last %0.3f)",
                 NAME, changed, write_edge);
      end
    end
  endtask

  task automatic check_read(realtime changed);
    #0.001;
    if (started && rrst_n && (read_edge != changed)) begin
      read_glitches++;
      if (read_glitches <= 5) begin
        $display("%s: read side output changed at %0.3f ns between read clock edges (last %0.3f)",
                 NAME, changed, read_edge);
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

  // Clear events: resets and flushes, with the time from which no older
  // word may be popped
  realtime push_times[$];
  logic [TAG_W-1:0] next_tag = '0;
  realtime last_clear = -1.0e9;
  realtime grace;
  typedef struct {
    realtime effective;
    logic [TAG_W-1:0] tag_limit;
  } stale_rule_t;
  stale_rule_t stale_rules[$];
  logic [TAG_W-1:0] stale_floor = '0;

  string clear_kind = "none";

  function automatic void clear_event(realtime read_grace, string kind);
    stale_rule_t rule;
    clear_kind = kind;
    last_clear = $realtime;
    rule.effective = $realtime + read_grace;
    rule.tag_limit = next_tag;
    stale_rules.push_back(rule);
  endfunction

  // A flush during an open clear is taken after it, in a second handshake
  // that can drop words pushed in between, later than the grace allows. The
  // clear properties cover that case, so flushes here keep 100 ns from any
  // other clear.
  function automatic bit flush_allowed();
    return started && !quiet && ($realtime - last_clear > 100.0);
  endfunction

  // Write side traffic, one tagged word offered in most cycles
  int unsigned pushes = 0;
  realtime last_push = -1.0e9;

  always @(posedge wclk) begin
    if (wvalid && wready) begin
      push_times.push_back($realtime);
      next_tag <= next_tag + 1'b1;
      wdata <= next_tag + 1'b1;
      pushes++;
      last_push = $realtime;
    end
    wvalid_raw <= !quiet_end && (($urandom % 5) != 0);
    if (!READ_FLUSHES && flush_allowed() && (($urandom % 700) == 0)) begin
      wflush <= 1'b1;
      clear_event(WRITE_PERIOD + 3 * READ_PERIOD, "write flush");
    end else begin
      wflush <= 1'b0;
    end
  end

  // Read side: pop in most cycles and check each word
  logic [TAG_W-1:0] last_tag = '0;
  bit popped = 1'b0;
  int unsigned pops = 0;
  int unsigned lost = 0;
  int unsigned stale = 0;
  int unsigned disorder = 0;
  int unsigned resumed = 0;
  logic [TAG_W-1:0] resume_tag = '0;
  bit resume_due = 1'b0;

  always @(posedge rclk) begin
    if (rready && rrst_n) begin
      pops++;
      while ((stale_rules.size() != 0) && (stale_rules[0].effective < $realtime)) begin
        if (stale_rules[0].tag_limit > stale_floor) begin
          stale_floor = stale_rules[0].tag_limit;
        end
        void'(stale_rules.pop_front());
      end
      if ((rdata >= next_tag) || (popped && (rdata <= last_tag))) begin
        disorder++;
        if (disorder <= 5) begin
          $display("%s: popped %0d after %0d with %0d pushed", NAME, rdata, last_tag, next_tag);
        end
      end else begin
        if (rdata < stale_floor) begin
          stale++;
          if (stale <= 5) begin
            $display(
                "%s: popped %0d at %0.3f ns, older than a clear (first newer %0d, last clear %0.3f %s)",
                NAME, rdata, $realtime, stale_floor, last_clear, clear_kind);
          end
        end
        // A word may be missing only if it was pushed before a clear began,
        // or within the grace in which the write side learns of it
        for (logic [TAG_W-1:0] t = popped ? last_tag + 1'b1 : '0; t < rdata; t++) begin
          if (push_times[t] >= last_clear + grace) begin
            lost++;
            if (lost <= 5) begin
              $display("%s: word %0d pushed at %0.3f ns lost (last clear %0.3f, %s)", NAME, t,
                       push_times[t], last_clear, clear_kind);
            end
          end
        end
        if (resume_due && (rdata >= resume_tag)) begin
          resumed++;
          resume_due = 1'b0;
        end
      end
      last_tag = rdata;
      popped   = 1'b1;
    end
    rready_raw <= READ_FLUSHES || (($urandom % 4) != 0);
    if (READ_FLUSHES && flush_allowed() && (($urandom % 700) == 0)) begin
      rflush <= 1'b1;
      clear_event(1.5 * READ_PERIOD, "read flush");
    end else begin
      rflush <= 1'b0;
    end
  end

  // Resets: one side at a time, asserted at a random phase of the other
  // side's clock while words move, held two to seven periods of the slower
  // clock
  int unsigned phase_hits[2][BINS];
  int unsigned mid_traffic[2];
  int unsigned requested[2];
  int unsigned spaced[2];
  int unsigned close_resets = 0;
  real slower;

  initial begin
    slower = (WRITE_PERIOD > READ_PERIOD) ? WRITE_PERIOD : READ_PERIOD;
    grace  = READ_PERIOD + 3 * WRITE_PERIOD;
    #0.1;
    wrst_request_n = 1'b0;
    rrst_request_n = 1'b0;
    #(10 * slower);
    wrst_request_n = 1'b1;
    rrst_request_n = 1'b1;
    #(20 * slower);
    started = 1'b1;
    for (int n = 0; n < 2 * RESETS; n++) begin
      int  side;
      int  bin;
      bit  close;
      real fraction;
      real width;
      side  = $urandom % 2;
      // One reset in four follows the last one within 60 ns, while the
      // restart of that one may still be open
      close = ($urandom % 4) == 0;
      if (close) begin
        #(($urandom % 60) * 1.0);
        close_resets++;
      end else begin
        #(150.0 + ($urandom % 250));
      end
      fraction = (1 + ($urandom % 998)) / 1000.0;
      width = slower * (2.0 + ($urandom % 5000) / 1000.0);
      // Side 0 is the write reset, placed between read edges, side 1 the
      // read reset, placed between write edges
      if (side == 0) begin
        @(posedge rclk);
        #(fraction * READ_PERIOD);
      end else begin
        @(posedge wclk);
        #(fraction * WRITE_PERIOD);
      end
      bin = $rtoi(fraction * BINS);
      phase_hits[side][bin]++;
      if (!close) begin
        spaced[side]++;
        if (($realtime - last_push) < 3 * WRITE_PERIOD) begin
          mid_traffic[side]++;
        end
      end
      if (resume_due && !close) begin
        $display("%s: no word written after the clear at %0.3f ns was popped before the next reset",
                 NAME, last_clear);
        errors++;
      end
      clear_event((side == 0) ? 3 * READ_PERIOD : 0.0, (side == 0) ? "write reset" : "read reset");
      resume_tag = next_tag;
      resume_due = 1'b1;
      requested[side]++;
      if (side == 0) begin
        wrst_request_n = 1'b0;
        #(width);
        wrst_request_n = 1'b1;
      end else begin
        rrst_request_n = 1'b0;
        #(width);
        rrst_request_n = 1'b1;
      end
    end

    // Quiet end: every word pushed from here on is popped
    quiet = 1'b1;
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
        $display("%s: quiet end popped up to %0d of %0d pushed", NAME, last_tag, next_tag);
      end
    end

    for (int side = 0; side < 2; side++) begin
      for (int b = 0; b < BINS; b++) begin
        if (phase_hits[side][b] == 0) begin
          errors++;
          $display("%s: no %s reset in phase bin %0d", NAME, side == 0 ? "write" : "read", b);
        end
      end
      if (mid_traffic[side] * 4 < spaced[side] * 3) begin
        errors++;
        $display("%s: only %0d of %0d spaced %s resets in mid-traffic", NAME, mid_traffic[side],
                 spaced[side], side == 0 ? "write" : "read");
      end
    end
    errors += write_glitches + read_glitches + lost + stale + disorder;
    $display(
        "%s: %0d write and %0d read resets (%0d within 60 ns of the last, %0d and %0d of the others in mid-traffic), %0d pushed, %0d popped, %0d resumed, glitches %0d write %0d read, lost %0d, stale %0d, disorder %0d",
        NAME, requested[0], requested[1], close_resets, mid_traffic[0], mid_traffic[1], pushes,
        pops, resumed, write_glitches, read_glitches, lost, stale, disorder);
    running  = 1'b0;
    finished = 1'b1;
  end

endmodule
