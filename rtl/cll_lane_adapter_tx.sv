// Transmit lane adapter. Beats are held in an input buffer of TX_FLIT_CREDITS
// flits and moved whole flits at a time into one asynchronous FIFO per physical
// lane, one column of lane words per core cycle, striped at the link width and
// placed on the physical lanes through the transmit lane map. Every column
// writes every lane FIFO, with a send bit that is clear on lanes outside the
// width, so the lane side pops all FIFOs in lockstep without knowing the width.

`include "cll_assert.svh"

module cll_lane_adapter_tx
  import cll_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 16,
    // A flit or training column is written only while the lane FIFO holds fewer
    // words than this. The core sees the fill up to three lane words late
    // (read pointer synchronizer) and a new word reaches the PHY up to two lane
    // words after it is written, so five words keep the PHY busy and the sixth
    // is margin. The figure is in lane words, so it holds at every width and
    // stands for 3 flits at x4, 1.5 at x2 and 0.75 at x1.
    parameter int unsigned FILL_THRESHOLD = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lane_clk_i,
    input logic lane_rst_ni,

    input cll_link_ctrl_t link_ctrl_i,

    // Flit beats from the FEC encoder
    input  logic      beat_valid_i,
    input  cll_beat_t beat_i,
    output logic      flit_credit_o,

    // Training columns from the LTSSM
    input  logic                             train_mode_i,
    input  logic [MAX_LANES-1:0][LANE_W-1:0] train_word_i,
    output logic                             train_ready_o,

    // PHY, lane clock
    output logic [MAX_LANES-1:0][LANE_W-1:0] phy_tx_data_o,
    output logic [MAX_LANES-1:0]             phy_tx_valid_o
);

  localparam int unsigned BUF_BEATS = TX_FLIT_CREDITS * BEATS_PER_FLIT;
  localparam int unsigned BUF_IDX_W = (BUF_BEATS > 1) ? $clog2(BUF_BEATS) : 1;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned FIFO_W = LANE_W + 1;

  typedef logic [BUF_IDX_W-1:0] buf_idx_t;

  function automatic buf_idx_t buf_next(buf_idx_t idx);
    return (32'(idx) == BUF_BEATS - 1) ? '0 : idx + 1'b1;
  endfunction

  // Input buffer. A beat that finds the buffer empty can be written to the
  // lane FIFOs in the cycle it arrives, and a flit starts moving with its first
  // beat, to keep the credit loop through the transmit pipeline short.
  logic [BEAT_BITS-1:0] buf_data_q[BUF_BEATS];
  logic [BUF_BEATS-1:0] buf_last_q;
  buf_idx_t buf_wr_q;
  buf_idx_t buf_rd_q;
  logic [BUF_CNT_W-1:0] buf_count_q;

  logic buf_empty;
  logic buf_push;
  logic buf_store;
  logic buf_take;
  logic head_valid;
  logic head_last;
  logic [BEAT_BITS-1:0] head_data;
  logic beat_done;
  logic flit_done;

  assign buf_empty  = (buf_count_q == '0);
  assign buf_push   = beat_valid_i && !link_ctrl_i.flush;
  assign head_valid = !buf_empty || buf_push;
  assign head_last  = buf_empty ? beat_i.last : buf_last_q[buf_rd_q];
  assign head_data  = buf_empty ? beat_i.data : buf_data_q[buf_rd_q];
  assign buf_store  = buf_push && !(buf_empty && beat_done);
  assign buf_take   = beat_done && !buf_empty;

  always_ff @(posedge clk_i) begin
    if (buf_store) begin
      buf_data_q[buf_wr_q] <= beat_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_last_q  <= '0;
      buf_wr_q    <= '0;
      buf_rd_q    <= '0;
      buf_count_q <= '0;
    end else if (link_ctrl_i.flush) begin
      buf_wr_q    <= '0;
      buf_rd_q    <= '0;
      buf_count_q <= '0;
    end else begin
      if (buf_store) begin
        buf_last_q[buf_wr_q] <= beat_i.last;
        buf_wr_q <= buf_next(buf_wr_q);
      end
      if (buf_take) begin
        buf_rd_q <= buf_next(buf_rd_q);
      end
      buf_count_q <= buf_count_q + BUF_CNT_W'(buf_store) - BUF_CNT_W'(buf_take);
    end
  end

  // Physical lane roles at the current width
  localparam int unsigned COL_W = LANE_IDX_W + 1;

  logic [MAX_LANES-1:0] lane_used_q;
  logic [MAX_LANES-1:0][LANE_IDX_W-1:0] lane_logical_q;
  logic [COL_W-1:0] cols_per_beat;

  assign cols_per_beat = COL_W'(MAX_LANES >> link_ctrl_i.width_log2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_used_q    <= '0;
      lane_logical_q <= '0;
    end else begin
      for (int p = 0; p < MAX_LANES; p++) begin
        lane_used_q[p]    <= 1'b0;
        lane_logical_q[p] <= '0;
        for (int l = 0; l < MAX_LANES; l++) begin
          if ((l < (1 << link_ctrl_i.width_log2)) && (32'(link_ctrl_i.tx_lane_map[l]) == p)) begin
            lane_used_q[p]    <= 1'b1;
            lane_logical_q[p] <= LANE_IDX_W'(l);
          end
        end
      end
    end
  end

  // Column mover
  logic [MAX_LANES-1:0] fifo_wready;
  logic [MAX_LANES-1:0][FIFO_PTR_W-1:0] fifo_wfill;
  logic fifo_room;
  logic fifo_below;
  logic moving_q;
  logic [COL_W-1:0] col_q;
  logic train_write;
  logic flit_write;
  logic col_write;
  logic last_col;
  logic [MAX_LANES-1:0][FIFO_W-1:0] col_data;

  assign fifo_room = &fifo_wready;

  always_comb begin
    fifo_below = 1'b1;
    for (int p = 0; p < MAX_LANES; p++) begin
      fifo_below &= fifo_wfill[p] < FIFO_PTR_W'(FILL_THRESHOLD);
    end
  end

  assign train_write = train_mode_i && fifo_room && fifo_below && !link_ctrl_i.flush;
  assign flit_write = !train_mode_i && fifo_room && !link_ctrl_i.flush && head_valid &&
      (moving_q || fifo_below);
  assign col_write = train_write || flit_write;

  assign last_col = (col_q == cols_per_beat - 1'b1);
  assign beat_done = flit_write && last_col;
  assign flit_done = beat_done && head_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moving_q <= 1'b0;
      col_q    <= '0;
    end else if (link_ctrl_i.flush) begin
      moving_q <= 1'b0;
      col_q    <= '0;
    end else if (flit_write) begin
      moving_q <= !flit_done;
      col_q    <= last_col ? '0 : col_q + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < MAX_LANES; p++) begin
      logic [LANE_IDX_W-1:0] segment;
      segment = LANE_IDX_W'((col_q << link_ctrl_i.width_log2) + COL_W'(lane_logical_q[p]));
      if (train_mode_i) begin
        // Lanes the LTSSM keeps silent carry a word without the sync pattern
        col_data[p] = {train_word_i[p][63:0] == TS_SYNC, train_word_i[p]};
      end else begin
        col_data[p] = {lane_used_q[p], head_data[LANE_W*segment+:LANE_W]};
      end
    end
  end

  assign train_ready_o = train_write;
  assign flit_credit_o = flit_done;

  // Lane FIFOs
  logic [MAX_LANES-1:0] fifo_rvalid;
  logic [MAX_LANES-1:0][FIFO_W-1:0] fifo_rdata;
  logic lane_pop;

  for (genvar p = 0; p < MAX_LANES; p++) begin : g_lane
    cll_async_fifo #(
        .WIDTH(FIFO_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .wclk_i  (clk_i),
        .wrst_ni (rst_ni),
        .wflush_i(link_ctrl_i.flush),
        .wvalid_i(col_write),
        .wdata_i (col_data[p]),
        .wready_o(fifo_wready[p]),
        .wfill_o (fifo_wfill[p]),
        .rclk_i  (lane_clk_i),
        .rrst_ni (lane_rst_ni),
        .rflush_i(1'b0),
        .rvalid_o(fifo_rvalid[p]),
        .rdata_o (fifo_rdata[p]),
        .rready_i(lane_pop)
    );
  end

  // Lane side, all lanes in lockstep
  assign lane_pop = &fifo_rvalid;

  always_ff @(posedge lane_clk_i or negedge lane_rst_ni) begin
    if (!lane_rst_ni) begin
      phy_tx_valid_o <= '0;
    end else begin
      for (int p = 0; p < MAX_LANES; p++) begin
        phy_tx_valid_o[p] <= lane_pop && fifo_rdata[p][LANE_W];
      end
    end
  end

  always_ff @(posedge lane_clk_i) begin
    for (int p = 0; p < MAX_LANES; p++) begin
      if (lane_pop && fifo_rdata[p][LANE_W]) begin
        phy_tx_data_o[p] <= fifo_rdata[p][LANE_W-1:0];
      end
    end
  end

  // Flit framing seen at the input
  logic in_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flit_q <= 1'b0;
    end else if (link_ctrl_i.flush) begin
      in_flit_q <= 1'b0;
    end else if (beat_valid_i) begin
      in_flit_q <= !beat_i.last;
    end
  end

  logic unused_ctrl;
  assign unused_ctrl = ^{
    link_ctrl_i.active,
    link_ctrl_i.resume,
    link_ctrl_i.resume_seq,
    link_ctrl_i.partner_fresh,
    link_ctrl_i.rx_lane_map
  };

  // Checks
  `CLL_ASSERT(beat_first_in_order_a, !beat_valid_i || (beat_i.first == !in_flit_q), clk_i, rst_ni)
  `CLL_ASSERT_NEVER(buf_overflow_a, buf_store && (32'(buf_count_q) == BUF_BEATS) && !buf_take,
                    clk_i, rst_ni)
  `CLL_ASSERT(width_in_range_a, (1 << link_ctrl_i.width_log2) <= MAX_LANES, clk_i, rst_ni)
  `CLL_ASSERT_NEVER(write_without_room_a, col_write && !fifo_room, clk_i, rst_ni)
  `CLL_ASSERT_KNOWN(credit_known_a, flit_credit_o, clk_i, rst_ni)

endmodule
