// Sequencer against its mutant m16 copy, same inputs, equal outputs

module cll_tx_seq_m16_miter
  import cll_pkg::*;
#(
    parameter int unsigned REPLAY_DEPTH = 32
) (
    input logic clk_i,
    input logic reset_request_ni,

    input cll_cfg_t                            cfg_i,
    input cll_link_ctrl_t                      link_ctrl_i,
    input logic                                flit_valid_i,
    input logic           [    FLIT_SLOTS-1:0] slot_last_i,
    input logic           [    SLOT_CNT_W-1:0] slot_count_i,
    input logic           [               2:0] slot_vc_i,
    input logic           [BEATS_PER_FLIT-1:0] payload_bit_i,
    input logic                                fb_valid_i,
    input cll_feedback_t                       fb_i,
    input logic                                lane_room_i
);

  localparam int unsigned ROWS = REPLAY_DEPTH * BEATS_PER_FLIT;

  // Reset held over the first two cycles, then free
  logic [1:0] reset_cycles_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_cycles_q != 2'd2) begin
      reset_cycles_q <= reset_cycles_q + 1'b1;
    end
  end

  assign rst_n = (reset_cycles_q == 2'd2) && reset_request_ni;

  // Link state from training. Resume raises active after more than a flit's
  // beats of idle cycles, as the link tests check with resume_after_idle_a
  // (cll_link_mutant_rules). Everything else is free.
  localparam int unsigned IDLE_W = 3;

  logic active_q;
  logic [IDLE_W-1:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      idle_q   <= '0;
    end else begin
      active_q <= link_ctrl_i.active;
      if (link_ctrl_i.active) begin
        idle_q <= '0;
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && link_ctrl_i.resume) begin
      resume_after_idle_a :
      assume (!active_q && (32'(idle_q) > BEATS_PER_FLIT) && !link_ctrl_i.flush &&
              link_ctrl_i.active);
    end
  end

  // The payload carries one free bit per beat. The sequencer stores and sends
  // payload without steering on it, so the other bits would add RAM state and
  // nothing else. The slot map and the control word stay whole.
  cll_tx_flit_t flit;

  always_comb begin
    flit = '0;
    flit.slot_last = slot_last_i;
    flit.slot_count = slot_count_i;
    flit.slot_vc = slot_vc_i;
    for (int b = 0; b < BEATS_PER_FLIT; b++) begin
      flit.payload[BEAT_BITS*b] = payload_bit_i[b];
    end
  end

  // The two copies
  logic ready_gold;
  logic ready_mutant;
  logic issue_gold;
  logic issue_mutant;
  logic beat_valid_gold;
  logic beat_valid_mutant;
  cll_beat_t beat_gold;
  cll_beat_t beat_mutant;
  logic retrain_gold;
  logic retrain_mutant;
  logic [SEQ_W-1:0] next_seq_gold;
  logic [SEQ_W-1:0] next_seq_mutant;
  logic [SEQ_W-1:0] acked_gold;
  logic [SEQ_W-1:0] acked_mutant;
  cll_tx_events_t events_gold;
  cll_tx_events_t events_mutant;

  cll_tx_seq #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg_i),
      .link_ctrl_i  (link_ctrl_i),
      .flit_valid_i (flit_valid_i),
      .flit_i       (flit),
      .flit_ready_o (ready_gold),
      .fb_valid_i   (fb_valid_i),
      .fb_i         (fb_i),
      .lane_room_i  (lane_room_i),
      .issue_o      (issue_gold),
      .beat_valid_o (beat_valid_gold),
      .beat_o       (beat_gold),
      .retrain_req_o(retrain_gold),
      .next_seq_o   (next_seq_gold),
      .acked_o      (acked_gold),
      .events_o     (events_gold)
  );

  cll_tx_seq_m16 #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg_i),
      .link_ctrl_i  (link_ctrl_i),
      .flit_valid_i (flit_valid_i),
      .flit_i       (flit),
      .flit_ready_o (ready_mutant),
      .fb_valid_i   (fb_valid_i),
      .fb_i         (fb_i),
      .lane_room_i  (lane_room_i),
      .issue_o      (issue_mutant),
      .beat_valid_o (beat_valid_mutant),
      .beat_o       (beat_mutant),
      .retrain_req_o(retrain_mutant),
      .next_seq_o   (next_seq_mutant),
      .acked_o      (acked_mutant),
      .events_o     (events_mutant)
  );

  // Equal outputs in every cycle, the beat included
  always_comb begin
    ready_equal_a : assert (ready_gold == ready_mutant);
    issue_equal_a : assert (issue_gold == issue_mutant);
    beat_valid_equal_a : assert (beat_valid_gold == beat_valid_mutant);
    beat_equal_a : assert (beat_gold == beat_mutant);
    retrain_equal_a : assert (retrain_gold == retrain_mutant);
    next_seq_equal_a : assert (next_seq_gold == next_seq_mutant);
    acked_equal_a : assert (acked_gold == acked_mutant);
    events_equal_a : assert (events_gold == events_mutant);
  end

  // The replay rows have no reset. Both copies start with the same rows.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      for (int e = 0; e < ROWS; e++) begin
        assume (u_gold.u_ram.mem[e] == u_mutant.u_ram.mem[e]);
      end
    end
  end

  // Every register but the abort flag is equal in both copies, and the flags
  // agree while stage A holds a flit. A flit in stage A was issued while
  // active, so the idle count is at most its beat. These make the equal
  // outputs inductive.
  always_comb begin
    idle_below_beat_a : assert (!u_gold.a_valid_q || (32'(idle_q) <= 32'(u_gold.a_beat_q)));
    abort_while_valid_a : assert (!u_gold.a_valid_q || (u_gold.a_abort_q == u_mutant.a_abort_q));
    same_window_a :
    assert ((u_gold.next_seq_q == u_mutant.next_seq_q) &&
            (u_gold.acked_q == u_mutant.acked_q) &&
            (u_gold.nak_fifo_q == u_mutant.nak_fifo_q) &&
            (u_gold.nak_count_q == u_mutant.nak_count_q) &&
            (u_gold.gbn_q == u_mutant.gbn_q) &&
            (u_gold.gbn_ptr_q == u_mutant.gbn_ptr_q));
    same_timers_a :
    assert ((u_gold.timeout_pending_q == u_mutant.timeout_pending_q) &&
            (u_gold.timer_q == u_mutant.timer_q) &&
            (u_gold.replay_count_q == u_mutant.replay_count_q) &&
            (u_gold.count_age_q == u_mutant.count_age_q) &&
            (u_gold.count_open_q == u_mutant.count_open_q) &&
            (u_gold.resume_pass_q == u_mutant.resume_pass_q));
    same_filter_a :
    assert ((u_gold.resent_valid_q == u_mutant.resent_valid_q) &&
            (u_gold.resent_seq_q == u_mutant.resent_seq_q));
    same_stage_a_a :
    assert ((u_gold.a_valid_q == u_mutant.a_valid_q) &&
            (u_gold.a_kind_q == u_mutant.a_kind_q) &&
            (u_gold.a_beat_q == u_mutant.a_beat_q) &&
            (u_gold.a_seq_q == u_mutant.a_seq_q) &&
            (u_gold.flit_q == u_mutant.flit_q));
    same_stage_b_a :
    assert ((u_gold.b_valid_q == u_mutant.b_valid_q) &&
            (u_gold.b_kind_q == u_mutant.b_kind_q) &&
            (u_gold.b_beat_q == u_mutant.b_beat_q) &&
            (u_gold.b_seq_q == u_mutant.b_seq_q) &&
            (u_gold.b_data_q == u_mutant.b_data_q) &&
            (u_gold.mid_flit_q == u_mutant.mid_flit_q));
    same_ram_a : assert (u_gold.u_ram.rdata_q == u_mutant.u_ram.rdata_q);
    for (int e = 0; e < ROWS; e++) begin
      assert (u_gold.u_ram.mem[e] == u_mutant.u_ram.mem[e]);
    end
  end

  // The proof is not vacuous: the abort flags part after a partner restart,
  // and a beat leaves after that
  logic differed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (u_gold.a_abort_q != u_mutant.a_abort_q) begin
      differed_q <= 1'b1;
    end
  end

  always_comb begin
    differ_c : cover (u_gold.a_abort_q != u_mutant.a_abort_q);
    beat_after_c : cover (differed_q && beat_valid_gold && rst_n);
  end

endmodule
