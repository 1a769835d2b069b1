// Port-level properties of cll_async_fifo with both clocks free

module cll_async_fifo_props #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned TAG_W = 16
) (
    input logic wclk_i,
    input logic rclk_i,
    input logic wrst_request_ni,
    input logic rrst_request_ni,
    input logic wflush_i,
    input logic rflush_i,
    input logic wvalid_raw_i,
    input logic rready_raw_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam logic [TAG_W-1:0] HALF = TAG_W'(1) << (TAG_W - 1);

  typedef logic [TAG_W-1:0] tag_t;

  // Resets released on their own clock, as cll_link does. Both sides start in
  // reset until their first clock edge.
  logic write_started_q = 1'b0;
  logic read_started_q = 1'b0;
  logic wrst_n;
  logic rrst_n;

  always_ff @(posedge wclk_i) begin
    write_started_q <= 1'b1;
  end

  always_ff @(posedge rclk_i) begin
    read_started_q <= 1'b1;
  end

  // Scenario selection: traffic alone, with flushes, or with flushes and resets
  logic write_reset_request_n;
  logic read_reset_request_n;
  logic write_flush;
  logic read_flush;

`ifdef MIDRUN_RESETS
  // Every reset is held low across at least two edges of each clock, as the
  // interface specification requires of a reset input (8 ns). Each count
  // restarts while its request is low and holds the reset until both reach 2.
  logic [1:0] write_low_w_q = 2'd2;
  logic [1:0] write_low_r_q = 2'd2;
  logic [1:0] read_low_w_q = 2'd2;
  logic [1:0] read_low_r_q = 2'd2;

  always_ff @(posedge wclk_i or negedge wrst_request_ni) begin
    if (!wrst_request_ni) begin
      write_low_w_q <= '0;
    end else if (write_low_w_q != 2'd2) begin
      write_low_w_q <= write_low_w_q + 1'b1;
    end
  end

  always_ff @(posedge rclk_i or negedge wrst_request_ni) begin
    if (!wrst_request_ni) begin
      write_low_r_q <= '0;
    end else if (write_low_r_q != 2'd2) begin
      write_low_r_q <= write_low_r_q + 1'b1;
    end
  end

  always_ff @(posedge wclk_i or negedge rrst_request_ni) begin
    if (!rrst_request_ni) begin
      read_low_w_q <= '0;
    end else if (read_low_w_q != 2'd2) begin
      read_low_w_q <= read_low_w_q + 1'b1;
    end
  end

  always_ff @(posedge rclk_i or negedge rrst_request_ni) begin
    if (!rrst_request_ni) begin
      read_low_r_q <= '0;
    end else if (read_low_r_q != 2'd2) begin
      read_low_r_q <= read_low_r_q + 1'b1;
    end
  end

  assign write_reset_request_n = wrst_request_ni && (write_low_w_q == 2'd2) &&
      (write_low_r_q == 2'd2) && write_started_q;
  assign read_reset_request_n = rrst_request_ni && (read_low_w_q == 2'd2) &&
      (read_low_r_q == 2'd2) && read_started_q;
`else
  assign write_reset_request_n = write_started_q;
  assign read_reset_request_n  = read_started_q;
`endif
`ifdef FLUSHES
  assign write_flush = wflush_i;
  assign read_flush  = rflush_i;
`else
  assign write_flush = 1'b0;
  assign read_flush  = 1'b0;
`endif

  cll_rst_sync u_wrst_sync (
      .clk_i (wclk_i),
      .rst_ni(write_reset_request_n),
      .rst_no(wrst_n)
  );

  cll_rst_sync u_rrst_sync (
      .clk_i (rclk_i),
      .rst_ni(read_reset_request_n),
      .rst_no(rrst_n)
  );

  // Unit under proof
  logic wvalid;
  logic wready;
  logic [PTR_W-1:0] wfill;
  tag_t wdata;
  logic rvalid;
  logic rready;
  tag_t rdata;

  cll_async_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wclk_i  (wclk_i),
      .wrst_ni (wrst_n),
      .wflush_i(write_flush),
      .wvalid_i(wvalid),
      .wdata_i (wdata),
      .wready_o(wready),
      .wfill_o (wfill),
      .rclk_i  (rclk_i),
      .rrst_ni (rrst_n),
      .rflush_i(read_flush),
      .rvalid_o(rvalid),
      .rdata_o (rdata),
      .rready_i(rready)
  );

  // Legal stimulus: never offer a word to a full FIFO, never pop an empty one
  logic push;
  logic pop;

  assign wvalid = wvalid_raw_i && (wfill < PTR_W'(DEPTH));
  assign rready = rready_raw_i && rvalid;
  assign push = wvalid && wready;
  assign pop = rvalid && rready;

  // Write side tracking. Every accepted word carries its own push number.
  tag_t pushes_q = '0;
  tag_t write_epoch_q = '0;
  tag_t write_clear_base_q = '0;
  logic write_reset_mark_q = 1'b1;
  logic write_resumed_q = 1'b0;
  logic write_clear_armed_q = 1'b0;

  assign wdata = pushes_q;

  always_ff @(posedge wclk_i or negedge wrst_n) begin
    if (!wrst_n) begin
      write_reset_mark_q <= 1'b1;
    end else begin
      write_reset_mark_q <= 1'b0;
    end
  end

  // A clear starts with a flush or reset and ends when the side accepts again
  always_ff @(posedge wclk_i) begin
    if (wrst_n && push) begin
      pushes_q <= pushes_q + 1'b1;
    end
    if (write_flush || write_reset_mark_q || !wrst_n) begin
      write_epoch_q <= write_epoch_q + 1'b1;
      write_clear_base_q <= pushes_q + TAG_W'(wrst_n && push);
      write_resumed_q <= 1'b0;
      write_clear_armed_q <= 1'b1;
    end else begin
      if (wready) begin
        write_resumed_q <= 1'b1;
      end
      // Far past the clear an old word would fail the age check, and the
      // tag distance stops being meaningful
      if (pushes_q - write_clear_base_q > HALF / 2) begin
        write_clear_armed_q <= 1'b0;
      end
    end
  end

  // Read side tracking
  tag_t last_tag_q = '0;
  logic popped_q = 1'b0;
  logic read_clear_q = 1'b1;
  tag_t epoch_at_pop_q = '0;
  logic write_settled_at_pop_q = 1'b0;
  tag_t read_clear_base_q = '0;
  logic read_clear_armed_q = 1'b0;
  logic read_reset_mark_q = 1'b1;
  logic [3:0] wait_q = '0;

  always_ff @(posedge rclk_i or negedge rrst_n) begin
    if (!rrst_n) begin
      read_reset_mark_q <= 1'b1;
    end else begin
      read_reset_mark_q <= 1'b0;
    end
  end

  logic read_clear_now;
  logic clear_since_pop;
  logic next_pushed;
  tag_t age;
  tag_t step;
  tag_t since_read_clear;
  tag_t since_write_clear;

  assign read_clear_now = read_flush || read_reset_mark_q || !rrst_n;
  // A write side clear that had not finished at the last pop can still drop
  // words, and a write reset counts from its start, before the write clock
  // has registered it
  assign clear_since_pop = read_clear_q || (epoch_at_pop_q != write_epoch_q) ||
      !write_settled_at_pop_q || !wrst_n;
  assign age = pushes_q - rdata;
  assign step = rdata - last_tag_q;
  assign since_read_clear = rdata - read_clear_base_q;
  assign since_write_clear = rdata - write_clear_base_q;

  // The word after the last one popped is in the FIFO and nothing cleared it
  assign next_pushed = popped_q && !clear_since_pop && (pushes_q != last_tag_q + 1'b1);

  always_ff @(posedge rclk_i) begin
    if (rrst_n && pop) begin
      last_tag_q <= rdata;
      popped_q <= 1'b1;
      epoch_at_pop_q <= write_epoch_q;
      write_settled_at_pop_q <= write_resumed_q;
      read_clear_q <= 1'b0;
    end
    if (read_clear_now) begin
      read_clear_q <= 1'b1;
      read_clear_base_q <= pushes_q;
      read_clear_armed_q <= 1'b1;
    end else if (pushes_q - read_clear_base_q > HALF / 2) begin
      read_clear_armed_q <= 1'b0;
    end
    if (rrst_n && next_pushed && !rvalid) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

`ifdef FORMAL

  // Every word popped is one of the last DEPTH words pushed, so none is invented
  always @(posedge rclk_i) begin
    if (rrst_n && pop) begin
      popped_was_pushed_a : assert (age >= 1 && age <= TAG_W'(DEPTH));
    end
  end

  // Without a clear in between, the next word popped is the next one pushed
  always @(posedge rclk_i) begin
    if (rrst_n && pop && popped_q && !clear_since_pop) begin
      in_order_exactly_once_a : assert (step == 1);
    end
  end

  // Across a clear, words may be dropped but never repeated or reordered
  always @(posedge rclk_i) begin
    if (rrst_n && pop && popped_q) begin
      never_backwards_a : assert (step != 0 && step < HALF);
    end
  end

  // A read side clear drops every word pushed before it
  always @(posedge rclk_i) begin
    if (rrst_n && pop && read_clear_armed_q) begin
      read_clear_drops_a : assert (since_read_clear < HALF);
    end
  end

  // Once the write side accepts again after its clear, older words are gone
  always @(posedge rclk_i) begin
    if (rrst_n && pop && write_resumed_q && write_clear_armed_q) begin
      write_clear_drops_a : assert (since_write_clear < HALF);
    end
  end

  // The write side never accepts into a full FIFO
  always @(posedge wclk_i) begin
    if (wrst_n && wready) begin
      ready_not_full_a : assert (wfill < PTR_W'(DEPTH));
    end
  end

  // A pending word is offered within three read clocks
  always @(posedge rclk_i) begin
    if (rrst_n) begin
      bounded_wait_a : assert (wait_q <= 4'd3);
    end
  end

`ifdef META_SYNC
  // With the metastable synchronizer model, a half outside its hold never
  // sees the other pointer torn (a mix of the values before and after one
  // change) or moving back, as it would if the pointer jumped ahead of the
  // clear request
  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [PTR_W-1:0] wgray_in_r;
  logic [PTR_W-1:0] rgray_in_w;
  logic [PTR_W-1:0] wgray_in_r_q = '0;
  logic [PTR_W-1:0] rgray_in_w_q = '0;
  logic read_held_q = 1'b1;
  logic write_held_q = 1'b1;
  logic write_torn_in_r;
  logic read_torn_in_w;
  logic [PTR_W-1:0] write_advance_in_r;
  logic [PTR_W-1:0] read_advance_in_w;

  assign wgray_in_r = u_fifo.u_to_read_sync.sync_q[PTR_W-1:0];
  assign rgray_in_w = u_fifo.u_to_write_sync.sync_q[PTR_W-1:0];
  assign write_torn_in_r = (wgray_in_r != u_fifo.u_to_read_sync.sync_new_q[PTR_W-1:0]) &&
      (wgray_in_r != u_fifo.u_to_read_sync.sync_old_q[PTR_W-1:0]);
  assign read_torn_in_w = (rgray_in_w != u_fifo.u_to_write_sync.sync_new_q[PTR_W-1:0]) &&
      (rgray_in_w != u_fifo.u_to_write_sync.sync_old_q[PTR_W-1:0]);
  assign write_advance_in_r = gray_to_bin(wgray_in_r) - gray_to_bin(wgray_in_r_q);
  assign read_advance_in_w = gray_to_bin(rgray_in_w) - gray_to_bin(rgray_in_w_q);

  always_ff @(posedge rclk_i) begin
    wgray_in_r_q <= wgray_in_r;
    read_held_q  <= !rrst_n || u_fifo.r_hold;
  end

  always_ff @(posedge wclk_i) begin
    rgray_in_w_q <= rgray_in_w;
    write_held_q <= !wrst_n || u_fifo.w_hold;
  end

  always @(posedge rclk_i) begin
    if (rrst_n && !u_fifo.r_hold) begin
      no_torn_pointer_r_a : assert (!write_torn_in_r);
      if (!read_held_q) begin
        pointer_forward_r_a : assert (write_advance_in_r <= PTR_W'(DEPTH));
      end
    end
  end

  always @(posedge wclk_i) begin
    if (wrst_n && !u_fifo.w_hold) begin
      no_torn_pointer_w_a : assert (!read_torn_in_w);
      if (!write_held_q) begin
        pointer_forward_w_a : assert (read_advance_in_w <= PTR_W'(DEPTH));
      end
    end
  end
`endif

`else

  int unsigned fail_count[7];
  int unsigned hit_count [7];

  popped_was_pushed_a :
  assert property (@(posedge rclk_i) disable iff (!rrst_n) pop |-> age inside {[1 : DEPTH]})
  else fail_count[0]++;

  in_order_exactly_once_a :
  assert property (@(posedge rclk_i) disable iff (!rrst_n)
      pop && popped_q && !clear_since_pop |-> rdata == last_tag_q + 1'b1)
  else fail_count[1]++;

  never_backwards_a :
  assert property (@(posedge rclk_i) disable iff (!rrst_n)
      pop && popped_q |-> step != 0 && step < HALF)
  else fail_count[2]++;

  read_clear_drops_a :
  assert property (@(posedge rclk_i) disable iff (!rrst_n)
      pop && read_clear_armed_q |-> since_read_clear < HALF)
  else fail_count[3]++;

  write_clear_drops_a :
  assert property (@(posedge rclk_i) disable iff (!rrst_n)
      pop && write_resumed_q && write_clear_armed_q |-> since_write_clear < HALF)
  else fail_count[4]++;

  ready_not_full_a :
  assert property (@(posedge wclk_i) disable iff (!wrst_n) wready |-> wfill < PTR_W'(DEPTH))
  else fail_count[5]++;

  // Pending word offered: the wait ends with rvalid within three read clocks
  bounded_wait_a :
  assert property (@(posedge rclk_i) disable iff (!rrst_n)
      next_pushed && !rvalid |-> ##[1:3] (rvalid || !next_pushed))
  else fail_count[6]++;

  // Activation counts, so a run that never reaches a property is seen
  always_ff @(posedge rclk_i) begin
    if (rrst_n && pop) begin
      hit_count[0]++;
    end
    if (rrst_n && pop && popped_q && !clear_since_pop) begin
      hit_count[1]++;
    end
    if (rrst_n && pop && popped_q) begin
      hit_count[2]++;
    end
    if (rrst_n && pop && read_clear_armed_q) begin
      hit_count[3]++;
    end
    if (rrst_n && pop && write_resumed_q && write_clear_armed_q) begin
      hit_count[4]++;
    end
    if (rrst_n && next_pushed && !rvalid) begin
      hit_count[6]++;
    end
  end

  always_ff @(posedge wclk_i) begin
    if (wrst_n && wready && wfill == PTR_W'(DEPTH - 1)) begin
      hit_count[5]++;
    end
  end

`endif

endmodule
