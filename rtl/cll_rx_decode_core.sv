// Receive decode core, the decode section's own logic around its two CRC
// checkers and its FEC decoder. Raw beats wait in a beat buffer while the
// syndromes and the raw CRC are folded in alongside, so a clean flit can leave
// two cycles after its last beat, and a flit with errors waits for its
// correction. We check the corrected CRC by sending the error pattern alone
// through the unseeded checker, which works because the CRC is linear. Flits
// leave in arrival order with the correction applied on the way out, and a flush
// lets a flit that has started to leave finish, because the reorder engine may
// already have passed its first beats on.

`include "cll_assert.svh"

module cll_rx_decode_core
  import cll_pkg::*;
  import cll_gf_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          beat_valid_i,
    input  cll_beat_t                     beat_i,
    input  logic                          beat_train_seen_i,
    input  logic                          beat_train_all_i,
    output logic                          out_valid_o,
    output cll_rx_beat_t                  out_o,
    output logic                          out_train_all_o,
    output cll_dec_events_t               events_o,
    input  logic              [CRC_W-1:0] crc_raw_residue_i,
    input  logic                          syn_valid_i,
    input  logic                          syn_clean_i,
    output logic              [TAG_W-1:0] tag_o,
    input  logic                          fix_valid_i,
    input  logic              [TAG_W-1:0] fix_tag_i,
    input  cll_fec_flit_fix_t             fix_i,
    input  logic                          fix_uncorrectable_i,
    input  logic              [      3:0] fix_symbols_i,
    output logic                          pass_valid_o,
    output cll_beat_t                     pass_beat_o,
    input  logic                          fix_crc_done_i,
    input  logic              [CRC_W-1:0] fix_crc_residue_i
);

  localparam int unsigned BEATS = BEATS_PER_FLIT;
  localparam int unsigned LCW_OFFSET = LCW_BYTE - (BEATS - 1) * BEAT_BYTES;

  // Buffer depths. A flit's last beat leaves at most HOLD_CYCLES after it
  // arrived. Its record is ready FEC_FIX_LATENCY + BEATS + 1 cycles after, and
  // no flit waits longer behind an older one, because last beats are at least
  // BEATS cycles apart and the output drains a beat a cycle. The buffers hold
  // at most the flits that ended in the last HOLD_CYCLES cycles plus one
  // partial flit, whatever the lane rate (13 beats and 5 records at MAX_LANES 4).
  localparam int unsigned HOLD_CYCLES = FEC_FIX_LATENCY + 2 * BEATS;
  localparam int unsigned BUF_BOUND = BEATS * ((HOLD_CYCLES + BEATS - 1) / BEATS) + BEATS - 1;
  localparam int unsigned BUF_DEPTH = 1 << $clog2(BUF_BOUND + 1);
  localparam int unsigned BUF_AW = $clog2(BUF_DEPTH);
  localparam int unsigned REC_BOUND = (HOLD_CYCLES + BEATS - 2) / BEATS;
  localparam int unsigned REC_DEPTH = 1 << $clog2(REC_BOUND + 1);
  localparam int unsigned REC_AW = $clog2(REC_DEPTH);

  // The section sizes the decoder's tag from the same bound
  `CLL_ASSERT_INIT(tag_width_a, TAG_W == REC_AW + CRC_W)

  // Output position, needed by the flush handling of every buffer
  logic [BEAT_IDX_W-1:0] emit_index_q;
  logic mid_flit;
  logic emit_last;
  logic drain;

  assign mid_flit = (emit_index_q != '0);
  assign emit_last = (32'(emit_index_q) == BEATS - 1);
  assign drain = flush_i && mid_flit;

  // Flit accumulation
  logic train_now;
  logic train_run_q;
  logic train_flit_q;
  logic all_now;
  logic all_run_q;
  logic all_flit_q;
  cll_lcw_t lcw_raw_q;

  assign train_now = beat_train_seen_i || (!beat_i.first && train_run_q);
  assign all_now   = beat_train_all_i && (beat_i.first || all_run_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_run_q  <= 1'b0;
      train_flit_q <= 1'b0;
      all_run_q    <= 1'b0;
      all_flit_q   <= 1'b0;
      lcw_raw_q    <= '0;
    end else if (beat_valid_i && !flush_i) begin
      train_run_q <= train_now;
      all_run_q   <= all_now;
      if (beat_i.last) begin
        train_flit_q <= train_now;
        all_flit_q   <= all_now;
        lcw_raw_q    <= beat_i.data[8*LCW_OFFSET+:LCW_BITS];
      end
    end
  end

  // Flit decision, the cycle after the last beat
  logic push;
  cll_dec_entry_t push_entry;
  logic [REC_AW:0] rec_wr_q;
  logic [REC_AW:0] rec_rd_q;

  assign push = syn_valid_i && !flush_i;

  always_comb begin
    push_entry.lcw        = lcw_raw_q;
    push_entry.train_seen = train_flit_q;
    push_entry.train_all  = all_flit_q;
    push_entry.crc_fail   = (crc_raw_residue_i != CRC_RESIDUE);
    push_entry.clean      = syn_clean_i;
  end

  // The corrected CRC passes when the pattern's residue equals raw residue + CRC_RESIDUE
  assign tag_o = {rec_wr_q[REC_AW-1:0], crc_raw_residue_i ^ CRC_RESIDUE};

  // Correction check, one error beat a cycle
  logic pass_busy_q;
  logic [BEAT_IDX_W-1:0] pass_index_q;
  logic pass_valid;
  logic [BEAT_IDX_W-1:0] pass_index;
  logic pass_last;
  cll_beat_t pass_beat;

  assign pass_valid = fix_valid_i || pass_busy_q;
  assign pass_index = pass_busy_q ? pass_index_q : '0;
  assign pass_last  = (32'(pass_index) == BEATS - 1);

  cll_fec_err_beat u_pass_error (
      .fix_i       (fix_i),
      .beat_index_i(pass_index),
      .error_o     (pass_beat.data)
  );

  assign pass_beat.first = (pass_index == '0);
  assign pass_beat.last  = pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_busy_q  <= 1'b0;
      pass_index_q <= '0;
    end else if (flush_i) begin
      pass_busy_q  <= 1'b0;
      pass_index_q <= '0;
    end else if (pass_valid) begin
      pass_busy_q  <= !pass_last;
      pass_index_q <= pass_last ? '0 : pass_index + 1'b1;
    end
  end

  assign pass_valid_o = pass_valid;
  assign pass_beat_o  = pass_beat;

  // The decoder's outputs change with its next flit, so keep what completion needs
  logic [REC_AW-1:0] done_index_q;
  logic [CRC_W-1:0] done_target_q;
  cll_dec_result_t done_result_q;
  logic complete;
  logic [REC_AW-1:0] complete_index;
  cll_dec_result_t complete_result;

  always_ff @(posedge clk_i) begin
    if (pass_valid && pass_last) begin
      done_index_q                <= fix_tag_i[CRC_W+:REC_AW];
      done_target_q               <= fix_tag_i[CRC_W-1:0];
      done_result_q.crc_fail      <= 1'b0;
      done_result_q.uncorrectable <= fix_uncorrectable_i;
      done_result_q.symbols       <= fix_symbols_i;
      done_result_q.fix           <= fix_i;
    end
  end

  assign complete = fix_crc_done_i && !flush_i;
  assign complete_index = done_index_q;

  // An uncorrectable flit counts once, as uncorrectable
  always_comb begin
    complete_result = done_result_q;
    complete_result.crc_fail = !done_result_q.uncorrectable && (fix_crc_residue_i != done_target_q);
  end

  // Flit records in arrival order, an empty queue passing a clean flit through
  cll_dec_entry_t entry_q[REC_DEPTH];
  cll_dec_result_t result_q[REC_DEPTH];
  logic [REC_DEPTH-1:0] ready_q;
  logic rec_empty;
  logic pop;
  logic store;
  logic [REC_AW-1:0] rec_wr_index;
  logic [REC_AW-1:0] rec_rd_index;

  assign rec_empty = (rec_wr_q == rec_rd_q);
  assign store = push && !(rec_empty && pop);
  assign rec_wr_index = rec_wr_q[REC_AW-1:0];
  assign rec_rd_index = rec_rd_q[REC_AW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_wr_q <= '0;
      rec_rd_q <= '0;
      ready_q  <= '0;
    end else if (flush_i) begin
      rec_wr_q <= rec_rd_q + {{REC_AW{1'b0}}, drain};
      rec_rd_q <= rec_rd_q + {{REC_AW{1'b0}}, pop};
      ready_q  <= '0;
    end else begin
      if (store) begin
        rec_wr_q <= rec_wr_q + 1'b1;
        ready_q[rec_wr_index] <= push_entry.clean;
      end
      if (pop && !rec_empty) begin
        rec_rd_q <= rec_rd_q + 1'b1;
        ready_q[rec_rd_index] <= 1'b0;
      end
      if (complete) begin
        ready_q[complete_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      entry_q[rec_wr_index] <= push_entry;
    end
    if (complete) begin
      result_q[complete_index] <= complete_result;
    end
  end

  // Head flit
  cll_dec_entry_t head_entry;
  cll_dec_result_t head_result;
  logic head_ready;
  cll_fec_flit_fix_t head_fix;
  logic head_crc_fail;
  logic head_uncorrectable;
  logic [3:0] head_symbols;

  assign head_entry = rec_empty ? push_entry : entry_q[rec_rd_index];
  assign head_result = result_q[rec_rd_index];
  assign head_ready = rec_empty ? (push && push_entry.clean) : ready_q[rec_rd_index];
  assign head_fix = head_entry.clean ? '0 : head_result.fix;
  assign head_crc_fail = head_entry.clean ? head_entry.crc_fail : head_result.crc_fail;
  assign head_uncorrectable = !head_entry.clean && head_result.uncorrectable;
  assign head_symbols = head_entry.clean ? 4'd0 : head_result.symbols;

  // Beat buffer, read one cycle ahead of the output
  logic buf_we;
  logic buf_re;
  logic emit;
  logic [BUF_AW:0] buf_wr_q;
  logic [BUF_AW:0] buf_rd_q;
  logic [BUF_AW:0] buf_rd_next;
  logic [BUF_AW:0] buf_drain_end;
  logic [BEAT_BITS-1:0] buf_rdata;
  logic read_valid_q;
  logic head_beat_valid;
  logic [BEAT_BITS-1:0] head_beat;
  logic head_ready_unflushed;
  logic read_emit;
  logic [BUF_AW:0] read_next;
  logic [BUF_AW:0] buf_count_q;
  logic buf_empty;
  logic buf_single;

  assign buf_we = beat_valid_i && !flush_i;
  assign buf_rd_next = buf_rd_q + {{BUF_AW{1'b0}}, emit};
  assign buf_drain_end = buf_rd_q + (BUF_AW + 1)'(BEATS) - (BUF_AW + 1)'(emit_index_q);

  // The read port leaves flush_i out, so the flush net and the macro enable
  // net are never in series. A read in a flush cycle that the flush would have
  // stopped is dropped by read_valid_q, and nothing is written in that cycle.
  // The enable is taken from a beat count rather than from buf_wr_q, because
  // each pointer bit already drives an address pin of every macro.
  assign head_ready_unflushed = rec_empty ? (syn_valid_i && syn_clean_i) : ready_q[rec_rd_index];
  assign read_emit = head_beat_valid && (mid_flit || head_ready_unflushed);
  assign read_next = buf_rd_q + {{BUF_AW{1'b0}}, read_emit};
  assign buf_empty = (buf_count_q == '0);
  assign buf_single = (buf_count_q == (BUF_AW + 1)'(1));
  assign buf_re = read_emit ? !buf_single : !buf_empty;

  cll_ram_1r1w #(
      .WIDTH(BEAT_BITS),
      .DEPTH(BUF_DEPTH)
  ) u_beat_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (buf_we),
      .waddr_i(buf_wr_q[BUF_AW-1:0]),
      .wdata_i(beat_i.data),
      .re_i   (buf_re),
      .raddr_i(read_next[BUF_AW-1:0]),
      .rdata_o(buf_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_q     <= '0;
      buf_rd_q     <= '0;
      buf_count_q  <= '0;
      read_valid_q <= 1'b0;
    end else if (flush_i) begin
      buf_wr_q     <= drain ? buf_drain_end : buf_rd_q;
      buf_rd_q     <= buf_rd_next;
      buf_count_q  <= drain ? buf_drain_end - buf_rd_next : '0;
      read_valid_q <= drain && !emit_last;
    end else begin
      buf_wr_q     <= buf_wr_q + {{BUF_AW{1'b0}}, buf_we};
      buf_rd_q     <= buf_rd_next;
      buf_count_q  <= buf_count_q + {{BUF_AW{1'b0}}, buf_we} - {{BUF_AW{1'b0}}, emit};
      read_valid_q <= buf_re;
    end
  end

  // With one beat per flit a clean flit leaves the cycle after its beat was
  // written, before the RAM can return it, so that beat is kept in a register
  if (BEATS == 1) begin : g_bypass
    logic bypass_q;
    logic [BEAT_BITS-1:0] bypass_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_q <= 1'b0;
      end else begin
        bypass_q <= buf_we && (emit ? buf_single : buf_empty);
      end
    end

    always_ff @(posedge clk_i) begin
      if (buf_we) begin
        bypass_data_q <= beat_i.data;
      end
    end

    assign head_beat_valid = read_valid_q || bypass_q;
    assign head_beat = bypass_q ? bypass_data_q : buf_rdata;
  end else begin : g_no_bypass
    assign head_beat_valid = read_valid_q;
    assign head_beat = buf_rdata;
  end

  // Output, one beat a cycle, a flit's beats back to back
  logic [BEAT_BITS-1:0] out_error;
  cll_rx_beat_t out_d;
  logic out_valid_q;
  cll_rx_beat_t out_q;
  logic out_train_all_q;
  cll_dec_events_t events_q;

  assign emit = (!flush_i || mid_flit) && head_beat_valid && (mid_flit || head_ready);
  assign pop  = emit && emit_last;

  cll_fec_err_beat u_out_error (
      .fix_i       (head_fix),
      .beat_index_i(emit_index_q),
      .error_o     (out_error)
  );

  always_comb begin
    out_d.first                    = !mid_flit;
    out_d.last                     = emit_last;
    out_d.lcw                      = head_entry.lcw ^ fec_lcw_error(head_fix);
    out_d.status.good              = !head_crc_fail && !head_uncorrectable;
    out_d.status.crc_fail          = head_crc_fail;
    out_d.status.uncorrectable     = head_uncorrectable;
    out_d.status.corrected         = (head_symbols != '0);
    out_d.status.train_seen        = head_entry.train_seen;
    out_d.status.corrected_symbols = 8'(head_symbols);
    out_d.data                     = head_beat ^ out_error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_index_q    <= '0;
      out_valid_q     <= 1'b0;
      out_q           <= '0;
      out_train_all_q <= 1'b0;
      events_q        <= '0;
    end else begin
      out_valid_q <= emit;
      events_q    <= '0;
      if (emit) begin
        emit_index_q    <= emit_last ? '0 : emit_index_q + 1'b1;
        out_q           <= out_d;
        out_train_all_q <= head_entry.train_all;
      end
      if (emit && !mid_flit) begin
        events_q.flit              <= 1'b1;
        events_q.crc_fail          <= head_crc_fail;
        events_q.uncorrectable     <= head_uncorrectable;
        events_q.corrected_symbols <= 8'(head_symbols);
      end
    end
  end

  assign out_valid_o     = out_valid_q;
  assign out_o           = out_q;
  assign out_train_all_o = out_train_all_q;
  assign events_o        = events_q;

  // Input framing
  logic [BEAT_IDX_W-1:0] in_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_index_q <= '0;
    end else if (flush_i) begin
      in_index_q <= '0;
    end else if (beat_valid_i) begin
      in_index_q <= beat_i.last ? '0 : in_index_q + 1'b1;
    end
  end

  `CLL_ASSERT(in_first_framed_a, !beat_valid_i || flush_i || (beat_i.first == (in_index_q == '0)),
              clk_i, rst_ni)
  `CLL_ASSERT(in_last_framed_a,
              !beat_valid_i || flush_i || (beat_i.last == (32'(in_index_q) == BEATS - 1)), clk_i,
              rst_ni)

  // Buffers and pipeline
  `CLL_ASSERT_NEVER(beat_buffer_overflow_a, buf_we && (32'(buf_wr_q - buf_rd_q) == BUF_DEPTH),
                    clk_i, rst_ni)
  `CLL_ASSERT_NEVER(record_overflow_a, store && (32'(rec_wr_q - rec_rd_q) == REC_DEPTH), clk_i,
                    rst_ni)
  `CLL_ASSERT_NEVER(pass_overlap_a, fix_valid_i && pass_busy_q, clk_i, rst_ni)
  `CLL_ASSERT(
      complete_pending_a,
      !complete || (!ready_q[complete_index] && ({1'b0, complete_index - rec_rd_index} < rec_wr_q - rec_rd_q)),
      clk_i, rst_ni)
  `CLL_ASSERT(beat_count_a, buf_count_q == buf_wr_q - buf_rd_q, clk_i, rst_ni)
  `CLL_ASSERT(read_port_follows_a, flush_i || (read_next == buf_rd_next), clk_i, rst_ni)
  `CLL_ASSERT(drain_reads_next_beat_a,
              !(drain && !emit_last) || (buf_re && (read_next == buf_rd_next)), clk_i, rst_ni)
  `CLL_ASSERT(head_beat_ready_a,
              (flush_i && !mid_flit) || !(mid_flit || head_ready) || head_beat_valid, clk_i, rst_ni)

  // Output flits whole, first beat before last
  logic out_in_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_in_flit_q <= 1'b0;
    end else if (out_valid_q) begin
      out_in_flit_q <= !out_q.last;
    end
  end

  `CLL_ASSERT(train_all_is_seen_a, !out_train_all_q || out_q.status.train_seen, clk_i, rst_ni)

  // No flush cuts a flit at the output
  `CLL_ASSERT(out_first_opens_a, !out_valid_q || (out_q.first == !out_in_flit_q), clk_i, rst_ni)
  `CLL_ASSERT(out_beats_back_to_back_a, !out_in_flit_q || out_valid_q, clk_i, rst_ni)
  `CLL_ASSERT(
      out_good_rule_a,
      !out_valid_q || (out_q.status.good == (!out_q.status.crc_fail && !out_q.status.uncorrectable)),
      clk_i, rst_ni)
  `CLL_ASSERT_NEVER(
      out_uncorrectable_alone_a,
      out_valid_q && out_q.status.uncorrectable && (out_q.status.crc_fail || out_q.status.corrected),
      clk_i, rst_ni)
  `CLL_ASSERT_NEVER(event_without_first_a, events_q.flit && !(out_valid_q && out_q.first), clk_i,
                    rst_ni)
  `CLL_ASSERT_KNOWN(out_valid_known_a, out_valid_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Arrival numbers follow each record, so order is checked at the output
  logic [7:0] arrival_q;
  logic [7:0] departure_q;
  logic [7:0] arrival_of_q[REC_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_q   <= '0;
      departure_q <= '0;
    end else if (flush_i) begin
      arrival_q   <= departure_q + 8'(drain);
      departure_q <= departure_q + 8'(pop);
    end else begin
      if (push) begin
        arrival_q <= arrival_q + 1'b1;
      end
      if (pop) begin
        departure_q <= departure_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      arrival_of_q[rec_wr_index] <= arrival_q;
    end
  end

  `CLL_ASSERT(
      out_in_arrival_order_a,
      !pop || (rec_empty ? (arrival_q == departure_q) : (arrival_of_q[rec_rd_index] == departure_q)),
      clk_i, rst_ni)
`endif

endmodule
