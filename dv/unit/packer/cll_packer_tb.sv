// Packer and credit manager joined for the unit testbench, with flat ports

module cll_packer_tb
  import cll_pkg::*;
#(
    parameter int unsigned RX_VC_SLOTS = DEF_RX_VC_SLOTS,
    parameter int unsigned BUFFERS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic partner_fresh_i,

    input  logic [NUM_VC-1:0]                  s_axis_tvalid_i,
    output logic [NUM_VC-1:0]                  s_axis_tready_o,
    input  logic [NUM_VC-1:0][AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [NUM_VC-1:0][AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic [NUM_VC-1:0]                  s_axis_tlast_i,

    output logic [NUM_VC-1:0][SLOT_ACC_W-1:0] credit_avail_o,
    output logic [NUM_VC-1:0][           2:0] credit_take_o,

    output logic                    flit_valid_o,
    input  logic                    flit_ready_i,
    output logic [PAYLOAD_BITS-1:0] flit_payload_o,
    output logic [  SLOT_CNT_W-1:0] flit_count_o,
    output logic [             2:0] flit_vc_o,
    output logic [  FLIT_SLOTS-1:0] flit_last_o,

    input logic                                fb_valid_i,
    input logic [         2:0]                 fb_vc_i,
    input logic [CREDIT_W-1:0]                 fb_credit_i,
    input logic [  NUM_VC-1:0][           2:0] rx_freed_i,
    input logic [  NUM_VC-1:0][SLOT_ACC_W-1:0] rx_used_i,

    output logic [         2:0] credit_field_vc_o,
    output logic [CREDIT_W-1:0] credit_field_credit_o,
    input  logic                credit_field_take_i,

    output logic              msg_empty_o,
    output logic              msg_long_o,
    output logic              msg_dropped_o,
    output logic [NUM_VC-1:0] stall_credit_o
);

  cll_link_ctrl_t link_ctrl;
  cll_feedback_t fb;
  cll_tx_flit_t flit;
  cll_credit_field_t credit_field;
  cll_pk_events_t events;
  logic [NUM_VC-1:0][SLOT_ACC_W-1:0] credit_avail;
  logic [NUM_VC-1:0][2:0] credit_take;

  always_comb begin
    link_ctrl = '0;
    link_ctrl.active = 1'b1;
    link_ctrl.partner_fresh = partner_fresh_i;
    fb = '0;
    fb.credit_vc = fb_vc_i;
    fb.credit = fb_credit_i;
  end

  cll_tx_packer #(
      .BUFFERS(BUFFERS)
  ) u_tx_packer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_ctrl_i    (link_ctrl),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .credit_avail_i (credit_avail),
      .credit_take_o  (credit_take),
      .flit_valid_o   (flit_valid_o),
      .flit_o         (flit),
      .flit_ready_i   (flit_ready_i),
      .events_o       (events)
  );

  cll_credit_mgr #(
      .RX_VC_SLOTS(RX_VC_SLOTS)
  ) u_credit_mgr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .link_ctrl_i        (link_ctrl),
      .credit_take_i      (credit_take),
      .credit_avail_o     (credit_avail),
      .fb_valid_i         (fb_valid_i),
      .fb_i               (fb),
      .rx_freed_i         (rx_freed_i),
      .rx_used_i          (rx_used_i),
      .credit_field_o     (credit_field),
      .credit_field_take_i(credit_field_take_i)
  );

  assign credit_avail_o = credit_avail;
  assign credit_take_o = credit_take;
  assign flit_payload_o = flit.payload;
  assign flit_count_o = flit.slot_count;
  assign flit_vc_o = flit.slot_vc;
  assign flit_last_o = flit.slot_last;
  assign credit_field_vc_o = credit_field.vc;
  assign credit_field_credit_o = credit_field.credit;
  assign msg_empty_o = events.msg_empty;
  assign msg_long_o = events.msg_long;
  assign msg_dropped_o = events.msg_dropped_fresh;
  assign stall_credit_o = events.stall_credit;

endmodule
