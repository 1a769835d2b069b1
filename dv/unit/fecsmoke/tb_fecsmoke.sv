// Quick check of the CRC generator, FEC encoder and receive decode section

`timescale 1ns / 1ps

module tb_fecsmoke;
  import cll_pkg::*;

  parameter int N_TX = 200;
  parameter int N_RX = 800;
  parameter string DIR = "build/fecsmoke";

  localparam int BEATS = BEATS_PER_FLIT;
  localparam int GOOD = 0;
  localparam int BAD = 1;
  localparam int CRC_BAD = 2;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  logic   flush = 1'b0;
  longint cycle = 0;

  always #1.389 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic [FLIT_BITS-1:0] tx_in[N_TX];
  logic [FLIT_BITS-1:0] tx_exp[N_TX];
  logic [FLIT_BITS-1:0] rx_in[N_RX];
  logic [FLIT_BITS-1:0] rx_exp[N_RX];
  logic [15:0] rx_meta[N_RX];

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // Transmit pair
  logic tx_valid = 1'b0;
  cll_beat_t tx_beat = '0;
  logic crc_valid;
  cll_beat_t crc_beat;
  logic enc_valid;
  cll_beat_t enc_beat;

  cll_crc64_gen u_crc64_gen (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .beat_valid_i(tx_valid),
      .beat_i      (tx_beat),
      .beat_valid_o(crc_valid),
      .beat_o      (crc_beat)
  );

  cll_fec_enc u_fec_enc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .beat_valid_i(crc_valid),
      .beat_i      (crc_beat),
      .beat_valid_o(enc_valid),
      .beat_o      (enc_beat)
  );

  // Decode section
  logic rx_valid = 1'b0;
  cll_beat_t rx_beat = '0;
  logic rx_train = 1'b0;
  logic out_valid;
  cll_rx_beat_t out_beat;
  cll_dec_events_t events;

  cll_rx_decode u_rx_decode (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .beat_valid_i     (rx_valid),
      .beat_i           (rx_beat),
      .beat_train_seen_i(rx_train),
      .out_valid_o      (out_valid),
      .out_o            (out_beat),
      .events_o         (events)
  );

  // Transmit output, compared flit by flit
  int tx_seen = 0;
  logic [FLIT_BITS-1:0] tx_flit;
  int tx_index = 0;

  always @(posedge clk) begin
    if (rst_n && enc_valid) begin
      tx_flit[BEAT_BITS*tx_index+:BEAT_BITS] = enc_beat.data;
      if (enc_beat.first != (tx_index == 0) || enc_beat.last != (tx_index == BEATS - 1)) begin
        check(0, $sformatf("tx flit %0d framing", tx_seen));
      end
      if (enc_beat.last) begin
        check(tx_flit == tx_exp[tx_seen], $sformatf("tx flit %0d bytes", tx_seen));
        tx_seen++;
        tx_index = 0;
      end else begin
        tx_index++;
      end
    end
  end

  // Expected receive flits, in order
  typedef struct {
    int index;
    bit train;
    longint last_cycle;
    bit idle;
  } expect_t;

  expect_t expect_queue[$];
  int rx_outstanding = 0;
  int rx_seen = 0;
  int out_index = 0;
  logic [FLIT_BITS-1:0] out_flit;
  cll_rx_beat_t out_first;
  longint out_first_cycle;
  longint max_clean_latency = 0;
  longint max_fix_latency = 0;
  int idle_clean_flits = 0;
  int events_seen = 0;

  always @(posedge clk) begin
    if (rst_n && events.flit) begin
      events_seen++;
      if (!(out_valid && out_beat.first) || events.crc_fail != out_beat.status.crc_fail ||
          events.uncorrectable != out_beat.status.uncorrectable ||
          events.corrected_symbols != out_beat.status.corrected_symbols) begin
        check(0, "event pulse does not match the first beat");
      end
    end
    if (rst_n && out_valid) begin
      out_flit[BEAT_BITS*out_index+:BEAT_BITS] = out_beat.data;
      if (out_index == 0) begin
        out_first = out_beat;
        out_first_cycle = cycle;
      end
      if (out_beat.first != (out_index == 0) || out_beat.last != (out_index == BEATS - 1) ||
          out_beat.lcw != out_first.lcw || out_beat.status != out_first.status) begin
        check(0, $sformatf("rx output %0d framing or status changed inside the flit", rx_seen));
      end
      if (out_beat.last) begin
        out_index = 0;
        rx_seen++;
        rx_outstanding--;
        if (expect_queue.size() == 0) begin
          check(0, "rx flit out that was never sent or was flushed");
        end else begin
          check_flit(expect_queue.pop_front(), out_flit, out_first);
        end
      end else begin
        out_index++;
      end
    end
  end

  task automatic check_flit(expect_t expected, logic [FLIT_BITS-1:0] data, cll_rx_beat_t first);
    int kind = int'(rx_meta[expected.index][15:8]);
    int symbols = int'(rx_meta[expected.index][7:0]);
    logic [FLIT_BITS-1:0] sent = rx_exp[expected.index];
    cll_rx_status_t status = first.status;
    bit ok;
    longint latency = out_first_cycle - expected.last_cycle;
    string what = $sformatf(
        "rx flit %0d kind %0d symbols %0d: good %0d crc_fail %0d unc %0d corr %0d sym %0d",
        expected.index,
        kind,
        symbols,
        status.good,
        status.crc_fail,
        status.uncorrectable,
        status.corrected,
        status.corrected_symbols
    );
    // Never a good flit with wrong bytes
    if (status.good && (data != sent || first.lcw != sent[8*LCW_BYTE+:LCW_BITS])) begin
      check(0, {what, " accepted with wrong bytes"});
      return;
    end
    ok = (status.train_seen == expected.train);
    case (kind)
      GOOD: begin
        ok &= status.good && !status.crc_fail && !status.uncorrectable;
        ok &= (status.corrected == (symbols != 0)) && (int'(status.corrected_symbols) == symbols);
        if (symbols == 0) begin
          if (expected.idle) begin
            idle_clean_flits++;
            if (latency > max_clean_latency) max_clean_latency = latency;
          end
        end else if (latency > max_fix_latency) begin
          max_fix_latency = latency;
        end
      end
      BAD: ok &= !status.good && (status.crc_fail || status.uncorrectable);
      default: begin
        ok &= !status.good && status.crc_fail && !status.uncorrectable && !status.corrected;
        ok &= (data == sent);
      end
    endcase
    check(ok, what);
  endtask

  // Drivers. Valid is lowered only for a gap, because two nonblocking writes
  // to it in one time step did not resolve to the last one under Verilator.
  task automatic send_tx(int index);
    for (int b = 0; b < BEATS; b++) begin
      int gap = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
      if (gap > 0) begin
        tx_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      tx_valid <= 1'b1;
      tx_beat.first <= (b == 0);
      tx_beat.last <= (b == BEATS - 1);
      tx_beat.data <= tx_in[index][BEAT_BITS*b+:BEAT_BITS];
      @(posedge clk);
    end
  endtask

  task automatic rx_pause(int cycles);
    rx_valid <= 1'b0;
    rx_train <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // A flit sent while nothing else is in the decoder counts toward the latency figure
  task automatic send_rx(int index, int max_gap, int beats = BEATS);
    expect_t expected;
    bit train = 1'b0;
    expected.index = index;
    for (int b = 0; b < beats; b++) begin
      int gap = ($urandom_range(0, 3) == 0) ? $urandom_range(0, max_gap) : 0;
      bit seen = ($urandom_range(0, 9) == 0);
      if (gap > 0) begin
        rx_pause(gap);
      end
      if (b == beats - 1) begin
        expected.idle = (rx_outstanding == 0);
      end
      rx_valid <= 1'b1;
      rx_train <= seen;
      train |= seen;
      rx_beat.first <= (b == 0);
      rx_beat.last  <= (b == BEATS - 1);
      rx_beat.data  <= rx_in[index][BEAT_BITS*b+:BEAT_BITS];
      @(posedge clk);
    end
    if (beats == BEATS) begin
      expected.train = train;
      expected.last_cycle = cycle;
      expect_queue.push_back(expected);
      rx_outstanding++;
    end
  endtask

  task automatic wait_rx_idle();
    int guard = 0;
    rx_pause(0);
    while (rx_outstanding != 0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    check(rx_outstanding == 0, "decode section drains");
  endtask

  task automatic pulse_flush();
    rx_pause(0);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    expect_queue.delete();
    rx_outstanding = 0;
    out_index = 0;
  endtask

  initial begin
    int sent_before;
    $readmemh({DIR, "/tx_in.hex"}, tx_in);
    $readmemh({DIR, "/tx_exp.hex"}, tx_exp);
    $readmemh({DIR, "/rx_in.hex"}, rx_in);
    $readmemh({DIR, "/rx_exp.hex"}, rx_exp);
    $readmemh({DIR, "/rx_meta.hex"}, rx_meta);

    // Reset needs an edge, an initial low value gives none
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    fork
      begin
        for (int i = 0; i < N_TX; i++) send_tx(i);
        tx_valid <= 1'b0;
      end
      begin
        // Spaced flits, then flits back to back to fill the buffers
        for (int i = 0; i < N_RX / 2; i++) begin
          send_rx(i, 6);
          if ($urandom_range(0, 3) == 0) rx_pause($urandom_range(1, 20));
        end
        for (int i = N_RX / 2; i < N_RX; i++) send_rx(i, 0);
        rx_pause(1);
      end
    join
    repeat (20) @(posedge clk);
    wait_rx_idle();
    check(tx_seen == N_TX, $sformatf("tx flits out %0d of %0d", tx_seen, N_TX));

    // Flush drops a partial flit and flits still being corrected
    sent_before = rx_seen;
    send_rx(1, 0, (BEATS > 1) ? BEATS - 1 : 1);
    pulse_flush();
    for (int i = 0; i < N_RX; i++) begin
      if (rx_meta[i][15:8] == 8'(GOOD) && rx_meta[i][7:0] >= 8'h02) begin
        send_rx(i, 0);
        break;
      end
    end
    send_rx(0, 0);
    rx_pause(3);
    pulse_flush();
    repeat (30) @(posedge clk);
    check(rx_seen == sent_before, "flush drops every flit in flight");
    send_rx(2, 0);
    wait_rx_idle();
    check(rx_seen == sent_before + 1, "first flit after a flush comes out");

    check(events_seen == rx_seen, $sformatf("one event per flit, %0d for %0d", events_seen, rx_seen
          ));
    check(idle_clean_flits > 0 && max_clean_latency == 2, $sformatf(
          "clean flit latency %0d cycles over %0d idle flits, limit 2",
          max_clean_latency,
          idle_clean_flits
          ));
    $display("clean flit latency %0d, corrected flit latency %0d (last beat in to first beat out)",
             max_clean_latency, max_fix_latency);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
