// Register block with flat event and status ports for the C++ testbench

module tb_cll_regs
  import cll_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // Counter index k raises the event that the register map lists for counter k
    input logic [35:0] event_i,
    input logic [7:0] amount_i,
    input logic [NUM_VC-1:0] channels_i,

    input logic [2:0] state_i,
    input logic [WIDTH_LOG_W-1:0] width_log2_i,
    input logic [MAX_LANES-1:0] lane_locked_i,
    input logic lanes_reversed_i,
    input logic [SEQ_W-1:0] tx_next_seq_i,
    input logic [SEQ_W-1:0] tx_acked_i,
    input logic [SEQ_W-1:0] rx_expected_i,

    output logic link_enable_o,
    output logic retrain_req_o,
    output logic [MAX_LANES-1:0] lane_disable_o,
    output logic [15:0] replay_timeout_o,
    output logic [7:0] replay_limit_o,
    output logic [15:0] renak_interval_o,
    output logic [19:0] train_timeout_o,
    output logic [3:0] retrain_bad_flits_o
);

  cll_cfg_t cfg;
  cll_status_t status;
  cll_pk_events_t pk_events;
  cll_tx_events_t tx_events;
  cll_dec_events_t dec_events;
  cll_ro_events_t ro_events;
  cll_up_events_t up_events;
  cll_lt_events_t lt_events;

  always_comb begin
    tx_events = '0;
    tx_events.data_flit = event_i[0];
    tx_events.idle_flit = event_i[1];
    tx_events.replay_flit = event_i[2];
    tx_events.slots = event_i[3] ? amount_i[SLOT_CNT_W-1:0] : '0;
    tx_events.nak_rx = event_i[4];
    tx_events.gbn_rx = event_i[5];
    tx_events.replay_timeout = event_i[6];
    tx_events.proto_error = event_i[7];
    tx_events.replay_limit = event_i[8];
    tx_events.fresh_discard = event_i[9];
    tx_events.fresh_discard_count = event_i[9] ? amount_i : '0;

    pk_events = '0;
    pk_events.stall_credit = event_i[10] ? channels_i : '0;
    pk_events.msg_empty = event_i[11];
    pk_events.msg_long = event_i[12];
    pk_events.msg_dropped_fresh = event_i[13];

    dec_events = '0;
    dec_events.flit = event_i[14];
    dec_events.crc_fail = event_i[15];
    dec_events.uncorrectable = event_i[16];
    dec_events.corrected_symbols = event_i[17] ? amount_i : '0;

    ro_events = '0;
    ro_events.good_flit = event_i[18];
    ro_events.data_flit = event_i[19];
    ro_events.idle_flit = event_i[20];
    ro_events.duplicate = event_i[21];
    ro_events.overflow_gbn = event_i[22];
    ro_events.nak_sent = event_i[23];
    ro_events.renak = event_i[24];
    ro_events.proto_error = event_i[25];
    ro_events.fresh_discard = event_i[26];

    up_events = '0;
    up_events.buf_overflow = event_i[27] ? channels_i : '0;
    up_events.msg_truncated = event_i[28] ? channels_i : '0;
    up_events.msg_out = event_i[29] ? channels_i : '0;

    lt_events = '0;
    lt_events.retrain = event_i[30];
    lt_events.degrade = event_i[31];
    lt_events.link_down = event_i[32];
    lt_events.train_fail = event_i[33];
    lt_events.lock_loss = event_i[34];
    lt_events.partner_fresh = event_i[35];

    status = '0;
    status.state = cll_lt_state_e'(state_i);
    status.width_log2 = width_log2_i;
    status.rx_lane_locked = lane_locked_i;
    status.lanes_reversed = lanes_reversed_i;
    status.tx_next_seq = tx_next_seq_i;
    status.tx_acked = tx_acked_i;
    status.rx_expected = rx_expected_i;
  end

  cll_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pprot_i     (3'b000),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .cfg_o       (cfg),
      .status_i    (status),
      .pk_events_i (pk_events),
      .tx_events_i (tx_events),
      .dec_events_i(dec_events),
      .ro_events_i (ro_events),
      .up_events_i (up_events),
      .lt_events_i (lt_events)
  );

  assign link_enable_o = cfg.link_enable;
  assign retrain_req_o = cfg.retrain_req;
  assign lane_disable_o = cfg.lane_disable;
  assign replay_timeout_o = cfg.replay_timeout;
  assign replay_limit_o = cfg.replay_limit;
  assign renak_interval_o = cfg.renak_interval;
  assign train_timeout_o = cfg.train_timeout;
  assign retrain_bad_flits_o = cfg.retrain_bad_flits;

endmodule
