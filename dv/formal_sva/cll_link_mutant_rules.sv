// Rules that the mutant proofs and the m16 waiver rely on, checked in every link test

`include "cll_assert.svh"

module cll_link_mutant_rules
  import cll_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input cll_link_ctrl_t link_ctrl,
    input logic           lane_in_reset,
    input logic           tx_issue,
    input logic           tx_room,
    input logic           train_mode,
    input logic           fill_beat_valid,
    input cll_beat_t      fill_beat,
    input logic           col_valid,
    input logic           col_first
);

  // Flits issued since the last flush and their beats still owed
  logic open_q;
  logic flush_due_q;
  logic [4:0] owed_q;
  logic [BEAT_IDX_W-1:0] beat_index_q;
  logic [WIDTH_LOG_W-1:0] width_q;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] map_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      flush_due_q  <= 1'b0;
      owed_q       <= '0;
      beat_index_q <= '0;
      width_q      <= '0;
      map_q        <= '0;
    end else begin
      flush_due_q <= (open_q || tx_issue) && lane_in_reset && !link_ctrl.flush;
      width_q     <= link_ctrl.width_log2;
      map_q       <= link_ctrl.tx_lane_map;
      if (link_ctrl.flush) begin
        open_q       <= 1'b0;
        owed_q       <= '0;
        beat_index_q <= '0;
      end else begin
        open_q <= open_q || tx_issue;
        owed_q <= owed_q + (tx_issue ? 5'(BEATS_PER_FLIT) : 5'd0) - 5'(fill_beat_valid);
        if (fill_beat_valid) begin
          beat_index_q <= fill_beat.last ? '0 : beat_index_q + 1'b1;
        end
      end
    end
  end

  // Column stream into the de-striper, opened by a first column after reset
  // or flush, with every flit's first column marked and no other
  localparam int unsigned POS_W = $clog2(SEGMENTS);

  logic stream_open_q;
  logic out_of_reset_q;
  logic [POS_W-1:0] position_q;
  logic [POS_W-1:0] flit_cols;
  logic [POS_W-1:0] position_now;
  logic [WIDTH_LOG_W-1:0] rx_width_q;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] rx_map_q;

  assign flit_cols = POS_W'((SEGMENTS >> link_ctrl.width_log2) - 1);
  assign position_now = col_first ? '0 : position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q  <= 1'b0;
      out_of_reset_q <= 1'b0;
      position_q     <= '0;
      rx_width_q     <= '0;
      rx_map_q       <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      rx_width_q     <= link_ctrl.width_log2;
      rx_map_q       <= link_ctrl.rx_lane_map;
      if (link_ctrl.flush) begin
        stream_open_q <= 1'b0;
        position_q    <= '0;
      end else if (col_valid && (stream_open_q || col_first)) begin
        stream_open_q <= 1'b1;
        position_q    <= (position_now == flit_cols) ? '0 : position_now + 1'b1;
      end
    end
  end

  `CLL_ASSERT(stream_opens_with_first_a, !(col_valid && !stream_open_q && !link_ctrl.flush) || col_first,
              clk_i, rst_ni)
  `CLL_ASSERT(first_at_flit_start_a, !(col_valid && stream_open_q) || (col_first == (position_q == '0)),
              clk_i, rst_ni)
  `CLL_ASSERT(rx_maps_held_a,
              !(col_valid || stream_open_q) ||
                  (out_of_reset_q && (link_ctrl.width_log2 == rx_width_q) &&
                   (link_ctrl.rx_lane_map == rx_map_q)), clk_i, rst_ni)

  // Link state seen by the sequencer. Active falls only with a flush, and
  // resume raises it after more than a flit's beats of idle cycles.
  localparam int unsigned IDLE_W = 3;

  logic active_q;
  logic [IDLE_W-1:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      idle_q   <= '0;
    end else begin
      active_q <= link_ctrl.active;
      if (link_ctrl.active) begin
        idle_q <= '0;
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  `CLL_ASSERT(active_falls_with_flush_a, !(active_q && !link_ctrl.active) || link_ctrl.flush, clk_i,
              rst_ni)
  `CLL_ASSERT(resume_after_idle_a,
              !link_ctrl.resume || (!active_q && (32'(idle_q) > BEATS_PER_FLIT) && !link_ctrl.flush &&
                                    link_ctrl.active), clk_i, rst_ni)
  `CLL_ASSERT(fresh_with_resume_a, !link_ctrl.partner_fresh || link_ctrl.resume, clk_i, rst_ni)

  `CLL_ASSERT(issue_with_room_a, !tx_issue || tx_room, clk_i, rst_ni)
  `CLL_ASSERT(beat_owed_a, !fill_beat_valid || ((owed_q != '0) && !link_ctrl.flush), clk_i, rst_ni)
  `CLL_ASSERT(beat_framing_a,
              !fill_beat_valid || ((fill_beat.first == (beat_index_q == '0)) &&
                                   (fill_beat.last == (32'(beat_index_q) == BEATS_PER_FLIT - 1))),
              clk_i, rst_ni)
  `CLL_ASSERT(train_after_flush_a, !open_q || !train_mode, clk_i, rst_ni)
  `CLL_ASSERT(maps_after_flush_a,
              !open_q || ((link_ctrl.width_log2 == width_q) && (link_ctrl.tx_lane_map == map_q)), clk_i,
              rst_ni)
  `CLL_ASSERT(lane_reset_flushes_a, !flush_due_q || link_ctrl.flush, clk_i, rst_ni)

endmodule

bind cll_link cll_link_mutant_rules u_mutant_rules (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .link_ctrl      (link_ctrl),
    .lane_in_reset  (lane_in_reset),
    .tx_issue       (tx_issue),
    .tx_room        (tx_room),
    .train_mode     (train_mode),
    .fill_beat_valid(fill_beat_valid),
    .fill_beat      (fill_beat),
    .col_valid      (col_valid),
    .col_first      (col_first)
);

// A transmit lane FIFO (a lane word and its send bit) is never full outside a
// clear, which the lane adapter's room rule promises and the m32 proof assumes
module cll_tx_fifo_never_full
  import cll_pkg::*;
#(
    parameter int unsigned WIDTH = LANE_W + 1
) (
    input logic wclk_i,
    input logic w_rst_n,
    input logic wfull,
    input logic w_hold
);

  if (WIDTH == LANE_W + 1) begin : g_transmit
    `CLL_ASSERT(never_full_a, !wfull || w_hold, wclk_i, w_rst_n)
  end

endmodule

bind cll_async_fifo cll_tx_fifo_never_full #(
    .WIDTH(WIDTH)
) u_never_full (
    .wclk_i (wclk_i),
    .w_rst_n(w_check_n),
    .wfull  (wfull),
    .w_hold (w_hold)
);
