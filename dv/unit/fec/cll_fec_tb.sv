// FEC and CRC bench top: transmit pair and receive decode section, ports flattened for C++

module cll_fec_tb
  import cll_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Transmit in
    input logic                 tx_valid_i,
    input logic                 tx_first_i,
    input logic                 tx_last_i,
    input logic [BEAT_BITS-1:0] tx_data_i,

    // After the CRC generator
    output logic                 crc_valid_o,
    output logic                 crc_first_o,
    output logic                 crc_last_o,
    output logic [BEAT_BITS-1:0] crc_data_o,

    // After the FEC encoder
    output logic                 tx_valid_o,
    output logic                 tx_first_o,
    output logic                 tx_last_o,
    output logic [BEAT_BITS-1:0] tx_data_o,

    // Receive in
    input logic                 rx_valid_i,
    input logic                 rx_first_i,
    input logic                 rx_last_i,
    input logic                 rx_train_seen_i,
    input logic                 rx_train_all_i,
    input logic [BEAT_BITS-1:0] rx_data_i,

    // Decode section out
    output logic                 rx_valid_o,
    output logic                 rx_first_o,
    output logic                 rx_last_o,
    output logic [ LCW_BITS-1:0] rx_lcw_o,
    output logic                 rx_good_o,
    output logic                 rx_crc_fail_o,
    output logic                 rx_uncorrectable_o,
    output logic                 rx_corrected_o,
    output logic                 rx_train_seen_o,
    output logic                 rx_train_all_o,
    output logic [          7:0] rx_corrected_symbols_o,
    output logic [BEAT_BITS-1:0] rx_data_o,

    // Decode events
    output logic       ev_flit_o,
    output logic       ev_crc_fail_o,
    output logic       ev_uncorrectable_o,
    output logic [7:0] ev_corrected_symbols_o
);

  cll_beat_t tx_beat;
  cll_beat_t crc_beat;
  cll_beat_t fec_beat;
  logic crc_valid;
  logic fec_valid;
  cll_beat_t rx_beat;
  cll_rx_beat_t dec_beat;
  logic dec_valid;
  cll_dec_events_t dec_events;

  // Transmit pair
  assign tx_beat.first = tx_first_i;
  assign tx_beat.last  = tx_last_i;
  assign tx_beat.data  = tx_data_i;

  cll_crc64_gen u_crc64_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .beat_valid_i(tx_valid_i),
      .beat_i      (tx_beat),
      .beat_valid_o(crc_valid),
      .beat_o      (crc_beat)
  );

  cll_fec_enc u_fec_enc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .beat_valid_i(crc_valid),
      .beat_i      (crc_beat),
      .beat_valid_o(fec_valid),
      .beat_o      (fec_beat)
  );

  assign crc_valid_o = crc_valid;
  assign crc_first_o = crc_beat.first;
  assign crc_last_o = crc_beat.last;
  assign crc_data_o = crc_beat.data;
  assign tx_valid_o = fec_valid;
  assign tx_first_o = fec_beat.first;
  assign tx_last_o = fec_beat.last;
  assign tx_data_o = fec_beat.data;

  // Receive decode section
  assign rx_beat.first = rx_first_i;
  assign rx_beat.last = rx_last_i;
  assign rx_beat.data = rx_data_i;

  cll_rx_decode u_rx_decode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .beat_valid_i     (rx_valid_i),
      .beat_i           (rx_beat),
      .beat_train_seen_i(rx_train_seen_i),
      .beat_train_all_i (rx_train_all_i),
      .out_valid_o      (dec_valid),
      .out_o            (dec_beat),
      .out_train_all_o  (rx_train_all_o),
      .events_o         (dec_events)
  );

  assign rx_valid_o = dec_valid;
  assign rx_first_o = dec_beat.first;
  assign rx_last_o = dec_beat.last;
  assign rx_lcw_o = dec_beat.lcw;
  assign rx_good_o = dec_beat.status.good;
  assign rx_crc_fail_o = dec_beat.status.crc_fail;
  assign rx_uncorrectable_o = dec_beat.status.uncorrectable;
  assign rx_corrected_o = dec_beat.status.corrected;
  assign rx_train_seen_o = dec_beat.status.train_seen;
  assign rx_corrected_symbols_o = dec_beat.status.corrected_symbols;
  assign rx_data_o = dec_beat.data;

  assign ev_flit_o = dec_events.flit;
  assign ev_crc_fail_o = dec_events.crc_fail;
  assign ev_uncorrectable_o = dec_events.uncorrectable;
  assign ev_corrected_symbols_o = dec_events.corrected_symbols;

endmodule
