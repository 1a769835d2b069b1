// Error log. Each serious event sets a pending bit, and the lowest pending bit
// is written into an eight-entry FIFO each cycle with its code, channel and a
// timestamp. An event reported again before its pending entry is written, or
// in the cycle it is written, is merged with that entry.
// An entry that finds the FIFO full is dropped and the overflow flag is set.

`include "cll_assert.svh"

module cll_regs_log
  import cll_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    // The assertions sample rst_ni in their disable condition, no logic does
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Only the serious events are logged, the rest are counted elsewhere
    // verilator lint_off UNUSEDSIGNAL
    input cll_pk_events_t pk_events_i,
    input cll_tx_events_t tx_events_i,
    input cll_ro_events_t ro_events_i,
    input cll_up_events_t up_events_i,
    input cll_lt_events_t lt_events_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [23:0] timestamp_i,

    input  logic               pop_i,
    input  logic               overflow_clear_i,
    output logic [       31:0] head_o,
    output logic [COUNT_W-1:0] count_o,
    output logic               overflow_o,
    output logic               event_o,
    output logic               dropped_o
);

  // Event codes
  localparam logic [4:0] CODE_REPLAY_LIMIT = 5'd1;
  localparam logic [4:0] CODE_TX_PROTOCOL = 5'd2;
  localparam logic [4:0] CODE_TX_FRESH_DISCARD = 5'd3;
  localparam logic [4:0] CODE_EMPTY_MESSAGE = 5'd4;
  localparam logic [4:0] CODE_LONG_MESSAGE = 5'd5;
  localparam logic [4:0] CODE_FRESH_DROPPED = 5'd6;
  localparam logic [4:0] CODE_RX_PROTOCOL = 5'd7;
  localparam logic [4:0] CODE_RX_FRESH_DISCARD = 5'd8;
  localparam logic [4:0] CODE_BUFFER_OVERFLOW = 5'd9;
  localparam logic [4:0] CODE_TRUNCATED = 5'd10;
  localparam logic [4:0] CODE_TRAIN_FAIL = 5'd11;
  localparam logic [4:0] CODE_LINK_DOWN = 5'd12;
  localparam logic [4:0] CODE_LOCK_LOSS = 5'd13;

  // Sources in priority order: eight single events, two per-channel groups, three more
  localparam int unsigned HEAD_SOURCES = 8;
  localparam int unsigned TAIL_SOURCES = 3;
  localparam int unsigned SOURCES = HEAD_SOURCES + 2 * NUM_VC + TAIL_SOURCES;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  function automatic logic [4:0] source_code(input int unsigned source);
    logic [4:0] code;
    if (source < HEAD_SOURCES) begin
      unique case (source)
        0: code = CODE_REPLAY_LIMIT;
        1: code = CODE_TX_PROTOCOL;
        2: code = CODE_TX_FRESH_DISCARD;
        3: code = CODE_EMPTY_MESSAGE;
        4: code = CODE_LONG_MESSAGE;
        5: code = CODE_FRESH_DROPPED;
        6: code = CODE_RX_PROTOCOL;
        default: code = CODE_RX_FRESH_DISCARD;
      endcase
    end else if (source < HEAD_SOURCES + NUM_VC) begin
      code = CODE_BUFFER_OVERFLOW;
    end else if (source < HEAD_SOURCES + 2 * NUM_VC) begin
      code = CODE_TRUNCATED;
    end else begin
      unique case (source - HEAD_SOURCES - 2 * NUM_VC)
        0: code = CODE_TRAIN_FAIL;
        1: code = CODE_LINK_DOWN;
        default: code = CODE_LOCK_LOSS;
      endcase
    end
    return code;
  endfunction

  function automatic logic [2:0] source_vc(input int unsigned source);
    if (source >= HEAD_SOURCES && source < HEAD_SOURCES + NUM_VC) begin
      return 3'(source - HEAD_SOURCES);
    end
    if (source >= HEAD_SOURCES + NUM_VC && source < HEAD_SOURCES + 2 * NUM_VC) begin
      return 3'(source - HEAD_SOURCES - NUM_VC);
    end
    return 3'd0;
  endfunction

  // New events
  logic [SOURCES-1:0] raised;

  assign raised = {
    lt_events_i.lock_loss,
    lt_events_i.link_down,
    lt_events_i.train_fail,
    up_events_i.msg_truncated,
    up_events_i.buf_overflow,
    ro_events_i.fresh_discard,
    ro_events_i.proto_error,
    pk_events_i.msg_dropped_fresh,
    pk_events_i.msg_long,
    pk_events_i.msg_empty,
    tx_events_i.fresh_discard,
    tx_events_i.proto_error,
    tx_events_i.replay_limit
  };

  assign event_o = |raised;

  // Pending selection
  logic [SOURCES-1:0] pending_q;
  logic [SOURCES-1:0] pending_d;
  logic [SOURCES-1:0] written;
  logic [SOURCE_W-1:0] selected;
  logic selected_valid;

  always_comb begin
    selected = '0;
    selected_valid = 1'b0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (pending_q[source]) begin
        selected = SOURCE_W'(source);
        selected_valid = 1'b1;
      end
    end
    written = '0;
    if (selected_valid) begin
      written[selected] = 1'b1;
    end
  end

  // An entry stands for every report of its event up to its own TIME. A repeat
  // raised in the write cycle or in the cycle after it was reported no later
  // than that TIME, so it is merged rather than pended again.
  logic [SOURCES-1:0] written_q;

  assign pending_d = (pending_q | (raised & ~written_q)) & ~written;

  // FIFO
  logic [DEPTH-1:0][31:0] entry_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic overflow_q;
  logic push;
  logic pop;
  logic [31:0] new_entry;

  assign pop = pop_i && (count_q != '0);
  assign push = selected_valid && ((count_q != COUNT_W'(DEPTH)) || pop);
  assign dropped_o = selected_valid && !push;
  assign new_entry = {timestamp_i, source_vc(32'(selected)), source_code(32'(selected))};

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= new_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      written_q   <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      overflow_q  <= 1'b0;
    end else begin
      pending_q <= pending_d;
      written_q <= written;
      if (push) begin
        write_ptr_q <= write_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + PTR_W'(1);
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      if (dropped_o) begin
        overflow_q <= 1'b1;
      end else if (overflow_clear_i) begin
        overflow_q <= 1'b0;
      end
    end
  end

  assign head_o = (count_q != '0) ? entry_q[read_ptr_q] : '0;
  assign count_o = count_q;
  assign overflow_o = overflow_q;

  // One event is written at most once in three cycles
  `CLL_ASSERT_NEVER(repeat_not_merged_a, |(written & ($past(written) | $past(written, 2))), clk_i,
                    rst_ni)

  `CLL_ASSERT(count_bound_a, count_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  logic [PTR_W-1:0] pointer_distance;
  assign pointer_distance = write_ptr_q - read_ptr_q;

  `CLL_ASSERT(count_pointers_a,
              (count_q == COUNT_W'(DEPTH)) || (count_q == COUNT_W'(pointer_distance)), clk_i,
              rst_ni)
  `CLL_ASSERT_NEVER(pop_empty_a, pop_i && (count_q == '0), clk_i, rst_ni)
  `CLL_ASSERT_INIT(depth_pow2_a, (DEPTH >= 2) && ((DEPTH & (DEPTH - 1)) == 0))

endmodule
