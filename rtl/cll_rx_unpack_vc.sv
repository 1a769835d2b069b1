// Receive channel buffer and AXI4-Stream master port of one channel.
// Slots are written into BANKS banks of 1R1W RAM at bank = slot index mod BANKS,
// with the message-end bits kept in flops so that the read side can see the
// next four ends before it reads. The read side issues one word of up to four
// slots a cycle, stopping at a message end, and a word whose slots all arrive
// in one beat while the channel is drained goes straight to the port register.

`include "cll_assert.svh"

module cll_rx_unpack_vc
  import cll_pkg::*;
#(
    parameter int unsigned RX_VC_SLOTS = DEF_RX_VC_SLOTS,
    parameter int unsigned BANKS = BEAT_SLOTS,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned ROWS = RX_VC_SLOTS / BANKS,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned PTR_W = $clog2(RX_VC_SLOTS) + 1,
    localparam int unsigned COUNT_W = BANK_W + 1
) (
    input logic clk_i,
    // The assertions sample rst_ni in their disable condition, no logic does
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Beat slots for this channel
    input  logic                                 wr_valid_i,
    input  logic [   COUNT_W-1:0]                wr_count_i,
    input  logic [     BANKS-1:0]                wr_end_i,
    input  logic [AXIS_SLOTS-1:0][SLOT_BITS-1:0] wr_slot_i,
    input  logic [     BANKS-1:0][SLOT_BITS-1:0] wr_bank_slot_i,
    output logic [    BANK_W-1:0]                write_bank_o,

    // Close an open message after its last received slot
    input logic truncate_i,

    // Message port
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic [AXIS_KEEP_W-1:0] m_axis_tkeep_o,
    output logic                   m_axis_tlast_o,

    // Accounting and events
    output logic [           2:0] freed_o,
    output logic [SLOT_ACC_W-1:0] used_o,
    output logic                  overflow_o,
    output logic                  truncated_o,
    output logic                  msg_out_o
);

  localparam int unsigned LEN_W = 3;

  typedef struct packed {
    logic ready;
    logic last;
    logic [LEN_W-1:0] len;
  } word_t;

  // Lowest message end among the present slots closes the word
  function automatic word_t form_word(input logic [AXIS_SLOTS-1:0] ends,
                                      input logic [AXIS_SLOTS-1:0] present);
    word_t word;
    word = '0;
    for (int i = AXIS_SLOTS - 1; i >= 0; i--) begin
      if (ends[i] && present[i]) begin
        word.ready = 1'b1;
        word.last  = 1'b1;
        word.len   = LEN_W'(i + 1);
      end
    end
    if (!word.last && present[AXIS_SLOTS-1]) begin
      word.ready = 1'b1;
      word.len   = LEN_W'(AXIS_SLOTS);
    end
    return word;
  endfunction

  // Pointers and occupancy
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] write_ptr_d;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] read_ptr_d;
  logic [PTR_W-1:0] used_q;
  logic [PTR_W-1:0] used_d;
  logic [PTR_W-1:0] available;
  logic open_q;
  logic open_d;
  logic empty_pending_q;
  logic empty_pending_d;

  logic [BANK_W-1:0] write_bank;
  logic [ROW_W-1:0] write_row;
  logic [BANK_W-1:0] read_bank;
  logic [ROW_W-1:0] read_row;

  assign write_bank = write_ptr_q[BANK_W-1:0];
  assign write_row = write_ptr_q[BANK_W+:ROW_W];
  assign read_bank = read_ptr_q[BANK_W-1:0];
  assign read_row = read_ptr_q[BANK_W+:ROW_W];
  assign available = write_ptr_q - read_ptr_q;
  assign write_bank_o = write_bank;

  // Overflow clamp
  logic [  PTR_W-1:0] free_slots;
  logic [COUNT_W-1:0] write_count;

  assign free_slots = PTR_W'(RX_VC_SLOTS) - used_q;

  always_comb begin
    write_count = wr_valid_i ? wr_count_i : '0;
    if (PTR_W'(write_count) > free_slots) begin
      write_count = COUNT_W'(free_slots);
    end
  end

  assign overflow_o = wr_valid_i && (PTR_W'(wr_count_i) > free_slots);

  // Bank write enables and rows
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][ROW_W-1:0] bank_waddr;
  logic [BANKS-1:0] bank_wend;

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      logic [BANK_W-1:0] offset;
      offset        = BANK_W'(j) - write_bank;
      bank_we[j]    = COUNT_W'(offset) < write_count;
      bank_waddr[j] = write_row + ROW_W'(BANK_W'(j) < write_bank);
      bank_wend[j]  = wr_end_i[offset];
    end
  end

  // Truncation of the open message
  logic truncate_tail;
  logic truncate_empty;
  logic [PTR_W-2:0] tail_position;
  logic [BANK_W-1:0] tail_bank;
  logic [ROW_W-1:0] tail_row;

  assign truncate_tail = truncate_i && open_q && (read_ptr_q != write_ptr_q);
  assign truncate_empty = truncate_i && open_q && (read_ptr_q == write_ptr_q);
  assign tail_position = write_ptr_q[PTR_W-2:0] - (PTR_W - 1)'(1);
  assign tail_bank = tail_position[BANK_W-1:0];
  assign tail_row = tail_position[BANK_W+:ROW_W];
  assign truncated_o = truncate_i && open_q;

  // Message end flags
  logic [BANKS-1:0][ROWS-1:0] end_q;

  for (genvar j = 0; j < BANKS; j++) begin : g_end_bank
    always_ff @(posedge clk_i) begin
      for (int r = 0; r < ROWS; r++) begin
        if (bank_we[j] && (32'(bank_waddr[j]) == r)) begin
          end_q[j][r] <= bank_wend[j];
        end else if (truncate_tail && (32'(tail_bank) == j) && (32'(tail_row) == r)) begin
          end_q[j][r] <= 1'b1;
        end
      end
    end
  end

  // Read lookahead
  logic [BANKS-1:0][ROW_W-1:0] bank_raddr;
  logic [BANKS-1:0] bank_end;
  logic [AXIS_SLOTS-1:0] ahead_end;
  logic [AXIS_SLOTS-1:0] ahead_present;
  word_t read_word;

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      bank_raddr[j] = read_row + ROW_W'(BANK_W'(j) < read_bank);
      bank_end[j]   = end_q[j][bank_raddr[j]];
    end
    for (int i = 0; i < AXIS_SLOTS; i++) begin
      ahead_end[i]     = bank_end[read_bank+BANK_W'(i)];
      ahead_present[i] = available > PTR_W'(i);
    end
    read_word = form_word(ahead_end, ahead_present);
    if (empty_pending_q) begin
      read_word = '{ready: 1'b1, last: 1'b1, len: '0};
    end
  end

  // Issue and pass-through
  logic port_free;
  logic fetch_valid_q;
  logic [LEN_W-1:0] fetch_len_q;
  logic fetch_last_q;
  logic [BANK_W-1:0] fetch_bank_q;
  logic fetch_move;
  logic issue;
  logic [BANKS-1:0] bank_re;
  word_t bypass_word;
  logic [AXIS_SLOTS-1:0] bypass_present;
  logic bypass;

  assign port_free = !m_axis_tvalid_o || m_axis_tready_i;
  assign fetch_move = fetch_valid_q && port_free;
  assign issue = read_word.ready && !truncate_i && (!fetch_valid_q || port_free);

  always_comb begin
    for (int j = 0; j < BANKS; j++) begin
      logic [BANK_W-1:0] offset;
      offset = BANK_W'(j) - read_bank;
      bank_re[j] = issue && !empty_pending_q && (COUNT_W'(offset) < COUNT_W'(read_word.len));
    end
    for (int i = 0; i < AXIS_SLOTS; i++) begin
      bypass_present[i] = write_count > COUNT_W'(i);
    end
    bypass_word = form_word(wr_end_i[AXIS_SLOTS-1:0], bypass_present);
  end

  // A word whose slots are all in this beat skips the RAM when nothing older is waiting
  assign bypass = bypass_word.ready && !truncate_i && !empty_pending_q &&
      (read_ptr_q == write_ptr_q) && !fetch_valid_q && port_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_len_q   <= '0;
      fetch_last_q  <= 1'b0;
      fetch_bank_q  <= '0;
    end else if (issue) begin
      fetch_valid_q <= 1'b1;
      fetch_len_q   <= read_word.len;
      fetch_last_q  <= read_word.last;
      fetch_bank_q  <= read_bank;
    end else if (fetch_move) begin
      fetch_valid_q <= 1'b0;
    end
  end

  // Slot banks
  logic [BANKS-1:0][SLOT_BITS-1:0] bank_rdata;

  // A bank is read again only after its word has moved to the port, so the
  // read register holds a fetched word for as long as the port stalls.
  for (genvar j = 0; j < BANKS; j++) begin : g_bank
    cll_ram_1r1w #(
        .WIDTH(SLOT_BITS),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_we[j]),
        .waddr_i(bank_waddr[j]),
        .wdata_i(wr_bank_slot_i[j]),
        .re_i   (bank_re[j]),
        .raddr_i(bank_raddr[j]),
        .rdata_o(bank_rdata[j])
    );
  end

  // Port register
  logic port_load;
  logic [AXIS_SLOTS-1:0][SLOT_BITS-1:0] port_data_d;
  logic [AXIS_SLOTS-1:0][SLOT_BITS-1:0] port_data_q;
  logic [AXIS_SLOTS-1:0] port_keep_d;
  logic [AXIS_SLOTS-1:0] port_keep_q;
  logic [LEN_W-1:0] port_len_d;
  logic [LEN_W-1:0] port_len_q;
  logic port_last_d;
  logic port_last_q;
  logic port_valid_q;
  logic depart;

  assign port_load = fetch_move || bypass;

  always_comb begin
    port_len_d  = fetch_valid_q ? fetch_len_q : bypass_word.len;
    port_last_d = fetch_valid_q ? fetch_last_q : bypass_word.last;
    for (int i = 0; i < AXIS_SLOTS; i++) begin
      port_keep_d[i] = LEN_W'(i) < port_len_d;
      port_data_d[i] = '0;
      if (port_keep_d[i]) begin
        port_data_d[i] = fetch_valid_q ? bank_rdata[fetch_bank_q+BANK_W'(i)] : wr_slot_i[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_keep_q  <= '0;
      port_len_q   <= '0;
      port_last_q  <= 1'b0;
    end else if (port_load) begin
      port_valid_q <= 1'b1;
      port_keep_q  <= port_keep_d;
      port_len_q   <= port_len_d;
      port_last_q  <= port_last_d;
    end else if (m_axis_tready_i) begin
      port_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_load) begin
      port_data_q <= port_data_d;
    end
  end

  assign m_axis_tvalid_o = port_valid_q;
  assign m_axis_tdata_o  = port_data_q;
  assign m_axis_tlast_o  = port_last_q;

  always_comb begin
    for (int i = 0; i < AXIS_SLOTS; i++) begin
      m_axis_tkeep_o[i*SLOT_BYTES+:SLOT_BYTES] = {SLOT_BYTES{port_keep_q[i]}};
    end
  end

  assign depart = port_valid_q && m_axis_tready_i;
  assign freed_o = depart ? port_len_q : '0;
  assign msg_out_o = depart && port_last_q;
  assign used_o = SLOT_ACC_W'(used_q);

  // State update
  always_comb begin
    write_ptr_d = write_ptr_q + PTR_W'(write_count);
    used_d = used_q + PTR_W'(write_count) - PTR_W'(freed_o);

    read_ptr_d = read_ptr_q;
    if (issue) begin
      read_ptr_d = read_ptr_q + PTR_W'(read_word.len);
    end else if (bypass) begin
      read_ptr_d = read_ptr_q + PTR_W'(bypass_word.len);
    end

    open_d = open_q;
    if (write_count != '0) begin
      open_d = !wr_end_i[BANK_W'(write_count-COUNT_W'(1))];
    end else if (truncate_i) begin
      open_d = 1'b0;
    end

    empty_pending_d = empty_pending_q;
    if (truncate_empty) begin
      empty_pending_d = 1'b1;
    end else if (issue) begin
      empty_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q     <= '0;
      read_ptr_q      <= '0;
      used_q          <= '0;
      open_q          <= 1'b0;
      empty_pending_q <= 1'b0;
    end else begin
      write_ptr_q     <= write_ptr_d;
      read_ptr_q      <= read_ptr_d;
      used_q          <= used_d;
      open_q          <= open_d;
      empty_pending_q <= empty_pending_d;
    end
  end

  // Port rules
  `CLL_ASSERT(tvalid_held_a, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o, clk_i, rst_ni)
  `CLL_ASSERT(tdata_stable_a, m_axis_tvalid_o && !m_axis_tready_i |=> $stable(m_axis_tdata_o)
                              && $stable(m_axis_tkeep_o) && $stable(m_axis_tlast_o), clk_i, rst_ni)
  `CLL_ASSERT(keep_prefix_a, (port_keep_q & (port_keep_q + AXIS_SLOTS'(1))) == '0, clk_i, rst_ni)
  `CLL_ASSERT(empty_word_last_a, !m_axis_tvalid_o || port_keep_q != '0 || port_last_q, clk_i,
              rst_ni)
  `CLL_ASSERT(freed_bound_a, freed_o <= 3'(AXIS_SLOTS), clk_i, rst_ni)

  // Buffer invariants
  `CLL_ASSERT(used_bound_a, 32'(used_q) <= RX_VC_SLOTS, clk_i, rst_ni)
  `CLL_ASSERT(available_bound_a, available <= used_q, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(issue_bypass_a, issue && bypass, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(load_busy_port_a, port_load && m_axis_tvalid_o && !m_axis_tready_i, clk_i,
                    rst_ni)

  for (genvar j = 0; j < BANKS; j++) begin : g_collision
    `CLL_ASSERT_NEVER(bank_collision_a,
                      bank_we[j] && bank_re[j] && (bank_waddr[j] == bank_raddr[j]), clk_i, rst_ni)
  end

  `CLL_ASSERT_INIT(banks_pow2_a, (BANKS >= AXIS_SLOTS) && ((BANKS & (BANKS - 1)) == 0))
  `CLL_ASSERT_INIT(
      slots_pow2_a,
      (RX_VC_SLOTS >= 32) && (RX_VC_SLOTS <= 512) && ((RX_VC_SLOTS & (RX_VC_SLOTS - 1)) == 0))

endmodule
