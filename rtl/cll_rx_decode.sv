// Receive decode section. The raw CRC checker and the FEC decoder take every
// beat as it arrives, and cll_rx_decode_core holds the beats and flit records,
// decides each flit and sends its error pattern through a second, unseeded CRC
// checker. The three checkers stay outside the core so that layout can take each
// unit alone.

`include "cll_assert.svh"

module cll_rx_decode
  import cll_pkg::*;
  import cll_gf_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            flush_i,
    input  logic            beat_valid_i,
    input  cll_beat_t       beat_i,
    input  logic            beat_train_seen_i,
    input  logic            beat_train_all_i,
    output logic            out_valid_o,
    output cll_rx_beat_t    out_o,
    output logic            out_train_all_o,
    output cll_dec_events_t events_o
);

  // Decoder tag of record index and CRC target, sized like the core's record
  // queue, which checks it
  localparam int unsigned HOLD_CYCLES = FEC_FIX_LATENCY + 2 * BEATS_PER_FLIT;
  localparam int unsigned REC_BOUND = (HOLD_CYCLES + BEATS_PER_FLIT - 2) / BEATS_PER_FLIT;
  localparam int unsigned TAG_W = $clog2(REC_BOUND + 1) + CRC_W;

  // Raw CRC and FEC decoder
  logic crc_raw_done;
  logic [CRC_W-1:0] crc_raw_residue;
  logic syn_valid;
  logic syn_clean;
  logic [TAG_W-1:0] tag;
  logic fix_valid;
  logic [TAG_W-1:0] fix_tag;
  cll_fec_flit_fix_t fix;
  logic fix_uncorrectable;
  logic [3:0] fix_symbols;

  cll_crc64_chk #(
      .SEEDED(1'b1)
  ) u_crc_raw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .done_o      (crc_raw_done),
      .residue_o   (crc_raw_residue)
  );

  cll_fec_dec #(
      .TAG_W(TAG_W)
  ) u_fec_dec (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .beat_valid_i       (beat_valid_i),
      .beat_i             (beat_i),
      .syn_valid_o        (syn_valid),
      .syn_clean_o        (syn_clean),
      .tag_i              (tag),
      .fix_valid_o        (fix_valid),
      .fix_tag_o          (fix_tag),
      .fix_o              (fix),
      .fix_uncorrectable_o(fix_uncorrectable),
      .fix_symbols_o      (fix_symbols)
  );

  `CLL_ASSERT(syndromes_with_crc_a, syn_valid == crc_raw_done, clk_i, rst_ni)

  // Correction check
  logic pass_valid;
  cll_beat_t pass_beat;
  logic fix_crc_done;
  logic [CRC_W-1:0] fix_crc_residue;

  cll_crc64_chk #(
      .SEEDED(1'b0)
  ) u_crc_fix (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .beat_valid_i(pass_valid),
      .beat_i      (pass_beat),
      .done_o      (fix_crc_done),
      .residue_o   (fix_crc_residue)
  );

  // Buffers, records and output
  cll_rx_decode_core #(
      .TAG_W(TAG_W)
  ) u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .beat_valid_i       (beat_valid_i),
      .beat_i             (beat_i),
      .beat_train_seen_i  (beat_train_seen_i),
      .beat_train_all_i   (beat_train_all_i),
      .out_valid_o        (out_valid_o),
      .out_o              (out_o),
      .out_train_all_o    (out_train_all_o),
      .events_o           (events_o),
      .crc_raw_residue_i  (crc_raw_residue),
      .syn_valid_i        (syn_valid),
      .syn_clean_i        (syn_clean),
      .tag_o              (tag),
      .fix_valid_i        (fix_valid),
      .fix_tag_i          (fix_tag),
      .fix_i              (fix),
      .fix_uncorrectable_i(fix_uncorrectable),
      .fix_symbols_i      (fix_symbols),
      .pass_valid_o       (pass_valid),
      .pass_beat_o        (pass_beat),
      .fix_crc_done_i     (fix_crc_done),
      .fix_crc_residue_i  (fix_crc_residue)
  );

endmodule
