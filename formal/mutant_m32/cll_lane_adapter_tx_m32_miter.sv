// Transmit lane adapter against its mutant m32 copy, same inputs, equal outputs

module cll_lane_adapter_tx_m32_miter
  import cll_pkg::*;
(
    // Clock edges and reset requests, one choice per step
    input logic core_toggle_i,
    input logic lane_toggle_i,
    input logic core_reset_request_ni,
    input logic lane_reset_request_ni,

    input logic                             flush_raw_i,
    input logic [          WIDTH_LOG_W-1:0] width_log2_i,
    input logic [MAX_LANES-1:0][LANE_IDX_W-1:0] tx_lane_map_i,
    input logic                             issue_raw_i,
    input logic                             beat_valid_raw_i,
    input logic [MAX_LANES-1:0]             beat_bit_i,
    input logic [MAX_LANES-1:0]             lane_disable_i,
    input logic                             train_mode_i,
    input logic [MAX_LANES-1:0]             train_sync_i,
    input logic [MAX_LANES-1:0]             train_bit_i
);

  // Solver-step registers (cll_formal_gff), so that every step moves a clock
  // and no step is wasted in induction
  logic clk;
  logic lane_clk;
  logic clk_d;
  logic lane_clk_d;
  logic core_rise;
  logic lane_rise;
  logic [1:0] core_rises_q;
  logic [1:0] core_rises_d;
  logic [1:0] lane_rises_q;
  logic [1:0] lane_rises_d;
  logic started_q;
  logic core_reset_n;
  logic lane_reset_n;
  logic [1:0] core_reset_core_edges_q;
  logic [1:0] core_reset_core_edges_d;
  logic [1:0] core_reset_lane_edges_q;
  logic [1:0] core_reset_lane_edges_d;
  logic [1:0] lane_reset_core_edges_q;
  logic [1:0] lane_reset_core_edges_d;
  logic [1:0] lane_reset_lane_edges_q;
  logic [1:0] lane_reset_lane_edges_d;
  logic [2:0] lane_reset_age_q;
  logic [2:0] lane_reset_age_d;

  logic [7:0] u_clk_out;
  logic [7:0] u_lane_clk_out;
  logic [7:0] u_core_rises_out;
  logic [7:0] u_lane_rises_out;
  logic [7:0] u_started_out;
  logic [7:0] u_core_reset_out;
  logic [7:0] u_lane_reset_out;
  logic [7:0] u_core_reset_core_out;
  logic [7:0] u_core_reset_lane_out;
  logic [7:0] u_lane_reset_core_out;
  logic [7:0] u_lane_reset_lane_out;
  logic [7:0] u_lane_reset_age_out;

  cll_formal_gff u_clk (.d_i(8'(clk_d)), .q_o(u_clk_out));
  assign clk = u_clk_out[0:0];
  cll_formal_gff u_lane_clk (.d_i(8'(lane_clk_d)), .q_o(u_lane_clk_out));
  assign lane_clk = u_lane_clk_out[0:0];
  cll_formal_gff u_core_rises (.d_i(8'(core_rises_d)), .q_o(u_core_rises_out));
  assign core_rises_q = u_core_rises_out[1:0];
  cll_formal_gff u_lane_rises (.d_i(8'(lane_rises_d)), .q_o(u_lane_rises_out));
  assign lane_rises_q = u_lane_rises_out[1:0];
  cll_formal_gff u_started (.d_i(8'(started_q || lane_rise)), .q_o(u_started_out));
  assign started_q = u_started_out[0:0];
  cll_formal_gff u_core_reset (.d_i(8'(core_reset_request_ni)), .q_o(u_core_reset_out));
  assign core_reset_n = u_core_reset_out[0:0];
  cll_formal_gff u_lane_reset (.d_i(8'(lane_reset_request_ni)), .q_o(u_lane_reset_out));
  assign lane_reset_n = u_lane_reset_out[0:0];
  cll_formal_gff u_core_reset_core (.d_i(8'(core_reset_core_edges_d)), .q_o(u_core_reset_core_out));
  assign core_reset_core_edges_q = u_core_reset_core_out[1:0];
  cll_formal_gff u_core_reset_lane (.d_i(8'(core_reset_lane_edges_d)), .q_o(u_core_reset_lane_out));
  assign core_reset_lane_edges_q = u_core_reset_lane_out[1:0];
  cll_formal_gff u_lane_reset_core (.d_i(8'(lane_reset_core_edges_d)), .q_o(u_lane_reset_core_out));
  assign lane_reset_core_edges_q = u_lane_reset_core_out[1:0];
  cll_formal_gff u_lane_reset_lane (.d_i(8'(lane_reset_lane_edges_d)), .q_o(u_lane_reset_lane_out));
  assign lane_reset_lane_edges_q = u_lane_reset_lane_out[1:0];
  cll_formal_gff u_lane_reset_age (.d_i(8'(lane_reset_age_d)), .q_o(u_lane_reset_age_out));
  assign lane_reset_age_q = u_lane_reset_age_out[2:0];

  // Clocks. Each step raises or lowers either clock or both. Between two
  // lane rising edges the core clock rises once or twice, and between two
  // core rising edges the lane clock rises at most once, which covers
  // 360 MHz against 250 MHz at any phase.
  assign core_rise = core_toggle_i && !clk;
  assign lane_rise = lane_toggle_i && !lane_clk;
  assign clk_d = clk ^ core_toggle_i;
  assign lane_clk_d = lane_clk ^ lane_toggle_i;

  function automatic logic [1:0] count_up(logic [1:0] count, logic step);
    return (step && count != 2'd3) ? count + 1'b1 : count;
  endfunction

  always_comb begin
    core_rises_d = lane_rise ? 2'(core_rise) : count_up(core_rises_q, core_rise);
    lane_rises_d = core_rise ? 2'(lane_rise) : count_up(lane_rises_q, lane_rise);
  end

  always_comb begin
    step_moves_a : assume (core_toggle_i || lane_toggle_i);
    if (started_q && lane_rise) begin
      lane_period_a : assume (core_rises_q + 2'(core_rise) >= 2'd1 && core_rises_q + 2'(core_rise) <= 2'd2);
    end
    if (core_rise) begin
      core_period_a : assume (lane_rises_q + 2'(lane_rise) <= 2'd1);
    end
    if (core_rise && !lane_rise) begin
      lane_due_a : assume (core_rises_q <= 2'd1);
    end
  end

  // Reset requests. Both start asserted, and each is held low over at least
  // two rising edges of either clock (8 ns).
  always_comb begin
    core_reset_core_edges_d = core_reset_n ? '0 : count_up(core_reset_core_edges_q, core_rise);
    core_reset_lane_edges_d = core_reset_n ? '0 : count_up(core_reset_lane_edges_q, lane_rise);
    lane_reset_core_edges_d = lane_reset_n ? '0 : count_up(lane_reset_core_edges_q, core_rise);
    lane_reset_lane_edges_d = lane_reset_n ? '0 : count_up(lane_reset_lane_edges_q, lane_rise);
  end

  always_comb begin
    if (!core_reset_n && core_reset_request_ni) begin
      core_reset_width_a : assume (core_reset_core_edges_q >= 2'd2 && core_reset_lane_edges_q >= 2'd2);
    end
    if (!lane_reset_n && lane_reset_request_ni) begin
      lane_reset_width_a : assume (lane_reset_core_edges_q >= 2'd2 && lane_reset_lane_edges_q >= 2'd2);
    end
  end

  // Core rising edges since the lane reset request last fell
  always_comb begin
    if (lane_reset_n && !lane_reset_request_ni) begin
      lane_reset_age_d = '0;
    end else if (core_rise && lane_reset_age_q != 3'd7) begin
      lane_reset_age_d = lane_reset_age_q + 1'b1;
    end else begin
      lane_reset_age_d = lane_reset_age_q;
    end
  end

  // Reset release and the lane reset seen by the core, as in cll_link
  logic core_rst_n;
  logic lane_rst_n;
  logic lane_rst_core_n;
  logic lane_in_reset;

  cll_rst_sync u_core_rst_sync (
      .clk_i (clk),
      .rst_ni(core_reset_n),
      .rst_no(core_rst_n)
  );

  cll_rst_sync u_lane_rst_sync (
      .clk_i (lane_clk),
      .rst_ni(lane_reset_n),
      .rst_no(lane_rst_n)
  );

  cll_sync #(
      .WIDTH(1)
  ) u_lane_rst_core_sync (
      .clk_i (clk),
      .rst_ni(core_rst_n),
      .d_i   (lane_reset_n),
      .q_o   (lane_rst_core_n)
  );

  assign lane_in_reset = !lane_rst_core_n;

  // Transmit pipeline and training unit. A flit is issued only with room, its
  // beats follow in order at any later cycles, and a flush drops the beats
  // still owed. Once a flit was issued, training columns, width and lane maps
  // wait for a flush, and a lane reset seen by the core flushes in the next
  // cycle. The link checks the same rules with cll_link_mutant_rules.
  cll_link_ctrl_t link_ctrl;
  logic room_gold;
  logic room_mutant;
  logic issue;
  logic beat_valid;
  cll_beat_t beat;
  logic open_q;
  logic flush_due_q;
  logic [3:0] owed_q;
  logic [BEAT_IDX_W-1:0] beat_index_q;

  always_comb begin
    link_ctrl = '0;
    link_ctrl.flush = flush_raw_i;
    link_ctrl.width_log2 = width_log2_i;
    link_ctrl.tx_lane_map = tx_lane_map_i;
  end

  assign issue = issue_raw_i && room_gold;
  assign beat_valid = beat_valid_raw_i && (owed_q != '0) && !flush_raw_i;
  assign beat.first = (beat_index_q == '0);
  assign beat.last = (32'(beat_index_q) == BEATS_PER_FLIT - 1);

  // Lane words carry one free bit, and a training word is the sync pattern or
  // one free bit. The adapter only moves data and never steers on it beyond
  // the sync match, so the other bits would add state and nothing else.
  logic [MAX_LANES-1:0][LANE_W-1:0] train_word;

  always_comb begin
    beat.data = '0;
    for (int s = 0; s < MAX_LANES; s++) begin
      beat.data[LANE_W*s] = beat_bit_i[s];
      train_word[s] = train_sync_i[s] ? LANE_W'(TS_SYNC) : LANE_W'(train_bit_i[s]);
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      open_q       <= 1'b0;
      flush_due_q  <= 1'b0;
      owed_q       <= '0;
      beat_index_q <= '0;
    end else begin
      flush_due_q <= (open_q || issue) && lane_in_reset && !flush_raw_i;
      if (flush_raw_i) begin
        open_q       <= 1'b0;
        owed_q       <= '0;
        beat_index_q <= '0;
      end else begin
        open_q <= open_q || issue;
        owed_q <= owed_q + (issue ? 4'(BEATS_PER_FLIT) : 4'd0) - 4'(beat_valid);
        if (beat_valid) begin
          beat_index_q <= beat.last ? '0 : beat_index_q + 1'b1;
        end
      end
    end
  end

  logic width_changed;
  logic [WIDTH_LOG_W-1:0] width_q;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] map_q;

  always_ff @(posedge clk) begin
    width_q <= width_log2_i;
    map_q   <= tx_lane_map_i;
  end

  assign width_changed = (width_q != width_log2_i) || (map_q != tx_lane_map_i);

  always_comb begin
    width_range_a : assume ((1 << width_log2_i) <= MAX_LANES);
    if (core_rst_n) begin
      if (flush_due_q) begin
        lane_reset_flush_a : assume (flush_raw_i);
      end
      if (open_q) begin
        train_after_flush_a : assume (!train_mode_i);
      end
    end
  end

  always_comb begin
    if (core_rst_n && open_q) begin
      maps_after_flush_a : assume (!width_changed);
    end
  end

  // The two copies
  logic train_ready_gold;
  logic train_ready_mutant;
  logic [MAX_LANES-1:0][LANE_W-1:0] data_gold;
  logic [MAX_LANES-1:0][LANE_W-1:0] data_mutant;
  logic [MAX_LANES-1:0] valid_gold;
  logic [MAX_LANES-1:0] valid_mutant;

  cll_lane_adapter_tx u_gold (
      .clk_i         (clk),
      .rst_ni        (core_rst_n),
      .lane_clk_i    (lane_clk),
      .lane_rst_ni   (lane_rst_n),
      .link_ctrl_i   (link_ctrl),
      .lane_disable_i(lane_disable_i),
      .beat_valid_i  (beat_valid),
      .beat_i        (beat),
      .issue_i       (issue),
      .room_o        (room_gold),
      .train_mode_i  (train_mode_i),
      .train_word_i  (train_word),
      .train_ready_o (train_ready_gold),
      .phy_tx_data_o (data_gold),
      .phy_tx_valid_o(valid_gold)
  );

  cll_lane_adapter_tx_m32 u_mutant (
      .clk_i         (clk),
      .rst_ni        (core_rst_n),
      .lane_clk_i    (lane_clk),
      .lane_rst_ni   (lane_rst_n),
      .link_ctrl_i   (link_ctrl),
      .lane_disable_i(lane_disable_i),
      .beat_valid_i  (beat_valid),
      .beat_i        (beat),
      .issue_i       (issue),
      .room_o        (room_mutant),
      .train_mode_i  (train_mode_i),
      .train_word_i  (train_word),
      .train_ready_o (train_ready_mutant),
      .phy_tx_data_o (data_mutant),
      .phy_tx_valid_o(valid_mutant)
  );

  // The original clears its torn flag with the flush before a lane FIFO takes
  // words again, so the flag never stops a column or the room. The original
  // task proves this on the original alone, and the miter task assumes it.
  logic torn_harmless;

  assign torn_harmless = !u_gold.u_core.torn_q || !u_gold.u_core.fifo_room;

  always_comb begin
`ifdef GOLD_ONLY
    torn_harmless_a : assert (torn_harmless);
    torn_open_a : assert (!u_gold.u_core.torn_q || open_q);
    owed_open_a : assert ((owed_q == '0) || open_q);
    buffer_open_a : assert ((u_gold.u_core.buf_count_q == '0) || open_q);
    torn_recent_a : assert (!u_gold.u_core.torn_q || (lane_reset_age_q <= 3'd3));
    held_while_recent_a : assert ((lane_reset_age_q < 3'd2) || (lane_reset_age_q > 3'd4) ||
                                  !u_gold.u_core.fifo_room);
    refused_recent_a : assert (!open_q || u_gold.u_core.fifo_room || (lane_reset_age_q <= 3'd3));
    early_reset_low_a : assert ((lane_reset_age_q >= 3'd2) || !lane_reset_n);
    age_counts_a : assert (lane_reset_n ||
                           (lane_reset_core_edges_q == ((lane_reset_age_q > 3'd3) ? 2'd3 : 2'(lane_reset_age_q))));
`else
    torn_harmless_m : assume (torn_harmless);
`endif
  end

`ifdef GOLD_ONLY
  // Edges of each clock since each released reset was last low, so that the
  // lane FIFO's peer reset synchronizers are tied to the resets behind them.
  // A reset released in the step of a clock edge may miss that edge, so each
  // bound has one edge to spare.
  function automatic logic [2:0] since_up(logic [2:0] count, logic low, logic step);
    if (low) begin
      return '0;
    end
    return (step && count != 3'd7) ? count + 1'b1 : count;
  endfunction

  logic [2:0] lane_up_core_q;
  logic [2:0] core_up_core_q;
  logic [2:0] core_up_lane_q;
  logic [2:0] lane_up_lane_q;
  logic [7:0] u_lane_up_core_out;
  logic [7:0] u_core_up_core_out;
  logic [7:0] u_core_up_lane_out;
  logic [7:0] u_lane_up_lane_out;

  cll_formal_gff u_lane_up_core (
      .d_i(8'(since_up(lane_up_core_q, !lane_rst_n, core_rise))),
      .q_o(u_lane_up_core_out)
  );
  cll_formal_gff u_core_up_core (
      .d_i(8'(since_up(core_up_core_q, !core_rst_n, core_rise))),
      .q_o(u_core_up_core_out)
  );
  cll_formal_gff u_core_up_lane (
      .d_i(8'(since_up(core_up_lane_q, !core_rst_n, lane_rise))),
      .q_o(u_core_up_lane_out)
  );
  cll_formal_gff u_lane_up_lane (
      .d_i(8'(since_up(lane_up_lane_q, !lane_rst_n, lane_rise))),
      .q_o(u_lane_up_lane_out)
  );
  assign lane_up_core_q = u_lane_up_core_out[2:0];
  assign core_up_core_q = u_core_up_core_out[2:0];
  assign core_up_lane_q = u_core_up_lane_out[2:0];
  assign lane_up_lane_q = u_lane_up_lane_out[2:0];

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_peer_reset
    always_comb begin
      if (lane_rst_n && lane_up_core_q >= 3'd3) begin
        assert (u_gold.g_lane[p].u_fifo.w_peer_rst_caught_n);
      end
      if (lane_rst_n && core_rst_n && lane_up_core_q >= 3'd4 && core_up_core_q >= 3'd2) begin
        assert (u_gold.g_lane[p].u_fifo.u_read_rst_retime_w.meta_q);
      end
      if (lane_rst_n && core_rst_n && lane_up_core_q >= 3'd5 && core_up_core_q >= 3'd3) begin
        assert (u_gold.g_lane[p].u_fifo.w_peer_rst_n);
      end
      if (core_rst_n && core_up_lane_q >= 3'd3) begin
        assert (u_gold.g_lane[p].u_fifo.r_peer_rst_caught_n);
      end
      if (core_rst_n && lane_rst_n && core_up_lane_q >= 3'd4 && lane_up_lane_q >= 3'd2) begin
        assert (u_gold.g_lane[p].u_fifo.u_write_rst_retime_r.meta_q);
      end
      if (core_rst_n && lane_rst_n && core_up_lane_q >= 3'd5 && lane_up_lane_q >= 3'd3) begin
        assert (u_gold.g_lane[p].u_fifo.r_peer_rst_n);
      end
    end
  end

  // The room rule keeps every lane FIFO short of full outside a clear. This
  // is assumed, not proved here, and the link tests check it with
  // cll_link_mutant_rules.
  for (genvar p = 0; p < MAX_LANES; p++) begin : g_never_full
    always_comb begin
      never_full_m : assume (!u_gold.g_lane[p].u_fifo.wfull || u_gold.g_lane[p].u_fifo.w_hold);
    end
  end

  // Lane FIFO clear handshake. The read side of a transmit FIFO is never
  // flushed, so it requests a clear only after its own reset, and a write
  // side that accepts words has seen that request through.
  localparam int unsigned RREQ_BIT = $clog2(16) + 2;

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_handshake
    logic write_ready;
    logic read_requests;

    assign write_ready = (u_gold.g_lane[p].u_fifo.w_state_q == 2'd0) &&
        !u_gold.g_lane[p].u_fifo.r_req_in_w && !u_gold.g_lane[p].u_fifo.w_ack_q;
    assign read_requests = (u_gold.g_lane[p].u_fifo.r_state_q == 2'd1) ||
        u_gold.g_lane[p].u_fifo.u_to_write_sync.meta_q[RREQ_BIT];

    always_comb begin
      assert (!u_gold.g_lane[p].u_fifo.r_pending_q);
      assert ((u_gold.g_lane[p].u_fifo.w_state_q != 2'd0) || !u_gold.g_lane[p].u_fifo.w_pending_q);
      handshake_a : assert (!write_ready || !read_requests || !u_gold.g_lane[p].u_fifo.w_rst_n ||
                            !u_gold.g_lane[p].u_fifo.r_rst_n);
      assert (!open_q || (lane_reset_age_q <= 3'd3) || (write_ready && !read_requests));
    end
  end
`endif

`ifndef GOLD_ONLY
  // Every register but the torn flag is equal in both copies, and the
  // mutant's flag stays clear. These make the equal outputs inductive.
  always_comb begin
    mutant_torn_clear_a : assert (!u_mutant.u_core.torn_q);
    same_buffer_a : assert ((u_gold.u_core.buf_wr_q == u_mutant.u_core.buf_wr_q) &&
                            (u_gold.u_core.buf_rd_q == u_mutant.u_core.buf_rd_q) &&
                            (u_gold.u_core.buf_count_q == u_mutant.u_core.buf_count_q));
    same_columns_a : assert ((u_gold.u_core.lane_used_q == u_mutant.u_core.lane_used_q) &&
                             (u_gold.u_core.lane_logical_q == u_mutant.u_core.lane_logical_q) &&
                             (u_gold.u_core.col_q == u_mutant.u_core.col_q) &&
                             (u_gold.u_core.budget_q == u_mutant.u_core.budget_q) &&
                             (u_gold.u_core.in_flit_q == u_mutant.u_core.in_flit_q));
    same_phy_a : assert ((u_gold.phy_tx_valid_o == u_mutant.phy_tx_valid_o) &&
                         (u_gold.phy_tx_data_o == u_mutant.phy_tx_data_o));
    for (int b = 0; b < TX_BUF_BEATS; b++) begin
      assert (u_gold.u_core.buf_data_q[b] == u_mutant.u_core.buf_data_q[b]);
    end
  end

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_same_fifo
    always_comb begin
      assert ((u_gold.g_lane[p].u_fifo.w_state_q == u_mutant.g_lane[p].u_fifo.w_state_q) &&
              (u_gold.g_lane[p].u_fifo.w_pending_q == u_mutant.g_lane[p].u_fifo.w_pending_q) &&
              (u_gold.g_lane[p].u_fifo.w_ack_q == u_mutant.g_lane[p].u_fifo.w_ack_q) &&
              (u_gold.g_lane[p].u_fifo.w_zero_q == u_mutant.g_lane[p].u_fifo.w_zero_q) &&
              (u_gold.g_lane[p].u_fifo.wbin_q == u_mutant.g_lane[p].u_fifo.wbin_q) &&
              (u_gold.g_lane[p].u_fifo.wgray_q == u_mutant.g_lane[p].u_fifo.wgray_q));
      assert ((u_gold.g_lane[p].u_fifo.r_state_q == u_mutant.g_lane[p].u_fifo.r_state_q) &&
              (u_gold.g_lane[p].u_fifo.r_pending_q == u_mutant.g_lane[p].u_fifo.r_pending_q) &&
              (u_gold.g_lane[p].u_fifo.r_ack_q == u_mutant.g_lane[p].u_fifo.r_ack_q) &&
              (u_gold.g_lane[p].u_fifo.r_zero_q == u_mutant.g_lane[p].u_fifo.r_zero_q) &&
              (u_gold.g_lane[p].u_fifo.rbin_q == u_mutant.g_lane[p].u_fifo.rbin_q) &&
              (u_gold.g_lane[p].u_fifo.rgray_q == u_mutant.g_lane[p].u_fifo.rgray_q));
      assert ((u_gold.g_lane[p].u_fifo.u_to_write_sync.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_to_write_sync.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_to_write_sync.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_to_write_sync.sync_q) &&
              (u_gold.g_lane[p].u_fifo.u_to_read_sync.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_to_read_sync.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_to_read_sync.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_to_read_sync.sync_q));
      assert ((u_gold.g_lane[p].u_fifo.u_read_rst_in_w.u_sync.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_read_rst_in_w.u_sync.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_read_rst_in_w.u_sync.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_read_rst_in_w.u_sync.sync_q) &&
              (u_gold.g_lane[p].u_fifo.u_write_rst_in_r.u_sync.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_write_rst_in_r.u_sync.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_write_rst_in_r.u_sync.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_write_rst_in_r.u_sync.sync_q));
      assert ((u_gold.g_lane[p].u_fifo.u_read_rst_retime_w.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_read_rst_retime_w.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_read_rst_retime_w.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_read_rst_retime_w.sync_q) &&
              (u_gold.g_lane[p].u_fifo.u_write_rst_retime_r.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_write_rst_retime_r.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_write_rst_retime_r.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_write_rst_retime_r.sync_q));
      assert ((u_gold.g_lane[p].u_fifo.u_write_pointer_rst.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_write_pointer_rst.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_write_pointer_rst.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_write_pointer_rst.sync_q) &&
              (u_gold.g_lane[p].u_fifo.u_read_pointer_rst.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_read_pointer_rst.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_read_pointer_rst.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_read_pointer_rst.sync_q) &&
              (u_gold.g_lane[p].u_fifo.u_write_pointer_live.u_sync.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_write_pointer_live.u_sync.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_write_pointer_live.u_sync.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_write_pointer_live.u_sync.sync_q) &&
              (u_gold.g_lane[p].u_fifo.u_read_pointer_live.u_sync.meta_q ==
               u_mutant.g_lane[p].u_fifo.u_read_pointer_live.u_sync.meta_q) &&
              (u_gold.g_lane[p].u_fifo.u_read_pointer_live.u_sync.sync_q ==
               u_mutant.g_lane[p].u_fifo.u_read_pointer_live.u_sync.sync_q));
      for (int e = 0; e < 16; e++) begin
        assert (u_gold.g_lane[p].u_fifo.mem[e] == u_mutant.g_lane[p].u_fifo.mem[e]);
      end
    end
  end
`endif

`ifndef GOLD_ONLY
  // Equal outputs at every step, data where it is valid
  always_comb begin
    room_equal_a : assert (room_gold == room_mutant);
    train_ready_equal_a : assert (train_ready_gold == train_ready_mutant);
    valid_equal_a : assert (valid_gold == valid_mutant);
    for (int p = 0; p < MAX_LANES; p++) begin
      if (valid_gold[p]) begin
        assert (data_gold[p] == data_mutant[p]);
      end
    end
  end
`endif

endmodule
