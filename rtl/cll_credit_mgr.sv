// Credit manager. On transmit we keep, per channel, the slots packed and the
// limit from the partner's last credit field, both modulo 1024, and offer
// their difference to the packer. On receive we count the slots freed at the
// master ports and advertise RX_VC_SLOTS plus that count in units of four,
// one channel per outgoing flit in rotation.

`include "cll_assert.svh"

module cll_credit_mgr
  import cll_pkg::*;
#(
    parameter int unsigned RX_VC_SLOTS = DEF_RX_VC_SLOTS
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

    input  logic [NUM_VC-1:0][           2:0] credit_take_i,
    output logic [NUM_VC-1:0][SLOT_ACC_W-1:0] credit_avail_o,

    input logic fb_valid_i,
    // Ack and NAK fields belong to the sequencer
    // verilator lint_off UNUSEDSIGNAL
    input cll_feedback_t fb_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic [NUM_VC-1:0][           2:0] rx_freed_i,
    input logic [NUM_VC-1:0][SLOT_ACC_W-1:0] rx_used_i,

    output cll_credit_field_t credit_field_o,
    input  logic              credit_field_take_i
);

  typedef logic [SLOT_ACC_W-1:0] slot_acc_t;
  typedef logic [VC_IDX_W-1:0] vc_idx_t;

  localparam slot_acc_t AVAIL_MAX = slot_acc_t'(1 << (SLOT_ACC_W - 1));
  localparam int unsigned UNIT_W = $clog2(CREDIT_UNIT);

  logic fresh;

  assign fresh = link_ctrl_i.partner_fresh;

  // Transmit accounting
  slot_acc_t [NUM_VC-1:0] sent_q;
  slot_acc_t [NUM_VC-1:0] sent_d;
  slot_acc_t [NUM_VC-1:0] limit_q;
  slot_acc_t [NUM_VC-1:0] limit_d;
  logic [NUM_VC-1:0] limit_valid_q;
  logic [NUM_VC-1:0] limit_valid_d;

  always_comb begin
    for (int c = 0; c < NUM_VC; c++) begin
      sent_d[c] = sent_q[c] + slot_acc_t'(credit_take_i[c]);
      limit_d[c] = limit_q[c];
      limit_valid_d[c] = limit_valid_q[c];
      if (fb_valid_i && 32'(fb_i.credit_vc) == c) begin
        limit_d[c] = {fb_i.credit, UNIT_W'(0)};
        limit_valid_d[c] = 1'b1;
      end
      // The partner restarted: nothing is packed any more, and its first
      // credit field has to arrive before anything else is
      if (fresh) begin
        sent_d[c] = '0;
        limit_valid_d[c] = 1'b0;
      end
      credit_avail_o[c] = limit_valid_q[c] ? limit_q[c] - sent_q[c] : '0;
    end
  end

  // Receive accounting, held as RX_VC_SLOTS plus the slots freed
  slot_acc_t [NUM_VC-1:0] advertised_q;
  slot_acc_t [NUM_VC-1:0] advertised_d;

  always_comb begin
    for (int c = 0; c < NUM_VC; c++) begin
      advertised_d[c] = advertised_q[c] + slot_acc_t'(rx_freed_i[c]);
      // Rebase to the space really free; rx_used_i still counts the slots
      // leaving in this cycle
      if (fresh) begin
        advertised_d[c] = slot_acc_t'(RX_VC_SLOTS) - rx_used_i[c] + slot_acc_t'(rx_freed_i[c]);
      end
    end
  end

  // Credit field rotation
  vc_idx_t rotation_q;
  vc_idx_t rotation_d;

  always_comb begin
    rotation_d = rotation_q;
    if (credit_field_take_i) begin
      rotation_d = (rotation_q == vc_idx_t'(NUM_VC - 1)) ? '0 : rotation_q + 1'b1;
    end
  end

  assign credit_field_o.vc = 3'(rotation_q);
  assign credit_field_o.credit = advertised_q[rotation_q][SLOT_ACC_W-1:UNIT_W];

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      limit_q <= '0;
      limit_valid_q <= '0;
      advertised_q <= {NUM_VC{slot_acc_t'(RX_VC_SLOTS)}};
      rotation_q <= '0;
    end else begin
      sent_q <= sent_d;
      limit_q <= limit_d;
      limit_valid_q <= limit_valid_d;
      advertised_q <= advertised_d;
      rotation_q <= rotation_d;
    end
  end

  // Assertions
  `CLL_ASSERT_INIT(rx_slots_range_a,
                   RX_VC_SLOTS >= 32 && RX_VC_SLOTS <= 512 && RX_VC_SLOTS % CREDIT_UNIT == 0)

  for (genvar c = 0; c < NUM_VC; c++) begin : g_check
    `CLL_ASSERT(avail_range_a, credit_avail_o[c] <= AVAIL_MAX, clk_i, rst_ni)
    `CLL_ASSERT(take_within_avail_a, slot_acc_t'(credit_take_i[c]) <= credit_avail_o[c], clk_i,
                rst_ni)
    `CLL_ASSERT(no_take_on_fresh_a, fresh |-> credit_take_i[c] == '0, clk_i, rst_ni)
    `CLL_ASSERT(freed_range_a, rx_freed_i[c] <= 3'(AXIS_SLOTS), clk_i, rst_ni)
    `CLL_ASSERT(used_range_a, rx_used_i[c] <= slot_acc_t'(RX_VC_SLOTS), clk_i, rst_ni)
    `CLL_ASSERT(freed_within_used_a, slot_acc_t'(rx_freed_i[c]) <= rx_used_i[c], clk_i, rst_ni)
  end

  `CLL_ASSERT(rotation_range_a, 32'(rotation_q) < NUM_VC, clk_i, rst_ni)

endmodule
