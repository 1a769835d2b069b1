// Receive unpacker. Released flit beats are registered once, their payload slots
// are rotated onto the banks of the flit's channel, and each channel rebuilds
// message words on its own master port. After a partner fresh restart every
// channel closes the message it was receiving, at the next flit boundary.

`include "cll_assert.svh"

module cll_rx_unpacker
  import cll_pkg::*;
#(
    parameter int unsigned RX_VC_SLOTS = DEF_RX_VC_SLOTS
) (
    input logic clk_i,
    // The assertions sample rst_ni in their disable condition, no logic does
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input cll_link_ctrl_t link_ctrl_i,

    // Released flit beats
    input logic         in_valid_i,
    input cll_rx_beat_t in_i,

    // Message ports
    output logic [NUM_VC-1:0]                  m_axis_tvalid_o,
    input  logic [NUM_VC-1:0]                  m_axis_tready_i,
    output logic [NUM_VC-1:0][AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic [NUM_VC-1:0][AXIS_KEEP_W-1:0] m_axis_tkeep_o,
    output logic [NUM_VC-1:0]                  m_axis_tlast_o,

    // Receive accounting for the credit manager
    output logic [NUM_VC-1:0][           2:0] freed_o,
    output logic [NUM_VC-1:0][SLOT_ACC_W-1:0] used_o,

    output cll_up_events_t events_o
);

  localparam int unsigned BANKS = BEAT_SLOTS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned COUNT_W = BANK_W + 1;
  localparam int unsigned FLIT_POSITIONS = FLIT_BYTES / SLOT_BYTES;
  localparam int unsigned POSITION_W = $clog2(FLIT_POSITIONS) + 1;

  // Only partner_fresh matters here, and status and the trailer bytes are
  // already consumed upstream, because only good in-order data flits arrive.
  /* verilator lint_off UNUSEDSIGNAL */
  cll_link_ctrl_t unused_link_ctrl;
  cll_rx_beat_t   unused_beat;
  assign unused_link_ctrl = link_ctrl_i;
  assign unused_beat = in_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat position within the flit
  logic [BEAT_IDX_W-1:0] beat_index;

  if (BEATS_PER_FLIT > 1) begin : g_beat_count
    logic [BEAT_IDX_W-1:0] beat_index_q;

    assign beat_index = in_i.first ? '0 : beat_index_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_index_q <= '0;
      end else if (in_valid_i) begin
        beat_index_q <= beat_index + BEAT_IDX_W'(1);
      end
    end
  end else begin : g_single_beat
    assign beat_index = '0;
  end

  // Slot extraction
  logic [POSITION_W-1:0] first_position;
  logic [POSITION_W-1:0] flit_slots;
  logic [COUNT_W-1:0] beat_count;
  logic [FLIT_POSITIONS-1:0] position_last;
  logic [BANKS-1:0] beat_end;
  logic beat_accept;

  always_comb begin
    first_position = POSITION_W'(beat_index) * POSITION_W'(BANKS);
    flit_slots = POSITION_W'(in_i.lcw.slot_count);
    if (flit_slots > POSITION_W'(FLIT_SLOTS)) begin
      flit_slots = POSITION_W'(FLIT_SLOTS);
    end
    beat_count = '0;
    if (flit_slots > first_position) begin
      beat_count = (flit_slots - first_position > POSITION_W'(BANKS)) ? COUNT_W'(BANKS) :
          COUNT_W'(flit_slots - first_position);
    end
    position_last = FLIT_POSITIONS'(in_i.lcw.slot_last);
    beat_end = position_last[first_position[POSITION_W-2:0]+:BANKS];
  end

  assign beat_accept = in_valid_i && (32'(in_i.lcw.slot_vc) < NUM_VC);

  // Extraction register
  logic extract_valid_q;
  logic [VC_IDX_W-1:0] extract_vc_q;
  logic [COUNT_W-1:0] extract_count_q;
  logic [BANKS-1:0] extract_end_q;
  logic extract_first_q;
  logic extract_last_q;
  logic [BANKS-1:0][SLOT_BITS-1:0] extract_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extract_valid_q <= 1'b0;
      extract_vc_q    <= '0;
      extract_count_q <= '0;
      extract_end_q   <= '0;
      extract_first_q <= 1'b0;
      extract_last_q  <= 1'b0;
    end else begin
      extract_valid_q <= beat_accept;
      if (beat_accept) begin
        extract_vc_q    <= VC_IDX_W'(in_i.lcw.slot_vc);
        extract_count_q <= beat_count;
        extract_end_q   <= beat_end;
        extract_first_q <= in_i.first;
        extract_last_q  <= in_i.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      extract_slot_q <= in_i.data;
    end
  end

  // Fresh restart of the partner
  logic fresh_q;
  logic truncate_pending_q;
  logic mid_flit_q;
  logic flit_boundary;
  logic truncate;

  // The pulse is delayed two cycles so that a beat released in the pulse cycle
  // still lands before the cut, and the cut waits for the end of a flit.
  assign flit_boundary = extract_valid_q ? extract_first_q : !mid_flit_q;
  assign truncate = truncate_pending_q && flit_boundary;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q            <= 1'b0;
      truncate_pending_q <= 1'b0;
      mid_flit_q         <= 1'b0;
    end else begin
      fresh_q <= link_ctrl_i.partner_fresh;
      if (fresh_q) begin
        truncate_pending_q <= 1'b1;
      end else if (truncate) begin
        truncate_pending_q <= 1'b0;
      end
      if (extract_valid_q) begin
        mid_flit_q <= !extract_last_q;
      end
    end
  end

  // Rotation onto the banks of the written channel
  logic [NUM_VC-1:0][BANK_W-1:0] write_bank;
  logic [BANKS-1:0][SLOT_BITS-1:0] bank_slot;

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      bank_slot[j] = extract_slot_q[BANK_W'(j)-write_bank[extract_vc_q]];
    end
  end

  // Channels
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    cll_rx_unpack_vc #(
        .RX_VC_SLOTS(RX_VC_SLOTS),
        .BANKS      (BANKS)
    ) u_vc (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .wr_valid_i     (extract_valid_q && (32'(extract_vc_q) == vc)),
        .wr_count_i     (extract_count_q),
        .wr_end_i       (extract_end_q),
        .wr_slot_i      (extract_slot_q[AXIS_SLOTS-1:0]),
        .wr_bank_slot_i (bank_slot),
        .write_bank_o   (write_bank[vc]),
        .truncate_i     (truncate),
        .m_axis_tvalid_o(m_axis_tvalid_o[vc]),
        .m_axis_tready_i(m_axis_tready_i[vc]),
        .m_axis_tdata_o (m_axis_tdata_o[vc]),
        .m_axis_tkeep_o (m_axis_tkeep_o[vc]),
        .m_axis_tlast_o (m_axis_tlast_o[vc]),
        .freed_o        (freed_o[vc]),
        .used_o         (used_o[vc]),
        .overflow_o     (events_o.buf_overflow[vc]),
        .truncated_o    (events_o.msg_truncated[vc]),
        .msg_out_o      (events_o.msg_out[vc])
    );
  end

  // Input rules
  `CLL_ASSERT(slot_count_a, !in_valid_i || (in_i.lcw.slot_count <= SLOT_CNT_W'(FLIT_SLOTS)), clk_i,
              rst_ni)
  `CLL_ASSERT(slot_vc_a, !in_valid_i || (32'(in_i.lcw.slot_vc) < NUM_VC), clk_i, rst_ni)
  `CLL_ASSERT(data_flit_a, !in_valid_i || in_i.lcw.is_data, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o, clk_i, rst_ni)

  `CLL_ASSERT_INIT(banks_cover_flit_a, BANKS * BEATS_PER_FLIT == FLIT_POSITIONS)

endmodule
