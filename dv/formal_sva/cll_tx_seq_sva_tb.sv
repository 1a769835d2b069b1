// Random run of the sequencer properties: acks, NAKs, go-back-N, retrains, restarts

module cll_tx_seq_sva_tb
  import cll_pkg::*;
;

  localparam int unsigned PROPS = 11;
  localparam string NAMES[PROPS] = '{
      "window_bound_a",
      "ack_from_partner_a",
      "ack_within_sent_a",
      "sent_not_acked_a",
      "resend_same_payload_a",
      "next_seq_step_a",
      "fields_left_zero_a",
      "issued_with_room_a",
      "sent_while_active_a",
      "freed_by_covering_ack_a",
      "nak_replay_bound_a"
  };

  localparam int unsigned REPLAY_DEPTH = 32;

  logic clk = 1'b0;
  logic flit_valid;
  logic [15:0] payload_raw;
  logic [SLOT_CNT_W-1:0] slot_count;
  logic [2:0] slot_vc;
  logic [FLIT_SLOTS-1:0] slot_last;
  logic fb_valid;
  logic [SEQ_W-1:0] fb_ack;
  logic [SEQ_W-1:0] fb_nak_seq;
  logic fb_nak_gbn;
  logic lane_room;
  logic retrain_raw;
  logic resume_raw;
  logic fresh_raw;
  logic [SEQ_W-1:0] resume_seq;
  logic [WIDTH_LOG_W-1:0] width_pick;

  int unsigned cycles = 200000;
  int unsigned seed = 1;

  cll_tx_seq_props u_props (
      .clk_i           (clk),
      .flit_valid_i    (flit_valid),
      .payload_raw_i   (payload_raw),
      .slot_count_i    (slot_count),
      .slot_vc_i       (slot_vc),
      .slot_last_i     (slot_last),
      .fb_valid_i      (fb_valid),
      .fb_ack_i        (fb_ack),
      .fb_nak_seq_i    (fb_nak_seq),
      .fb_nak_gbn_i    (fb_nak_gbn),
      .lane_room_i     (lane_room),
      .retrain_raw_i   (retrain_raw),
      .resume_raw_i    (resume_raw),
      .fresh_raw_i     (fresh_raw),
      .resume_seq_i    (resume_seq),
      .replay_timeout_i(6'd50),
      .replay_limit_i  (3'd7),
      .renak_interval_i(6'd4),
      .width_pick_i    (width_pick)
  );

  always #1 clk = !clk;

  // Feedback mostly inside the window, with some stale and some wild values.
  // Acks lag the sends, so the window fills up now and then.
  function automatic logic [SEQ_W-1:0] in_window(int unsigned spread);
    int unsigned room;
    room = 32'(SEQ_W'(u_props.next_seq - u_props.acked));
    if (room == 0 || spread == 0) return u_props.acked;
    return u_props.acked + SEQ_W'($urandom % (room < spread ? room : spread));
  endfunction

  always @(negedge clk) begin
    int unsigned pick;
    pick = $urandom % 100;
    flit_valid <= ($urandom % 5) != 0;
    payload_raw <= 16'($urandom);
    slot_count <= SLOT_CNT_W'($urandom % 15);
    slot_vc <= 3'($urandom);
    slot_last <= FLIT_SLOTS'($urandom);
    fb_valid <= ($urandom % 3) == 0;
    fb_ack <= (pick < 85) ? in_window(
        ((u_props.next_seq / 64) % 2 == 0) ? 3 : 40
    ) : (pick < 95) ? u_props.acked - SEQ_W'($urandom % 4) : SEQ_W'($urandom);
    fb_nak_seq <= (($urandom % 4) == 0) ? u_props.acked + 1'b1 + SEQ_W'($urandom % 8) : fb_ack;
    fb_nak_gbn <= ($urandom % 4) == 0;
    lane_room <= ($urandom % 4) != 0;
    retrain_raw <= ($urandom % 2000) == 0;
    resume_raw <= ($urandom % 20) == 0;
    fresh_raw <= ($urandom % 3) == 0;
    width_pick <= WIDTH_LOG_W'($urandom);
    resume_seq <= (($urandom % 8) != 0) ? in_window(REPLAY_DEPTH) + 1'b1 : SEQ_W'($urandom);
  end

  initial begin
    int unsigned passed;
    int unsigned failed;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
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
