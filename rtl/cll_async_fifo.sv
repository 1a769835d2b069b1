// Asynchronous FIFO with Gray-coded pointers and a two-sided clear.
// Either side can request a clear with a flush, and a reset of either side
// resets the handshake and synchronizers of both halves and raises both
// requests. A request is acknowledged by the other side once it has zeroed its
// pointer, and neither side moves data until the four-phase handshake has
// finished, so both ends restart empty. A reset reaches the Gray pointers two
// or three own clock edges late, and a flush zeroes them at the second edge of
// the hold, so the other half always sees the request before the pointer jumps.

`include "cll_assert.svh"

module cll_async_fifo #(
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned ADDR_W = $clog2(DEPTH),
    parameter int unsigned PTR_W  = ADDR_W + 1
) (
    // Write side
    input  logic             wclk_i,
    input  logic             wrst_ni,
    input  logic             wflush_i,
    input  logic             wvalid_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic             wready_o,
    output logic [PTR_W-1:0] wfill_o,

    // Read side
    input  logic             rclk_i,
    input  logic             rrst_ni,
    input  logic             rflush_i,
    output logic             rvalid_o,
    output logic [WIDTH-1:0] rdata_o,
    input  logic             rready_i
);

  typedef enum logic [1:0] {
    CLEAR_IDLE,
    CLEAR_REQ,
    CLEAR_DROP
  } clear_state_e;

  function automatic logic [PTR_W-1:0] bin_to_gray(logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [WIDTH-1:0] mem[DEPTH];

  // A reset of the other side, seen on this side's clock. The first stage
  // catches a reset shorter than our clock period, and the second retimes
  // both its edges, because logic of this domain that our reset does not
  // reach reads the outputs of this half.
  logic w_peer_rst_caught_n;
  logic r_peer_rst_caught_n;
  logic w_peer_rst_n;
  logic r_peer_rst_n;
  logic w_rst_n;
  logic r_rst_n;

  cll_rst_sync u_read_rst_in_w (
      .clk_i (wclk_i),
      .rst_ni(rrst_ni),
      .rst_no(w_peer_rst_caught_n)
  );

  cll_sync #(
      .WIDTH(1)
  ) u_read_rst_retime_w (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   (w_peer_rst_caught_n),
      .q_o   (w_peer_rst_n)
  );

  cll_rst_sync u_write_rst_in_r (
      .clk_i (rclk_i),
      .rst_ni(wrst_ni),
      .rst_no(r_peer_rst_caught_n)
  );

  cll_sync #(
      .WIDTH(1)
  ) u_write_rst_retime_r (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (r_peer_rst_caught_n),
      .q_o   (r_peer_rst_n)
  );

  assign w_rst_n = wrst_ni && w_peer_rst_n;
  assign r_rst_n = rrst_ni && r_peer_rst_n;

  // Cross-domain handshake and pointer signals
  logic w_req;
  logic w_ack_q;
  logic r_req;
  logic r_ack_q;
  logic [PTR_W-1:0] wgray_q;
  logic [PTR_W-1:0] rgray_q;

  logic r_req_in_w;
  logic r_ack_in_w;
  logic [PTR_W-1:0] rgray_in_w;
  logic w_req_in_r;
  logic w_ack_in_r;
  logic [PTR_W-1:0] wgray_in_r;

  cll_sync #(
      .WIDTH(PTR_W + 2)
  ) u_to_write_sync (
      .clk_i (wclk_i),
      .rst_ni(w_rst_n),
      .d_i   ({r_req, r_ack_q, rgray_q}),
      .q_o   ({r_req_in_w, r_ack_in_w, rgray_in_w})
  );

  cll_sync #(
      .WIDTH(PTR_W + 2)
  ) u_to_read_sync (
      .clk_i (rclk_i),
      .rst_ni(r_rst_n),
      .d_i   ({w_req, w_ack_q, wgray_q}),
      .q_o   ({w_req_in_r, w_ack_in_r, wgray_in_r})
  );

  // Write side clear
  clear_state_e w_state_q;
  clear_state_e w_state_d;
  logic w_pending_q;
  logic w_pending_d;
  logic w_hold;

  always_comb begin
    w_state_d   = w_state_q;
    w_pending_d = w_pending_q;
    unique case (w_state_q)
      CLEAR_IDLE: begin
        if (wflush_i) begin
          w_state_d = CLEAR_REQ;
        end
      end
      CLEAR_REQ: begin
        if (r_ack_in_w && (wgray_q == '0)) begin
          w_state_d = CLEAR_DROP;
        end
      end
      CLEAR_DROP: begin
        if (!r_ack_in_w) begin
          w_state_d   = (w_pending_q || wflush_i) ? CLEAR_REQ : CLEAR_IDLE;
          w_pending_d = 1'b0;
        end else if (wflush_i) begin
          w_pending_d = 1'b1;
        end
      end
      default: w_state_d = CLEAR_REQ;
    endcase
  end

  assign w_req  = (w_state_q == CLEAR_REQ);
  assign w_hold = (w_state_q != CLEAR_IDLE) || r_req_in_w || w_ack_q;

  // Write pointer
  logic w_zero_q;
  logic [PTR_W-1:0] wbin_q;
  logic [PTR_W-1:0] wbin_d;
  logic [PTR_W-1:0] wgray_d;
  logic [PTR_W-1:0] wfill;
  logic wfull;
  logic wpush;

  assign wfill = wbin_q - gray_to_bin(rgray_in_w);
  assign wfull = wfill[PTR_W-1];
  assign wready_o = !w_hold && !w_zero_q && !wfull;
  assign wpush = wvalid_i && wready_o;
  assign wfill_o = (w_hold || w_zero_q) ? '0 : wfill;

  always_comb begin
    wbin_d  = wbin_q;
    wgray_d = wgray_q;
    if (w_zero_q) begin
      wbin_d  = '0;
      wgray_d = '0;
    end else if (wpush) begin
      wbin_d  = wbin_q + 1'b1;
      wgray_d = bin_to_gray(wbin_d);
    end
  end

  always_ff @(posedge wclk_i or negedge w_rst_n) begin
    if (!w_rst_n) begin
      w_state_q   <= CLEAR_REQ;
      w_pending_q <= 1'b0;
      w_ack_q     <= 1'b0;
      w_zero_q    <= 1'b0;
    end else begin
      w_state_q   <= w_state_d;
      w_pending_q <= w_pending_d;
      w_ack_q     <= r_req_in_w && (wgray_q == '0);
      w_zero_q    <= w_hold;
    end
  end

  // A reset raises our request at any phase of our clock, and a pointer
  // cleared in the same instant could reach the other half ahead of it. We
  // reset the pointers two of our edges later, once the request has been
  // stable for at least a whole period. The delay samples a reset synchronizer
  // rather than the reset itself, so the design's reset tree drives no data pin.
  logic w_live_n;
  logic w_pointer_rst_n;

  cll_rst_sync u_write_pointer_live (
      .clk_i (wclk_i),
      .rst_ni(w_rst_n),
      .rst_no(w_live_n)
  );

  cll_sync #(
      .WIDTH(1)
  ) u_write_pointer_rst (
      .clk_i (wclk_i),
      .rst_ni(1'b1),
      .d_i   (w_live_n),
      .q_o   (w_pointer_rst_n)
  );

  always_ff @(posedge wclk_i or negedge w_pointer_rst_n) begin
    if (!w_pointer_rst_n) begin
      wbin_q  <= '0;
      wgray_q <= '0;
    end else begin
      wbin_q  <= wbin_d;
      wgray_q <= wgray_d;
    end
  end

  always_ff @(posedge wclk_i) begin
    if (wpush) begin
      mem[wbin_q[ADDR_W-1:0]] <= wdata_i;
    end
  end

  // Read side clear
  clear_state_e r_state_q;
  clear_state_e r_state_d;
  logic r_pending_q;
  logic r_pending_d;
  logic r_hold;

  always_comb begin
    r_state_d   = r_state_q;
    r_pending_d = r_pending_q;
    unique case (r_state_q)
      CLEAR_IDLE: begin
        if (rflush_i) begin
          r_state_d = CLEAR_REQ;
        end
      end
      CLEAR_REQ: begin
        if (w_ack_in_r && (rgray_q == '0)) begin
          r_state_d = CLEAR_DROP;
        end
      end
      CLEAR_DROP: begin
        if (!w_ack_in_r) begin
          r_state_d   = (r_pending_q || rflush_i) ? CLEAR_REQ : CLEAR_IDLE;
          r_pending_d = 1'b0;
        end else if (rflush_i) begin
          r_pending_d = 1'b1;
        end
      end
      default: r_state_d = CLEAR_REQ;
    endcase
  end

  assign r_req  = (r_state_q == CLEAR_REQ);
  assign r_hold = (r_state_q != CLEAR_IDLE) || w_req_in_r || r_ack_q;

  // Read pointer
  logic r_zero_q;
  logic [PTR_W-1:0] rbin_q;
  logic [PTR_W-1:0] rbin_d;
  logic [PTR_W-1:0] rgray_d;
  logic rempty;
  logic rpop;

  assign rempty = (rgray_q == wgray_in_r);
  assign rvalid_o = !r_hold && !r_zero_q && !rempty;
  assign rpop = rready_i && rvalid_o;
  assign rdata_o = mem[rbin_q[ADDR_W-1:0]];

  always_comb begin
    rbin_d  = rbin_q;
    rgray_d = rgray_q;
    if (r_zero_q) begin
      rbin_d  = '0;
      rgray_d = '0;
    end else if (rpop) begin
      rbin_d  = rbin_q + 1'b1;
      rgray_d = bin_to_gray(rbin_d);
    end
  end

  always_ff @(posedge rclk_i or negedge r_rst_n) begin
    if (!r_rst_n) begin
      r_state_q   <= CLEAR_REQ;
      r_pending_q <= 1'b0;
      r_ack_q     <= 1'b0;
      r_zero_q    <= 1'b0;
    end else begin
      r_state_q   <= r_state_d;
      r_pending_q <= r_pending_d;
      r_ack_q     <= w_req_in_r && (rgray_q == '0);
      r_zero_q    <= r_hold;
    end
  end

  // Pointer reset two edges late, as on the write side
  logic r_live_n;
  logic r_pointer_rst_n;

  cll_rst_sync u_read_pointer_live (
      .clk_i (rclk_i),
      .rst_ni(r_rst_n),
      .rst_no(r_live_n)
  );

  cll_sync #(
      .WIDTH(1)
  ) u_read_pointer_rst (
      .clk_i (rclk_i),
      .rst_ni(1'b1),
      .d_i   (r_live_n),
      .q_o   (r_pointer_rst_n)
  );

  always_ff @(posedge rclk_i or negedge r_pointer_rst_n) begin
    if (!r_pointer_rst_n) begin
      rbin_q  <= '0;
      rgray_q <= '0;
    end else begin
      rbin_q  <= rbin_d;
      rgray_q <= rgray_d;
    end
  end

  // Checks also follow the reset inputs. A reset synchronizer that starts in
  // reset without a falling edge keeps its random simulation value until its
  // first clock edge.
  logic w_check_n;
  logic r_check_n;

  assign w_check_n = w_rst_n && rrst_ni;
  assign r_check_n = r_rst_n && wrst_ni;

  `CLL_ASSERT_INIT(depth_pow2_a, (DEPTH >= 4) && ((DEPTH & (DEPTH - 1)) == 0))
  `CLL_ASSERT_NEVER(write_overflow_a, wvalid_i && !w_hold && wfull, wclk_i, w_check_n)
  `CLL_ASSERT_NEVER(read_underflow_a, rready_i && !rvalid_o, rclk_i, r_check_n)
  `CLL_ASSERT(fill_in_range_a, w_hold || (wfill <= PTR_W'(DEPTH)), wclk_i, w_check_n)
  `CLL_ASSERT(ack_only_when_empty_w_a, !w_ack_q || (wgray_q == '0), wclk_i, w_check_n)
  `CLL_ASSERT(ack_only_when_empty_r_a, !r_ack_q || (rgray_q == '0), rclk_i, r_check_n)

  // The pointer reset ends before the handshake lets data move
  `CLL_ASSERT_NEVER(push_in_pointer_reset_a, wpush && !w_pointer_rst_n, wclk_i, w_check_n)
  `CLL_ASSERT_NEVER(pop_in_pointer_reset_a, rpop && !r_pointer_rst_n, rclk_i, r_check_n)

  // Pointer moves: one Gray step, or a zeroing one edge into a hold
  `CLL_ASSERT(gray_step_w_a, w_zero_q || ($countones(wgray_d ^ wgray_q) <= 1), wclk_i, w_check_n)
  `CLL_ASSERT(gray_step_r_a, r_zero_q || ($countones(rgray_d ^ rgray_q) <= 1), rclk_i, r_check_n)
  `CLL_ASSERT(gray_matches_bin_w_a, wgray_q == bin_to_gray(wbin_q), wclk_i, w_check_n && !w_hold)
  `CLL_ASSERT(gray_matches_bin_r_a, rgray_q == bin_to_gray(rbin_q), rclk_i, r_check_n && !r_hold)

  // A request is withdrawn, and a hold ends, only with our pointer at zero
  `CLL_ASSERT(request_ends_empty_w_a, !w_req || (w_state_d == CLEAR_REQ) || (wgray_q == '0),
              wclk_i, w_check_n)
  `CLL_ASSERT(request_ends_empty_r_a, !r_req || (r_state_d == CLEAR_REQ) || (rgray_q == '0),
              rclk_i, r_check_n)
  `CLL_ASSERT(hold_ends_empty_w_a, w_hold || !w_zero_q || (wbin_q == '0), wclk_i, w_check_n)
  `CLL_ASSERT(hold_ends_empty_r_a, r_hold || !r_zero_q || (rbin_q == '0), rclk_i, r_check_n)

endmodule
