// Transmit packer. Every channel has its own packing lane that fills that
// channel's flit buffers, so the lanes together take up to one word per
// channel each cycle. The grant unit picks one lane's flit at a time, round
// robin with full or closing flits first, and presents it to the sequencer.
// The granted flit keeps growing until the sequencer takes it.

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

  logic flush;

  assign flush = link_ctrl_i.partner_fresh;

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

  // Flit grant
  cll_tx_pack_grant u_grant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush),
      .head_count_i       (head_count),
      .head_slots_i       (head_slots),
      .head_last_i        (head_last),
      .next_eligible_i    (next_eligible),
      .next_open_i        (next_open),
      .busy_i             (lane_busy),
      .msg_empty_i        (lane_msg_empty),
      .msg_long_i         (lane_msg_long),
      .present_o          (present),
      .take_o             (lane_take),
      .flit_valid_o       (flit_valid_o),
      .flit_o             (flit_o),
      .flit_ready_i       (flit_ready_i),
      .msg_empty_o        (events_o.msg_empty),
      .msg_long_o         (events_o.msg_long),
      .msg_dropped_fresh_o(events_o.msg_dropped_fresh)
  );

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_VC-1:0] tready_while_valid;

  assign tready_while_valid = s_axis_tready_o & s_axis_tvalid_i;

  `CLL_ASSERT(nothing_taken_on_flush_a, flush |-> tready_while_valid == '0, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(tready_known_a, s_axis_tready_o, clk_i, rst_ni)
`endif

endmodule
