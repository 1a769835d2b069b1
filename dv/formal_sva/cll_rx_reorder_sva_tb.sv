// Random run of the reorder engine properties: loss, duplicates, reordering, restarts

module cll_rx_reorder_sva_tb
  import cll_pkg::*;
;

  localparam int unsigned PROPS = 17;
  localparam string NAMES[PROPS] = '{
      "released_in_order_a",
      "released_good_data_a",
      "released_was_accepted_a",
      "released_payload_a",
      "nak_not_released_a",
      "nak_gbn_at_expected_a",
      "nak_not_accepted_a",
      "ack_lead_a",
      "window_a",
      "monotonic_a",
      "release_progress_a",
      "expected_not_held_a",
      "released_once_a",
      "held_until_released_a",
      "nak_first_a",
      "renak_progress_a",
      "nak_ahead_bound_a"
  };

  logic clk = 1'b0;
  logic in_valid_raw;
  logic good_raw;
  logic is_data_raw;
  logic [SEQ_W-1:0] seq_raw;
  cll_lcw_t lcw_raw;
  logic [15:0] data_raw;
  logic flush_raw;
  logic resume_raw;
  logic fresh_raw;
  logic flit_sent_raw;
  logic [15:0] renak_interval = 16'd40;
  logic [WIDTH_LOG_W-1:0] width_pick;
  logic [SEQ_W-1:0] watched_pick = '0;

  int unsigned cycles = 200000;
  int unsigned width = 0;
  logic width_fixed = 1'b0;
  int unsigned seed = 1;

  cll_rx_reorder_props u_props (
      .clk_i              (clk),
      .in_valid_raw_i     (in_valid_raw),
      .good_raw_i         (good_raw),
      .is_data_raw_i      (is_data_raw),
      .seq_raw_i          (seq_raw),
      .lcw_raw_i          (lcw_raw),
      .data_raw_i         (data_raw),
      .flush_raw_i        (flush_raw),
      .resume_raw_i       (resume_raw),
      .fresh_raw_i        (fresh_raw),
      .flit_sent_raw_i    (flit_sent_raw),
      .renak_interval_i   (renak_interval),
      .width_pick_i       (width_pick),
      .watched_pick_i     (watched_pick),
      .watched_data_pick_i(16'($urandom))
  );

  always #1 clk = !clk;

  // A sender model: sends the next number most of the time, resends what a
  // NAK names, and sometimes jumps ahead or back to make gaps and duplicates.
  // A NAK is answered only once taken, after a round trip of 8 to 40 cycles,
  // and one in four is lost, so the re-NAK has work to do.
  localparam int unsigned ANSWERS = 8;

  logic [SEQ_W-1:0] send_next = '0;
  logic [SEQ_W-1:0] answer_seq[ANSWERS];
  int unsigned answer_due[ANSWERS];
  int unsigned answer_count = 0;
  int unsigned now = 0;

  logic taken = 1'b0;
  logic [SEQ_W-1:0] taken_seq;

  always @(posedge clk) begin
    taken <= u_props.nak_pop;
    taken_seq <= u_props.nak.seq;
  end

  always @(negedge clk) begin
    int unsigned pick;
    pick = $urandom % 100;
    now++;
    if (taken && ($urandom % 4) != 0 && answer_count < ANSWERS) begin
      answer_seq[answer_count] = taken_seq;
      answer_due[answer_count] = now + 8 + ($urandom % 33);
      answer_count++;
    end
    in_valid_raw <= ($urandom % 4) != 0;
    good_raw <= ($urandom % 8) != 0;
    is_data_raw <= ($urandom % 6) != 0;
    lcw_raw <= cll_lcw_t'({$urandom, $urandom});
    data_raw <= 16'($urandom);
    if (answer_count != 0 && answer_due[0] <= now && pick < 60) begin
      seq_raw <= answer_seq[0];
      for (int i = 0; i + 1 < ANSWERS; i++) begin
        answer_seq[i] = answer_seq[i+1];
        answer_due[i] = answer_due[i+1];
      end
      answer_count--;
    end else if (pick < 80) begin
      seq_raw   <= send_next;
      send_next <= send_next + 1'b1;
    end else if (pick < 90) begin
      seq_raw <= u_props.expected + SEQ_W'($urandom % 48);
    end else if (pick < 97) begin
      seq_raw <= u_props.expected - SEQ_W'($urandom % 8);
    end else begin
      seq_raw <= SEQ_W'($urandom);
    end
    if (send_next - u_props.expected > SEQ_W'(60)) begin
      send_next <= u_props.expected;
    end
    flush_raw <= ($urandom % 500) == 0;
    resume_raw <= ($urandom % 300) == 0;
    fresh_raw <= ($urandom % 4) == 0;
    flit_sent_raw <= ($urandom % 3) == 0;
    width_pick <= width_fixed ? WIDTH_LOG_W'(width) : WIDTH_LOG_W'($urandom);
    watched_pick <= SEQ_W'($urandom % 64);
    if (u_props.fresh) begin
      send_next <= '0;
    end
  end

  initial begin
    int unsigned passed;
    int unsigned failed;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("renak_interval=%d", renak_interval));
    width_fixed = $value$plusargs("width_log2=%d", width);
    width_pick  = WIDTH_LOG_W'(width);
    void'($urandom(seed));
    repeat (cycles) @(posedge clk);
    passed = 0;
    failed = 0;
    for (int i = 0; i < PROPS; i++) begin
      if (u_props.fail_count[i] == 0 && u_props.hit_count[i] != 0) begin
        passed++;
        $display("%-26s pass  (%0d activations)", NAMES[i], u_props.hit_count[i]);
      end else begin
        failed++;
        $display("%-26s FAIL  (%0d failures, %0d activations)", NAMES[i], u_props.fail_count[i],
                 u_props.hit_count[i]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "property failures");
    $finish;
  end

endmodule
