// Transmit packer. Every channel has its own packing lane that fills that
// channel's flit buffers, so the lanes together take up to one word per
// channel each cycle. Once per flit taken we grant the next one round robin
// over the channels, full or closing flits first and any non-empty flit when
// there is none. The winner stays registered and keeps growing until the
// sequencer takes it.

`include "cll_assert.svh"

module cll_tx_packer
  import cll_pkg::*;
#(
    parameter int unsigned BUFFERS = 2
) (
    input logic clk_i,
    // Assertions also sample rst_ni synchronously in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only partner_fresh matters here
    // verilator lint_off UNUSEDSIGNAL
    input cll_link_ctrl_t link_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic [NUM_VC-1:0]                  s_axis_tvalid_i,
    output logic [NUM_VC-1:0]                  s_axis_tready_o,
    input  logic [NUM_VC-1:0][AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [NUM_VC-1:0][AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic [NUM_VC-1:0]                  s_axis_tlast_i,

    input  logic [NUM_VC-1:0][SLOT_ACC_W-1:0] credit_avail_i,
    output logic [NUM_VC-1:0][           2:0] credit_take_o,

    output logic           flit_valid_o,
    output cll_tx_flit_t   flit_o,
    input  logic           flit_ready_i,
    output cll_pk_events_t events_o
);

  typedef logic [VC_IDX_W-1:0] vc_idx_t;

  logic flush;

  assign flush = link_ctrl_i.partner_fresh;

  // Grant state
  logic grant_valid_q;
  logic grant_valid_d;
  vc_idx_t grant_q;
  vc_idx_t grant_d;
  vc_idx_t last_grant_q;
  vc_idx_t last_grant_d;
  logic take;

  // Packing lanes
  logic [NUM_VC-1:0] present;
  logic [NUM_VC-1:0] lane_take;
  logic [NUM_VC-1:0][SLOT_CNT_W-1:0] head_count;
  logic [NUM_VC-1:0][FLIT_SLOTS-1:0][SLOT_BITS-1:0] head_slots;
  logic [NUM_VC-1:0][FLIT_SLOTS-1:0] head_last;
  logic [NUM_VC-1:0] next_eligible;
  logic [NUM_VC-1:0] next_open;
  logic [NUM_VC-1:0] lane_busy;
  logic [NUM_VC-1:0] lane_msg_empty;
  logic [NUM_VC-1:0] lane_msg_long;

  for (genvar c = 0; c < NUM_VC; c++) begin : g_lane
    assign present[c]   = grant_valid_q && (grant_q == vc_idx_t'(c));
    assign lane_take[c] = take && present[c];

    cll_tx_pack_lane #(
        .BUFFERS(BUFFERS)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .flush_i        (flush),
        .tvalid_i       (s_axis_tvalid_i[c]),
        .tready_o       (s_axis_tready_o[c]),
        .tdata_i        (s_axis_tdata_i[c]),
        .tkeep_i        (s_axis_tkeep_i[c]),
        .tlast_i        (s_axis_tlast_i[c]),
        .credit_avail_i (credit_avail_i[c]),
        .credit_take_o  (credit_take_o[c]),
        .present_i      (present[c]),
        .take_i         (lane_take[c]),
        .head_count_o   (head_count[c]),
        .head_slots_o   (head_slots[c]),
        .head_last_o    (head_last[c]),
        .next_eligible_o(next_eligible[c]),
        .next_open_o    (next_open[c]),
        .busy_o         (lane_busy[c]),
        .msg_empty_o    (lane_msg_empty[c]),
        .msg_long_o     (lane_msg_long[c]),
        .stall_credit_o (events_o.stall_credit[c])
    );
  end

  // Round robin over the next flit of every channel
  logic [NUM_VC-1:0] request;
  vc_idx_t winner;

  assign request = (next_eligible != '0) ? next_eligible : next_open;

  always_comb begin
    int unsigned index;
    winner = last_grant_q;
    for (int i = NUM_VC; i >= 1; i--) begin
      index = int'(last_grant_q) + i;
      if (index >= NUM_VC) index = index - NUM_VC;
      if (request[index]) winner = vc_idx_t'(index);
    end
  end

  assign flit_valid_o = grant_valid_q && !flush;
  assign take = flit_valid_o && flit_ready_i;

  always_comb begin
    grant_valid_d = grant_valid_q;
    grant_d = grant_q;
    last_grant_d = last_grant_q;
    if (!grant_valid_q || take) begin
      grant_valid_d = (request != '0);
      if (request != '0) begin
        grant_d = winner;
        last_grant_d = winner;
      end
    end
    if (flush) begin
      grant_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_q <= '0;
      last_grant_q <= vc_idx_t'(NUM_VC - 1);
    end else begin
      grant_valid_q <= grant_valid_d;
      grant_q <= grant_d;
      last_grant_q <= last_grant_d;
    end
  end

  // Presented flit, unused slots zero
  logic [SLOT_CNT_W-1:0] flit_count;
  logic [FLIT_SLOTS-1:0] slot_used;

  assign flit_count = head_count[grant_q];

  always_comb begin
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      slot_used[k] = (SLOT_CNT_W'(k) < flit_count);
      flit_o.payload[k*SLOT_BITS+:SLOT_BITS] = slot_used[k] ? head_slots[grant_q][k] : '0;
    end
  end

  assign flit_o.slot_count = flit_count;
  assign flit_o.slot_vc = 3'(grant_q);
  assign flit_o.slot_last = head_last[grant_q] & slot_used;

  // Events
  assign events_o.msg_empty = |lane_msg_empty;
  assign events_o.msg_long = |lane_msg_long;
  assign events_o.msg_dropped_fresh = flush && (lane_busy != '0);

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_VC-1:0] tready_while_valid;

  assign tready_while_valid = s_axis_tready_o & s_axis_tvalid_i;

  `CLL_ASSERT(
      flit_count_range_a,
      flit_valid_o |-> flit_o.slot_count != '0 && flit_o.slot_count <= SLOT_CNT_W'(FLIT_SLOTS),
      clk_i, rst_ni)
  `CLL_ASSERT(
      flit_held_a,
      flit_valid_o && !flit_ready_i |=> link_ctrl_i.partner_fresh || (flit_valid_o && $stable
      (flit_o.slot_vc)), clk_i, rst_ni)
  `CLL_ASSERT(
      flit_grows_a,
      flit_valid_o && !flit_ready_i |=> link_ctrl_i.partner_fresh || flit_o.slot_count >= $past
      (flit_o.slot_count), clk_i, rst_ni)
  `CLL_ASSERT(present_onehot_a, $onehot0(present), clk_i, rst_ni)
  `CLL_ASSERT(winner_requests_a, request != '0 |-> request[winner], clk_i, rst_ni)
  `CLL_ASSERT(nothing_taken_on_flush_a, flush |-> tready_while_valid == '0 && !take, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(flit_valid_known_a, flit_valid_o, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(tready_known_a, s_axis_tready_o, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(flit_known_a, flit_valid_o ? flit_o : '0, clk_i, rst_ni)
`endif

endmodule
