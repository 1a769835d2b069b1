// Flit grant of the transmit packer. Once per flit taken we pick the next
// channel round robin, among lanes with a full or closing flit when there is
// one and among lanes with any open flit otherwise. The grant is registered and
// the granted lane's head buffer is presented as the flit, with slots past its
// count forced to zero, until the sequencer takes it or a flush drops it.

`include "cll_assert.svh"

module cll_tx_pack_grant
  import cll_pkg::*;
(
    input logic clk_i,
    // Assertions also sample rst_ni synchronously in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic flush_i,

    input logic [NUM_VC-1:0][SLOT_CNT_W-1:0]                head_count_i,
    input logic [NUM_VC-1:0][FLIT_SLOTS-1:0][SLOT_BITS-1:0] head_slots_i,
    input logic [NUM_VC-1:0][FLIT_SLOTS-1:0]                head_last_i,
    input logic [NUM_VC-1:0]                                next_eligible_i,
    input logic [NUM_VC-1:0]                                next_open_i,
    input logic [NUM_VC-1:0]                                busy_i,
    input logic [NUM_VC-1:0]                                msg_empty_i,
    input logic [NUM_VC-1:0]                                msg_long_i,

    output logic [NUM_VC-1:0] present_o,
    output logic [NUM_VC-1:0] take_o,

    output logic         flit_valid_o,
    output cll_tx_flit_t flit_o,
    input  logic         flit_ready_i,

    output logic msg_empty_o,
    output logic msg_long_o,
    output logic msg_dropped_fresh_o
);

  typedef logic [VC_IDX_W-1:0] vc_idx_t;

  // Grant state
  logic grant_valid_q;
  logic grant_valid_d;
  vc_idx_t grant_q;
  vc_idx_t grant_d;
  vc_idx_t last_grant_q;
  vc_idx_t last_grant_d;
  logic take;

  for (genvar c = 0; c < NUM_VC; c++) begin : g_present
    assign present_o[c] = grant_valid_q && (grant_q == vc_idx_t'(c));
    assign take_o[c] = take && present_o[c];
  end

  // Round robin over the next flit of every channel
  logic [NUM_VC-1:0] request;
  vc_idx_t winner;

  assign request = (next_eligible_i != '0) ? next_eligible_i : next_open_i;

  always_comb begin
    int unsigned index;
    winner = last_grant_q;
    for (int i = NUM_VC; i >= 1; i--) begin
      index = int'(last_grant_q) + i;
      if (index >= NUM_VC) index = index - NUM_VC;
      if (request[index]) winner = vc_idx_t'(index);
    end
  end

  assign flit_valid_o = grant_valid_q && !flush_i;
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
    if (flush_i) begin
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

  assign flit_count = head_count_i[grant_q];

  always_comb begin
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      slot_used[k] = (SLOT_CNT_W'(k) < flit_count);
      flit_o.payload[k*SLOT_BITS+:SLOT_BITS] = slot_used[k] ? head_slots_i[grant_q][k] : '0;
    end
  end

  assign flit_o.slot_count = flit_count;
  assign flit_o.slot_vc = 3'(grant_q);
  assign flit_o.slot_last = head_last_i[grant_q] & slot_used;

  // Events
  assign msg_empty_o = |msg_empty_i;
  assign msg_long_o = |msg_long_i;
  assign msg_dropped_fresh_o = flush_i && (busy_i != '0);

  // Assertions
  `CLL_ASSERT(
      flit_count_range_a,
      flit_valid_o |-> flit_o.slot_count != '0 && flit_o.slot_count <= SLOT_CNT_W'(FLIT_SLOTS),
      clk_i, rst_ni)
  `CLL_ASSERT(flit_held_a, flit_valid_o && !flit_ready_i |=> flush_i || (flit_valid_o && $stable
                           (flit_o.slot_vc)), clk_i, rst_ni)
  `CLL_ASSERT(flit_grows_a, flit_valid_o && !flit_ready_i |=> flush_i || flit_o.slot_count >= $past
                            (flit_o.slot_count), clk_i, rst_ni)
  `CLL_ASSERT(present_onehot_a, $onehot0(present_o), clk_i, rst_ni)
  `CLL_ASSERT(winner_requests_a, request != '0 |-> request[winner], clk_i, rst_ni)
  `CLL_ASSERT(flit_not_taken_on_flush_a, flush_i |-> !take, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(flit_valid_known_a, flit_valid_o, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(flit_known_a, flit_valid_o ? flit_o : '0, clk_i, rst_ni)

endmodule
