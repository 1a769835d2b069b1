// Two credit managers facing each other: one sends slots, the other returns credit

module cll_credit_mgr_props
  import cll_pkg::*;
#(
    parameter int unsigned RX_VC_SLOTS = 32
) (
    input logic clk_i,

    input logic [NUM_VC-1:0][2:0] take_raw_i,
    input logic [NUM_VC-1:0][2:0] arrive_raw_i,
    input logic [NUM_VC-1:0][2:0] free_raw_i,
    input logic                   field_take_raw_i,
    input logic                   field_keep_i,
    input logic                   field_deliver_i,
    input logic                   sender_reset_i,
    input logic                   receiver_reset_i,
    input logic                   resume_i
);

  typedef logic [SLOT_ACC_W-1:0] acc_t;

  localparam acc_t RX_SLOTS = acc_t'(RX_VC_SLOTS);
  localparam acc_t AVAIL_MAX = acc_t'(1 << (SLOT_ACC_W - 1));
  localparam int unsigned UNIT_W = $clog2(CREDIT_UNIT);

  function automatic acc_t clamp(logic [2:0] raw, acc_t bound);
    acc_t value;
    value = (raw > 3'(AXIS_SLOTS)) ? acc_t'(AXIS_SLOTS) : acc_t'(raw);
    return (value > bound) ? bound : value;
  endfunction

  // Outages: one side's core reset, then the partner_fresh pulse at the other
  logic started_q = 1'b0;
  logic sender_reset_q = 1'b0;
  logic receiver_reset_q = 1'b0;
  logic down_q = 1'b0;
  logic sender_was_reset_q = 1'b0;

  logic sender_rst_n;
  logic receiver_rst_n;
  logic link_down;
  logic sender_fresh;
  logic receiver_fresh;
  logic start_sender_reset;
  logic start_receiver_reset;

  assign sender_rst_n = started_q && !sender_reset_q;
  assign receiver_rst_n = started_q && !receiver_reset_q;
  assign link_down = down_q || sender_reset_q || receiver_reset_q;
  assign start_sender_reset = started_q && sender_reset_i && !link_down;
  assign start_receiver_reset = started_q && receiver_reset_i && !sender_reset_i && !link_down;
  assign sender_fresh = resume_i && down_q && !sender_was_reset_q;
  assign receiver_fresh = resume_i && down_q && sender_was_reset_q;

  // Units under proof
  cll_link_ctrl_t sender_ctrl;
  cll_link_ctrl_t receiver_ctrl;

  always_comb begin
    sender_ctrl = '0;
    sender_ctrl.partner_fresh = sender_fresh;
    receiver_ctrl = '0;
    receiver_ctrl.partner_fresh = receiver_fresh;
  end

  logic [NUM_VC-1:0][2:0] take;
  acc_t [NUM_VC-1:0] avail;
  acc_t [NUM_VC-1:0] sender_unused_avail;
  logic [NUM_VC-1:0][2:0] freed;
  acc_t [NUM_VC-1:0] used_q = '0;
  acc_t [NUM_VC-1:0] in_flight_q = '0;
  logic deliver;
  cll_feedback_t feedback;
  cll_credit_field_t sender_unused_field;
  cll_credit_field_t field;
  logic field_take;
  logic chan_valid_q = 1'b0;
  cll_credit_field_t chan_q = '0;

  always_comb begin
    feedback = '0;
    feedback.credit_vc = chan_q.vc;
    feedback.credit = chan_q.credit;
  end

  cll_credit_mgr #(
      .RX_VC_SLOTS(RX_VC_SLOTS)
  ) u_sender (
      .clk_i              (clk_i),
      .rst_ni             (sender_rst_n),
      .link_ctrl_i        (sender_ctrl),
      .credit_take_i      (take),
      .credit_avail_o     (avail),
      .fb_valid_i         (deliver),
      .fb_i               (feedback),
      .rx_freed_i         ('0),
      .rx_used_i          ('0),
      .credit_field_o     (sender_unused_field),
      .credit_field_take_i(1'b0)
  );

  cll_credit_mgr #(
      .RX_VC_SLOTS(RX_VC_SLOTS)
  ) u_receiver (
      .clk_i              (clk_i),
      .rst_ni             (receiver_rst_n),
      .link_ctrl_i        (receiver_ctrl),
      .credit_take_i      ('0),
      .credit_avail_o     (sender_unused_avail),
      .fb_valid_i         (1'b0),
      .fb_i               ('0),
      .rx_freed_i         (freed),
      .rx_used_i          (used_q),
      .credit_field_o     (field),
      .credit_field_take_i(field_take)
  );

  // Legal stimulus: takes within the offered credit, frees within the buffer
  logic [NUM_VC-1:0][2:0] arrive;

  always_comb begin
    for (int c = 0; c < NUM_VC; c++) begin
      take[c] = 3'(clamp(take_raw_i[c], avail[c]));
      if (!sender_rst_n || sender_fresh) begin
        take[c] = '0;
      end
      freed[c]  = receiver_rst_n ? 3'(clamp(free_raw_i[c], used_q[c])) : '0;
      arrive[c] = 3'(clamp(arrive_raw_i[c], in_flight_q[c]));
    end
  end

  // Credit fields travel in order and may be lost or delayed. No field reaches
  // the sender in its partner_fresh cycle here, that case has its own task.
  logic field_enter;

  assign field_take = receiver_rst_n && !receiver_fresh && field_take_raw_i;
`ifdef FRESH_FIELD
  // A receiver back from reset may already send while the sender still waits
  // for its resume, so a field can meet the sender's partner_fresh pulse
  assign field_enter = !link_down || (down_q && !sender_was_reset_q);
  assign deliver = chan_valid_q && field_deliver_i && (!link_down || sender_fresh);
`else
  assign field_enter = !link_down;
  assign deliver = chan_valid_q && field_deliver_i && !link_down;
`endif

  // Reference accounting from the specification
  acc_t [  NUM_VC-1:0] model_sent_q = '0;
  acc_t [  NUM_VC-1:0] model_limit_q = '0;
  logic [  NUM_VC-1:0] model_valid_q = '0;
  acc_t [  NUM_VC-1:0] model_advertised_q = {NUM_VC{RX_SLOTS}};
  acc_t [  NUM_VC-1:0] model_avail;
  logic [VC_IDX_W-1:0] rotation_q = '0;


  always_comb begin
    for (int c = 0; c < NUM_VC; c++) begin
      model_avail[c] = model_valid_q[c] ? model_limit_q[c] - model_sent_q[c] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    sender_reset_q <= start_sender_reset;
    receiver_reset_q <= start_receiver_reset;

    // Fields
    if (deliver) begin
      chan_valid_q <= 1'b0;
    end
    if (field_take && field_enter && field_keep_i && (!chan_valid_q || deliver)) begin
      chan_valid_q <= 1'b1;
      chan_q <= field;
    end
    if (field_take) begin
      rotation_q <= (rotation_q == VC_IDX_W'(NUM_VC - 1)) ? '0 : rotation_q + 1'b1;
    end

    for (int c = 0; c < NUM_VC; c++) begin
      model_sent_q[c] <= model_sent_q[c] + acc_t'(take[c]);
      if (!link_down) begin
        in_flight_q[c] <= in_flight_q[c] + acc_t'(take[c]) - acc_t'(arrive[c]);
      end else begin
        in_flight_q[c] <= in_flight_q[c] - acc_t'(arrive[c]);
      end
      used_q[c] <= used_q[c] + acc_t'(arrive[c]) - acc_t'(freed[c]);
      model_advertised_q[c] <= model_advertised_q[c] + acc_t'(freed[c]);

      if (receiver_fresh) begin
        model_advertised_q[c] <= RX_SLOTS - used_q[c] + acc_t'(freed[c]);
      end
      if (sender_fresh) begin
        model_sent_q[c]  <= '0;
        model_valid_q[c] <= 1'b0;
      end
      // A field meeting the partner_fresh pulse is dropped, as the specification says
      if (deliver && 32'(chan_q.vc) == c && !sender_fresh) begin
        model_limit_q[c] <= {chan_q.credit, UNIT_W'(0)};
        model_valid_q[c] <= 1'b1;
      end

      // A core reset empties that side and drops what is on the wire
      if (sender_reset_q) begin
        model_sent_q[c]  <= '0;
        model_limit_q[c] <= '0;
        model_valid_q[c] <= 1'b0;
        in_flight_q[c]   <= '0;
      end
      if (receiver_reset_q) begin
        model_advertised_q[c] <= RX_SLOTS;
        used_q[c] <= '0;
        in_flight_q[c] <= '0;
      end
    end

    if (sender_reset_q || receiver_reset_q) begin
      chan_valid_q <= 1'b0;
      down_q <= 1'b1;
      sender_was_reset_q <= sender_reset_q;
    end else if (sender_fresh || receiver_fresh) begin
      down_q <= 1'b0;
    end
    if (receiver_reset_q) begin
      rotation_q <= '0;
    end
  end

  // Window facts that tie the two sides together
  logic [NUM_VC-1:0][SLOT_ACC_W:0] outstanding;
  acc_t [NUM_VC-1:0] ahead_of_sent;
  acc_t [NUM_VC-1:0] ahead_of_limit;
  logic [NUM_VC-1:0][SLOT_ACC_W:0] limit_span;
  logic [NUM_VC-1:0][SLOT_ACC_W+1:0] offered_span;
  acc_t chan_limit;
  acc_t chan_ahead_of_sent;
  acc_t chan_ahead_of_limit;

  always_comb begin
    for (int c = 0; c < NUM_VC; c++) begin
      outstanding[c] = {1'b0, in_flight_q[c]} + {1'b0, used_q[c]};
      ahead_of_sent[c] = model_advertised_q[c] - model_sent_q[c];
      ahead_of_limit[c] = model_advertised_q[c] - model_limit_q[c];
      limit_span[c] = {1'b0, ahead_of_limit[c]} + {1'b0, model_avail[c]};
      offered_span[c] = (SLOT_ACC_W + 2)'(avail[c]) + (SLOT_ACC_W + 2)'(outstanding[c]);
    end

    chan_limit = {chan_q.credit, UNIT_W'(0)};
    chan_ahead_of_sent = model_advertised_q[chan_q.vc[VC_IDX_W-1:0]] -
        model_sent_q[chan_q.vc[VC_IDX_W-1:0]];
    chan_ahead_of_limit = model_advertised_q[chan_q.vc[VC_IDX_W-1:0]] - chan_limit;
  end

`ifdef FORMAL

  for (genvar c = 0; c < NUM_VC; c++) begin : g_vc
    always_comb begin
      if (started_q) begin
        // The receiver buffer never holds more than it advertised
        no_overrun_a :
        assert (in_flight_q[c] <= RX_SLOTS && used_q[c] <= RX_SLOTS && outstanding[c] <= {1'b0, RX_SLOTS});
        // Advertised minus sent is exactly the free space while the link is up
        window_a :
        assert (link_down || {1'b0, ahead_of_sent[c]} == {1'b0, RX_SLOTS} - outstanding[c]);
        // The sender limit never passes what was advertised
        limit_behind_a :
        assert (link_down || (!model_valid_q[c] && model_sent_q[c] == '0) ||
                (model_valid_q[c] && limit_span[c] <= {1'b0, RX_SLOTS} &&
                 model_limit_q[c][UNIT_W-1:0] == '0));
      end
    end

    // The credit the sender holds never exceeds the space left in the
    // receiver's buffer. The sum is taken without wrapping, so a limit or sent
    // count mishandled at the 1024-slot wrap shows up as a large offer.
    always_comb begin
      if (started_q && !link_down) begin
        credit_within_space_a : assert (offered_span[c] <= (SLOT_ACC_W + 2)'(RX_SLOTS));
      end
    end

    // While one side is down nothing is on the wire, and the reset side is empty
    always_comb begin
      if (down_q) begin
        down_empty_a :
        assert (in_flight_q[c] == '0 &&
                (sender_was_reset_q ? model_sent_q[c] == '0 && !model_valid_q[c] :
                                      used_q[c] == '0 && model_advertised_q[c] == RX_SLOTS));
      end
    end

    always_comb begin
      if (sender_rst_n) begin
        avail_exact_a : assert (avail[c] == model_avail[c]);
        avail_bound_a : assert (avail[c] <= AVAIL_MAX);
      end
    end

    // Induction strengthening: the counters inside both units follow the model
    always_comb begin
      if (sender_rst_n) begin
        sender_state_a :
        assert (u_sender.sent_q[c] == model_sent_q[c] &&
                u_sender.limit_valid_q[c] == model_valid_q[c] &&
                (!model_valid_q[c] || u_sender.limit_q[c] == model_limit_q[c]));
      end
      if (receiver_rst_n) begin
        receiver_state_a : assert (u_receiver.advertised_q[c] == model_advertised_q[c]);
      end
    end

    // After a restart nothing is offered until that channel's first field
    logic fresh_without_field_q = 1'b0;

    always_ff @(posedge clk_i) begin
      fresh_without_field_q <= sender_fresh;
    end

    always_comb begin
      if (sender_rst_n && fresh_without_field_q) begin
        avail_zero_after_fresh_a : assert (avail[c] == '0);
      end
    end
  end

  // One outage at a time
  always_comb begin
    if (started_q) begin
      one_outage_a :
      assert (!(sender_reset_q && receiver_reset_q) && !(down_q && (sender_reset_q || receiver_reset_q)));
`ifndef FRESH_FIELD
      down_quiet_a : assert (!down_q || !chan_valid_q);
`endif
    end
  end

  // A field on the wire is never behind what was sent, nor ahead of the advertised limit
  always_comb begin
    if (started_q && !link_down && chan_valid_q) begin
      field_in_flight_a :
      assert (32'(chan_q.vc) < NUM_VC && chan_ahead_of_limit <= chan_ahead_of_sent &&
              chan_ahead_of_sent <= RX_SLOTS &&
              (!model_valid_q[chan_q.vc[VC_IDX_W-1:0]] ||
               chan_ahead_of_limit <= ahead_of_limit[chan_q.vc[VC_IDX_W-1:0]]));
    end
  end

  always_comb begin
    if (receiver_rst_n) begin
      field_exact_a :
      assert (32'(field.vc) < NUM_VC &&
              field.credit == model_advertised_q[field.vc[VC_IDX_W-1:0]][SLOT_ACC_W-1:UNIT_W]);
      field_rotation_a : assert (field.vc == 3'(rotation_q));
    end
  end

  // Each credit field received is at or ahead of the one before, modulo 1024
  // slots, by at most the buffer size. At RX_VC_SLOTS 512 the lead reaches
  // exactly 512 when the sender had used all its credit and the receiver then
  // freed its whole buffer, so the bound is RX_VC_SLOTS and not AVAIL_MAX.
  always @(posedge clk_i) begin
    if (sender_rst_n && deliver && !sender_fresh && model_valid_q[chan_q.vc[VC_IDX_W-1:0]]) begin
      field_monotonic_a :
      assert ((chan_limit - model_limit_q[chan_q.vc[VC_IDX_W-1:0]]) <= RX_SLOTS);
    end
  end

`else

  int unsigned fail_count[11];
  int unsigned hit_count [11];
  int unsigned reach_count[4];

  for (genvar c = 0; c < NUM_VC; c++) begin : g_vc
    no_overrun_a :
    assert property (@(posedge clk_i) started_q |-> outstanding[c] <= {1'b0, RX_SLOTS})
    else fail_count[0]++;

    window_a :
    assert property (@(posedge clk_i) started_q && !link_down |->
        {1'b0, ahead_of_sent[c]} == {1'b0, RX_SLOTS} - outstanding[c])
    else fail_count[1]++;

    limit_behind_a :
    assert property (@(posedge clk_i) started_q && !link_down && model_valid_q[c] |->
        limit_span[c] <= {1'b0, RX_SLOTS})
    else fail_count[2]++;

    avail_exact_a :
    assert property (@(posedge clk_i) disable iff (!sender_rst_n) avail[c] == model_avail[c])
    else fail_count[4]++;

    avail_bound_a :
    assert property (@(posedge clk_i) disable iff (!sender_rst_n) avail[c] <= AVAIL_MAX)
    else fail_count[5]++;

    // After a restart nothing is offered until that channel's first field
    avail_zero_after_fresh_a :
    assert property (@(posedge clk_i) disable iff (!sender_rst_n)
        sender_fresh |=> avail[c] == '0)
    else fail_count[9]++;

    credit_within_space_a :
    assert property (@(posedge clk_i) started_q && !link_down |->
        offered_span[c] <= (SLOT_ACC_W + 2)'(RX_SLOTS))
    else fail_count[10]++;
  end

  field_in_flight_a :
  assert property (@(posedge clk_i) started_q && !link_down && chan_valid_q |->
      32'(chan_q.vc) < NUM_VC && chan_ahead_of_limit <= chan_ahead_of_sent &&
      chan_ahead_of_sent <= RX_SLOTS &&
      (!model_valid_q[chan_q.vc[VC_IDX_W-1:0]] ||
       chan_ahead_of_limit <= ahead_of_limit[chan_q.vc[VC_IDX_W-1:0]]))
  else fail_count[3]++;

  field_exact_a :
  assert property (@(posedge clk_i) disable iff (!receiver_rst_n)
      field.credit == model_advertised_q[field.vc[VC_IDX_W-1:0]][SLOT_ACC_W-1:UNIT_W])
  else fail_count[6]++;

  field_rotation_a :
  assert property (@(posedge clk_i) disable iff (!receiver_rst_n) field.vc == 3'(rotation_q))
  else fail_count[7]++;

  field_monotonic_a :
  assert property (@(posedge clk_i) disable iff (!sender_rst_n)
      deliver && model_valid_q[chan_q.vc[VC_IDX_W-1:0]] |->
      (chan_limit - model_limit_q[chan_q.vc[VC_IDX_W-1:0]]) <= RX_SLOTS)
  else fail_count[8]++;

  // Activation counts
  always_ff @(posedge clk_i) begin
    if (started_q && outstanding[0] == {1'b0, RX_SLOTS}) hit_count[0]++;
    if (started_q && !link_down && outstanding[0] != 0) hit_count[1]++;
    if (started_q && !link_down && model_valid_q[0] && model_avail[0] == 0) hit_count[2]++;
    if (started_q && !link_down && chan_valid_q) hit_count[3]++;
    if (sender_rst_n && avail[0] != 0) hit_count[4]++;
    if (sender_rst_n && model_sent_q[0] > acc_t'(900)) hit_count[5]++;
    if (receiver_rst_n && field_take) hit_count[6]++;
    if (receiver_rst_n && field_take && field.vc != 0) hit_count[7]++;
    if (sender_rst_n && deliver && model_valid_q[chan_q.vc[VC_IDX_W-1:0]]) hit_count[8]++;
    if (sender_fresh) hit_count[9]++;
    if (started_q && !link_down && offered_span[0] == (SLOT_ACC_W + 2)'(RX_SLOTS) && avail[0] != 0)
      hit_count[10]++;
  end

  // Situations the credit property must cross
  always_ff @(posedge clk_i) begin
    if (sender_rst_n && !link_down && outstanding[0] != 0 &&
        {1'b0, model_sent_q[0]} + (SLOT_ACC_W + 1)'(take[0]) > (SLOT_ACC_W + 1)'(2 ** SLOT_ACC_W - 1))
      reach_count[0]++;
    if (field_take && !link_down && !field_keep_i) reach_count[1]++;
    if (start_sender_reset) reach_count[2]++;
    if (start_receiver_reset) reach_count[3]++;
  end

`endif

endmodule
