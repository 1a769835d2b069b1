// Packing lane of one channel. Each accepted AXI word has its null slots
// removed and the kept slots are placed into a small ring of flit buffers at
// any slot offset, spilling into the next buffer when the open one fills. The
// newest slot of a message whose TLAST has not arrived yet is held back in the
// lane, so every slot in a flit buffer already knows whether it ends a message.

`include "cll_assert.svh"

module cll_tx_pack_lane
  import cll_pkg::*;
#(
    parameter int unsigned BUFFERS = 2
) (
    input logic clk_i,
    // Assertions also sample rst_ni synchronously in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic flush_i,

    input  logic                   tvalid_i,
    output logic                   tready_o,
    input  logic [AXIS_DATA_W-1:0] tdata_i,
    input  logic [AXIS_KEEP_W-1:0] tkeep_i,
    input  logic                   tlast_i,

    input  logic [SLOT_ACC_W-1:0] credit_avail_i,
    output logic [           2:0] credit_take_o,

    input  logic                                 present_i,
    input  logic                                 take_i,
    output logic [SLOT_CNT_W-1:0]                head_count_o,
    output logic [FLIT_SLOTS-1:0][SLOT_BITS-1:0] head_slots_o,
    output logic [FLIT_SLOTS-1:0]                head_last_o,
    output logic                                 next_eligible_o,
    output logic                                 next_open_o,

    output logic busy_o,
    output logic msg_empty_o,
    output logic msg_long_o,
    output logic stall_credit_o
);

  localparam int unsigned BUF_IDX_W = (BUFFERS > 1) ? $clog2(BUFFERS) : 1;
  localparam int unsigned PLACE_MAX = AXIS_SLOTS + 1;
  localparam int unsigned PLACE_W = $clog2(PLACE_MAX + 1);
  localparam int unsigned OFFSET_W = $clog2(2 * FLIT_SLOTS);
  localparam int unsigned ROOM_W = $clog2(2 * FLIT_SLOTS + 1);
  localparam int unsigned MSG_CNT_W = $clog2(MSG_MAX_SLOTS + 2);
  localparam int unsigned OCC_W = $clog2(BUFFERS * FLIT_SLOTS + 2);

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [BUF_IDX_W-1:0] buf_idx_t;
  typedef logic [SLOT_CNT_W-1:0] count_t;
  typedef logic [PLACE_W-1:0] place_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  // Buffer ring and lane state
  slot_t [BUFFERS-1:0][FLIT_SLOTS-1:0] slot_q;
  logic [BUFFERS-1:0][FLIT_SLOTS-1:0] last_q;
  logic [BUFFERS-1:0][FLIT_SLOTS-1:0] last_d;
  count_t [BUFFERS-1:0] count_q;
  count_t [BUFFERS-1:0] count_d;
  logic [BUFFERS-1:0] closing_q;
  logic [BUFFERS-1:0] closing_d;
  buf_idx_t head_q;
  buf_idx_t head_d;
  buf_idx_t wr_q;
  buf_idx_t wr_d;

  logic running_q;
  slot_t hold_q;
  logic hold_valid_q;
  logic hold_valid_d;
  logic msg_open_q;
  logic msg_open_d;
  logic discard_q;
  logic discard_d;
  logic [MSG_CNT_W-1:0] msg_slots_q;
  logic [MSG_CNT_W-1:0] msg_slots_d;

  // Kept slots of the offered word
  logic [AXIS_SLOTS-1:0] keep_slot;
  slot_t [AXIS_SLOTS-1:0] kept_slot;
  place_t kept;

  always_comb begin
    place_t rank;
    kept_slot = '0;
    rank = '0;
    for (int j = 0; j < AXIS_SLOTS; j++) begin
      keep_slot[j] = |tkeep_i[j*SLOT_BYTES+:SLOT_BYTES];
    end
    for (int j = 0; j < AXIS_SLOTS; j++) begin
      for (int i = 0; i < AXIS_SLOTS; i++) begin
        if (keep_slot[j] && rank == place_t'(i)) begin
          kept_slot[i] = tdata_i[j*SLOT_BITS+:SLOT_BITS];
        end
      end
      rank = rank + place_t'(keep_slot[j]);
    end
    kept = rank;
  end

  // Slot stream: the held slot first, then the kept slots
  slot_t [PLACE_MAX-1:0] stream;
  place_t in_total;
  place_t word_place;
  slot_t new_hold;

  always_comb begin
    for (int i = 0; i < PLACE_MAX; i++) begin
      if (hold_valid_q) begin
        stream[i] = (i == 0) ? hold_q : kept_slot[i-1];
      end else begin
        stream[i] = (i < AXIS_SLOTS) ? kept_slot[i] : '0;
      end
    end
    in_total = kept + place_t'(hold_valid_q);

    // A word without TLAST keeps its last kept slot back in the hold register
    if (tlast_i) begin
      word_place = in_total;
    end else if (kept != '0) begin
      word_place = in_total - 1'b1;
    end else begin
      word_place = '0;
    end

    new_hold = kept_slot[0];
    for (int i = 1; i < AXIS_SLOTS; i++) begin
      if (kept == place_t'(i + 1)) begin
        new_hold = kept_slot[i];
      end
    end
  end

  // Room, credit and handshake
  count_t fill;
  buf_idx_t next_buf;
  logic next_free;
  logic [ROOM_W-1:0] room;
  logic credit_ok;
  logic room_ok;
  logic accept;
  logic pack;
  logic word_counts;
  logic room_stall;
  place_t place;

  assign fill = count_q[wr_q];
  assign next_buf = wr_q + 1'b1;
  assign next_free = (next_buf != head_q);
  assign room = ROOM_W'(FLIT_SLOTS - fill) + (next_free ? ROOM_W'(FLIT_SLOTS) : '0);
  assign credit_ok = (credit_avail_i >= SLOT_ACC_W'(kept));
  assign room_ok = (ROOM_W'(word_place) <= room);

  // Nothing is accepted in reset or in the restart cycle, and a discarded
  // message tail is taken at full rate without credit
  assign tready_o = running_q && !flush_i && (discard_q || (credit_ok && room_ok));
  assign accept = tvalid_i && tready_o;
  assign pack = accept && !discard_q;
  assign place = pack ? word_place : '0;

  // A word with no kept slot counts for eligibility only when it ends a
  // message whose held slot it places. Otherwise a stream of such words
  // would keep the open flit out of the round robin for good.
  assign word_counts = pack && (keep_slot != '0 || (tlast_i && hold_valid_q));

  assign credit_take_o = pack ? 3'(kept) : '0;
  assign room_stall = tvalid_i && running_q && !flush_i && !discard_q && credit_ok && !room_ok;
  assign stall_credit_o = tvalid_i && running_q && !flush_i && !discard_q && !credit_ok;

  // Placement into the open buffer and the one after it
  logic take_wr;
  logic [BUFFERS-1:0][FLIT_SLOTS-1:0] slot_we;
  slot_t [BUFFERS-1:0][FLIT_SLOTS-1:0] slot_wdata;

  assign take_wr = take_i && (head_q == wr_q);

  always_comb begin
    offset_t offset;
    logic write_normal;
    logic write_taken;

    slot_we = '0;
    slot_wdata = '0;
    last_d = last_q;
    for (int b = 0; b < BUFFERS; b++) begin
      for (int k = 0; k < FLIT_SLOTS; k++) begin
        offset = '0;
        write_normal = 1'b0;
        write_taken = 1'b0;
        if (buf_idx_t'(b) == wr_q) begin
          offset = offset_t'(k) - offset_t'(fill);
          write_normal = (offset_t'(k) >= offset_t'(fill)) && (offset < offset_t'(place));
        end else if (buf_idx_t'(b) == next_buf) begin
          offset = offset_t'(k + FLIT_SLOTS) - offset_t'(fill);
          write_normal = (offset < offset_t'(place));
          write_taken = (k < PLACE_MAX) && (offset_t'(k) < offset_t'(place));
        end

        // A take of the open buffer moves this cycle's slots to the next one
        if (take_wr) begin
          slot_we[b][k] = write_taken;
          if (k < PLACE_MAX) begin
            slot_wdata[b][k] = stream[k];
          end
          if (write_taken) begin
            last_d[b][k] = tlast_i && (offset_t'(k) == offset_t'(place) - 1'b1);
          end
        end else begin
          slot_we[b][k] = write_normal;
          for (int i = 0; i < PLACE_MAX; i++) begin
            if (offset == offset_t'(i)) begin
              slot_wdata[b][k] = stream[i];
            end
          end
          if (write_normal) begin
            last_d[b][k] = tlast_i && (offset == offset_t'(place) - 1'b1);
          end
        end
      end
    end
  end

  // Counts, pointers and closing flags
  logic [OFFSET_W-1:0] fill_sum;

  assign fill_sum = OFFSET_W'(fill) + OFFSET_W'(place);

  always_comb begin
    count_d = count_q;
    closing_d = closing_q;
    head_d = head_q;
    wr_d = wr_q;

    if (take_i) begin
      count_d[head_q] = '0;
      closing_d[head_q] = 1'b0;
      head_d = head_q + 1'b1;
    end

    if (take_wr) begin
      count_d[next_buf] = count_t'(place);
      wr_d = next_buf;
    end else if (fill_sum > OFFSET_W'(FLIT_SLOTS)) begin
      count_d[wr_q] = count_t'(FLIT_SLOTS);
      count_d[next_buf] = count_t'(fill_sum - OFFSET_W'(FLIT_SLOTS));
      wr_d = next_buf;
    end else begin
      count_d[wr_q] = count_t'(fill_sum);
      // A partly filled flit may leave once its port brings nothing, but a
      // lane that only waits for buffer room still has slots to add
      if (!word_counts && !room_stall && fill != '0) begin
        closing_d[wr_q] = 1'b1;
      end
    end

    if (flush_i) begin
      count_d = '0;
      closing_d = '0;
      head_d = '0;
      wr_d = '0;
    end
  end

  // Message tracking
  logic [MSG_CNT_W:0] msg_sum;

  assign msg_sum = (MSG_CNT_W + 1)'(msg_slots_q) + (MSG_CNT_W + 1)'(kept);

  always_comb begin
    hold_valid_d = hold_valid_q;
    msg_open_d = msg_open_q;
    msg_slots_d = msg_slots_q;
    discard_d = discard_q;

    if (pack) begin
      msg_open_d = !tlast_i;
      if (tlast_i) begin
        hold_valid_d = 1'b0;
        msg_slots_d  = '0;
      end else begin
        hold_valid_d = hold_valid_q || (kept != '0);
        if (msg_sum > (MSG_CNT_W + 1)'(MSG_MAX_SLOTS + 1)) begin
          msg_slots_d = MSG_CNT_W'(MSG_MAX_SLOTS + 1);
        end else begin
          msg_slots_d = MSG_CNT_W'(msg_sum);
        end
      end
    end

    if (accept && discard_q && tlast_i) begin
      discard_d = 1'b0;
    end

    if (flush_i) begin
      hold_valid_d = 1'b0;
      msg_open_d = 1'b0;
      msg_slots_d = '0;
      discard_d = msg_open_q || discard_q;
    end
  end

  assign msg_empty_o = pack && tlast_i && !hold_valid_q && (kept == '0);
  assign msg_long_o = pack && (msg_slots_q <= MSG_CNT_W'(MSG_MAX_SLOTS)) &&
      (msg_sum > (MSG_CNT_W + 1)'(MSG_MAX_SLOTS));
  assign busy_o = msg_open_q || discard_q || hold_valid_q || (count_q != '0);

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      count_q <= '0;
      closing_q <= '0;
      last_q <= '0;
      head_q <= '0;
      wr_q <= '0;
      hold_valid_q <= 1'b0;
      msg_open_q <= 1'b0;
      msg_slots_q <= '0;
      discard_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      count_q <= count_d;
      closing_q <= closing_d;
      last_q <= last_d;
      head_q <= head_d;
      wr_q <= wr_d;
      hold_valid_q <= hold_valid_d;
      msg_open_q <= msg_open_d;
      msg_slots_q <= msg_slots_d;
      discard_q <= discard_d;
    end
  end

  // Slot data is qualified by the counts and the hold flag, so it has no reset
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int k = 0; k < FLIT_SLOTS; k++) begin
        if (slot_we[b][k]) begin
          slot_q[b][k] <= slot_wdata[b][k];
        end
      end
    end
    if (pack && !tlast_i && kept != '0) begin
      hold_q <= new_hold;
    end
  end

  // Head flit and the next grant candidate
  buf_idx_t candidate;

  assign head_count_o = count_q[head_q];
  assign head_slots_o = slot_q[head_q];
  assign head_last_o = last_q[head_q];
  assign candidate = present_i ? head_q + 1'b1 : head_q;
  assign next_open_o = (count_q[candidate] != '0);
  assign next_eligible_o = (count_q[candidate] == count_t'(FLIT_SLOTS)) ||
      (closing_q[candidate] && count_q[candidate] != '0);

  // Assertions
`ifndef SYNTHESIS
  logic [OCC_W-1:0] occupancy;
  logic ring_ok;
  logic wr_last_open;
  logic keep_whole;
  logic idle_word;

  // Null word that ends no message with slots
  assign idle_word = accept && !discard_q && keep_slot == '0 && !(tlast_i && hold_valid_q);

  always_comb begin
    keep_whole = 1'b1;
    for (int j = 0; j < AXIS_SLOTS; j++) begin
      if (keep_slot[j] && !(&tkeep_i[j*SLOT_BYTES+:SLOT_BYTES])) keep_whole = 1'b0;
    end
  end

  always_comb begin
    int unsigned rel;
    int unsigned wr_rel;
    occupancy = OCC_W'(hold_valid_q);
    ring_ok = 1'b1;
    wr_rel = (int'(wr_q) - int'(head_q) + BUFFERS) % BUFFERS;
    for (int b = 0; b < BUFFERS; b++) begin
      occupancy = occupancy + OCC_W'(count_q[b]);
      rel = (b - int'(head_q) + BUFFERS) % BUFFERS;
      if (count_q[b] > count_t'(FLIT_SLOTS)) ring_ok = 1'b0;
      if (rel < wr_rel && count_q[b] != count_t'(FLIT_SLOTS)) ring_ok = 1'b0;
      if (rel > wr_rel && count_q[b] != '0) ring_ok = 1'b0;
    end
    if (count_q[wr_q] == '0 && head_q != wr_q) ring_ok = 1'b0;
    wr_last_open = 1'b0;
    if (count_q[wr_q] != '0) begin
      wr_last_open = !last_q[wr_q][count_q[wr_q]-1'b1];
    end
  end

  `CLL_ASSERT_INIT(buffers_pow2_a, BUFFERS >= 2 && (BUFFERS & (BUFFERS - 1)) == 0)
  `CLL_ASSERT(keep_whole_slot_a, tvalid_i |-> keep_whole, clk_i, rst_ni)
  `CLL_ASSERT(take_within_credit_a,
              credit_take_o <= 3'(AXIS_SLOTS) && SLOT_ACC_W'(credit_take_o) <= credit_avail_i,
              clk_i, rst_ni)
  `CLL_ASSERT(place_within_room_a, ROOM_W'(place) <= room, clk_i, rst_ni)
  `CLL_ASSERT(take_presented_a, take_i |-> present_i && head_count_o != '0, clk_i, rst_ni)
  `CLL_ASSERT(ring_shape_a, ring_ok, clk_i, rst_ni)
  `CLL_ASSERT(hold_tracks_message_a, discard_q || hold_valid_q == (msg_slots_q != '0), clk_i,
              rst_ni)
  `CLL_ASSERT(open_tail_held_a, wr_last_open |-> hold_valid_q, clk_i, rst_ni)
  `CLL_ASSERT(slots_conserved_a, !$past(flush_i) |-> occupancy == $past(occupancy) + OCC_W'($past
                                 (credit_take_o)) - ($past(take_i) ? OCC_W'($past(head_count_o)
                                 ) : '0), clk_i, rst_ni)
  `CLL_ASSERT(idle_word_closes_a, idle_word && fill != '0 && !take_wr |=> closing_q[wr_q], clk_i,
              rst_ni)
  `CLL_ASSERT(flush_empties_a, $past(flush_i) |-> occupancy == '0, clk_i, rst_ni)
`endif

endmodule
