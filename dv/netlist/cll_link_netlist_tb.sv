// Reset from an unknown state and clean traffic at x4 through the synthesized cll_link, in Icarus

`timescale 1ps / 1ps

module cll_link_netlist_tb;

  // Default build, as the netlist flattens the port arrays
  localparam int MAX_LANES = 4;
  localparam int NUM_VC = 4;
  localparam int AXIS_DATA_W = 512;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;
  localparam int AXIS_SLOTS = 4;
  localparam int SLOT_BITS = 128;
  localparam int LANE_W = 256;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // One instance looped back to itself, or two facing each other
`ifdef CLL_PAIR
  localparam int SIDES = 2;
`else
  localparam int SIDES = 1;
`endif

  localparam int CORE_HALF_PS = 1390;
  localparam int LANE_HALF_PS = 2000;
  localparam int CHANNEL_DELAY = 10;
  localparam int ACK_DELAY = 6;
  localparam int LOCK_DELAY = 20;
  localparam int SETTLE_PS = 100;
  localparam int RESET_CYCLES = 16;
  localparam int RESET_CHECK_CYCLES = 200;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h434C4C01;

  int messages = 12;
  int max_cycles = 2000;

  logic [SIDES-1:0] clk = '0;
  logic lane_clk = 1'b0;
  logic [SIDES-1:0] rst_n;
  logic [SIDES-1:0] lane_rst_n;

  // Ports of each side
  logic [NUM_VC-1:0] s_tvalid[SIDES];
  wire [NUM_VC-1:0] s_tready[SIDES];
  logic [NUM_VC*AXIS_DATA_W-1:0] s_tdata[SIDES];
  logic [NUM_VC*AXIS_KEEP_W-1:0] s_tkeep[SIDES];
  logic [NUM_VC-1:0] s_tlast[SIDES];
  wire [NUM_VC-1:0] m_tvalid[SIDES];
  logic [NUM_VC-1:0] m_tready[SIDES];
  wire [NUM_VC*AXIS_DATA_W-1:0] m_tdata[SIDES];
  wire [NUM_VC*AXIS_KEEP_W-1:0] m_tkeep[SIDES];
  wire [NUM_VC-1:0] m_tlast[SIDES];
  wire [MAX_LANES*LANE_W-1:0] tx_data[SIDES];
  wire [MAX_LANES-1:0] tx_valid[SIDES];
  logic [MAX_LANES*LANE_W-1:0] rx_data[SIDES];
  logic [MAX_LANES-1:0] rx_valid[SIDES];
  logic [MAX_LANES-1:0] lock[SIDES];
  wire [MAX_LANES-1:0] rst_req[SIDES];
  logic [MAX_LANES-1:0] rst_ack[SIDES];
  logic [SIDES-1:0] psel = '0;
  logic [SIDES-1:0] penable = '0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  wire [APB_DATA_W-1:0] prdata[SIDES];
  wire pready[SIDES];
  wire pslverr[SIDES];
  wire irq[SIDES];

  always #(LANE_HALF_PS) lane_clk = !lane_clk;

  // The second core clock runs a third of a period behind the first
  initial begin
    #(CORE_HALF_PS * 2 / 3);
    forever #(CORE_HALF_PS) clk[SIDES-1] = !clk[SIDES-1];
  end
  if (SIDES == 2) begin : g_clk_a
    always #(CORE_HALF_PS) clk[0] = !clk[0];
  end

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    cll_link u_dut (
        .clk_i          (clk[side]),
        .rst_ni         (rst_n[side]),
        .lane_clk_i     (lane_clk),
        .lane_rst_ni    (lane_rst_n[side]),
        .s_axis_tvalid_i(s_tvalid[side]),
        .s_axis_tready_o(s_tready[side]),
        .s_axis_tdata_i (s_tdata[side]),
        .s_axis_tkeep_i (s_tkeep[side]),
        .s_axis_tlast_i (s_tlast[side]),
        .m_axis_tvalid_o(m_tvalid[side]),
        .m_axis_tready_i(m_tready[side]),
        .m_axis_tdata_o (m_tdata[side]),
        .m_axis_tkeep_o (m_tkeep[side]),
        .m_axis_tlast_o (m_tlast[side]),
        .phy_tx_data_o  (tx_data[side]),
        .phy_tx_valid_o (tx_valid[side]),
        .phy_rx_data_i  (rx_data[side]),
        .phy_rx_valid_i (rx_valid[side]),
        .phy_lock_i     (lock[side]),
        .phy_sig_det_i  ({MAX_LANES{1'b1}}),
        .phy_rst_req_o  (rst_req[side]),
        .phy_rst_ack_i  (rst_ack[side]),
        .psel_i         (psel[side]),
        .penable_i      (penable[side]),
        .pwrite_i       (1'b0),
        .paddr_i        (paddr),
        .pprot_i        (3'b000),
        .pwdata_i       ({APB_DATA_W{1'b0}}),
        .pstrb_i        (4'hf),
        .prdata_o       (prdata[side]),
        .pready_o       (pready[side]),
        .pslverr_o      (pslverr[side]),
        .irq_o          (irq[side])
    );
  end

  // Channel: each lane word reaches the partner CHANNEL_DELAY lane cycles later
  logic [MAX_LANES*LANE_W-1:0] pipe_data[SIDES][CHANNEL_DELAY];
  logic [MAX_LANES-1:0] pipe_valid[SIDES][CHANNEL_DELAY];

  always @(posedge lane_clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int stage = CHANNEL_DELAY - 1; stage > 0; stage--) begin
        pipe_data[side][stage] <= pipe_data[side][stage-1];
        pipe_valid[side][stage] <= pipe_valid[side][stage-1];
      end
      pipe_data[side][0] <= tx_data[side];
      pipe_valid[side][0] <= tx_valid[side];
      rx_data[SIDES-1-side] <= pipe_data[side][CHANNEL_DELAY-1];
      rx_valid[SIDES-1-side] <= pipe_valid[side][CHANNEL_DELAY-1];
    end
  end

  // PHY per lane: acknowledge a reset request, lose lock during it, regain it after
  int phy_count[SIDES][MAX_LANES];
  logic phy_seen[SIDES][MAX_LANES];

  always @(posedge lane_clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int lane = 0; lane < MAX_LANES; lane++) begin
        if (lane_rst_n[side] !== 1'b1) begin
          phy_seen[side][lane] <= 1'b0;
          rst_ack[side][lane] <= 1'b0;
          if (!lock[side][lane]) phy_count[side][lane] <= 0;
        end else if (rst_req[side][lane] === 1'b1) begin
          phy_seen[side][lane] <= 1'b1;
          lock[side][lane] <= 1'b0;
          phy_count[side][lane] <= phy_seen[side][lane] ? phy_count[side][lane] + 1 : 1;
          if (phy_seen[side][lane] && phy_count[side][lane] + 1 >= ACK_DELAY) begin
            rst_ack[side][lane] <= 1'b1;
          end
        end else if (phy_seen[side][lane]) begin
          phy_seen[side][lane] <= 1'b0;
          rst_ack[side][lane] <= 1'b0;
          phy_count[side][lane] <= 0;
        end else if (!lock[side][lane]) begin
          phy_count[side][lane] <= phy_count[side][lane] + 1;
          if (phy_count[side][lane] + 1 >= LOCK_DELAY) lock[side][lane] <= 1'b1;
        end
      end
    end
  end

  // Message contents follow from side, channel, message and slot number
  function automatic logic [SLOT_BITS-1:0] slot_value(int side, int vc, int message, int slot);
    return {8'hc5, 8'(side), 8'(vc), 8'(slot), 32'(message), 32'(message) ^ 32'ha5a55a5a,
            32'(message * 2654435761 + slot)};
  endfunction

  // 16 to 256-byte messages, one to sixteen slots
  function automatic int message_slots(int vc, int message);
    return 1 + ((message * 7 + vc * 5) % 16);
  endfunction

  int errors = 0;

  task automatic error(input string text);
    errors++;
    if (errors <= 20) $display("FAIL %0t ps: %s", $time, text);
  endtask

  // Sources: words are changed at the falling edge and taken at the next rising edge
  int sent_messages[SIDES][NUM_VC];
  int sent_slots[SIDES][NUM_VC];
  logic taken[SIDES][NUM_VC];

  task automatic drive_source(int side, int vc);
    int total;
    int count;
    total = message_slots(vc, sent_messages[side][vc]);
    count = (total - sent_slots[side][vc] < AXIS_SLOTS) ? total - sent_slots[side][vc] : AXIS_SLOTS;
    s_tvalid[side][vc] = sent_messages[side][vc] < messages;
    s_tlast[side][vc] = (sent_slots[side][vc] + count == total);
    for (int slot = 0; slot < AXIS_SLOTS; slot++) begin
      s_tdata[side][(vc*AXIS_DATA_W)+(slot*SLOT_BITS)+:SLOT_BITS] =
          (slot < count) ? slot_value(side, vc, sent_messages[side][vc], sent_slots[side][vc] + slot) : '0;
      s_tkeep[side][(vc*AXIS_KEEP_W)+(slot*16)+:16] = (slot < count) ? 16'hffff : 16'h0000;
    end
  endtask

  task automatic advance_source(int side, int vc);
    int total;
    total = message_slots(vc, sent_messages[side][vc]);
    sent_slots[side][vc] += AXIS_SLOTS;
    if (sent_slots[side][vc] >= total) begin
      sent_messages[side][vc]++;
      sent_slots[side][vc] = 0;
    end
  endtask

  // Sinks compare each slot with the message the partner's source sent
  int got_messages[SIDES][NUM_VC];
  int got_slots[SIDES][NUM_VC];
  int ready_lfsr[SIDES];

  task automatic check_word(int side, int vc);
    int sender;
    int kept;
    logic [AXIS_KEEP_W-1:0] keep;
    logic [SLOT_BITS-1:0] data;
    sender = SIDES - 1 - side;
    keep = m_tkeep[side][vc*AXIS_KEEP_W+:AXIS_KEEP_W];
    kept = 0;
    while (kept < AXIS_SLOTS && keep[kept*16+:16] === 16'hffff) kept++;
    if (kept == 0 || (keep >> (kept * 16)) !== '0) begin
      error($sformatf("side %0d channel %0d TKEEP %h is not whole slots from slot 0", side, vc, keep));
    end else if (got_messages[side][vc] >= messages) begin
      error($sformatf("side %0d channel %0d delivered more than %0d messages", side, vc, messages));
    end else begin
      for (int slot = 0; slot < kept; slot++) begin
        data = m_tdata[side][(vc*AXIS_DATA_W)+(slot*SLOT_BITS)+:SLOT_BITS];
        if (got_slots[side][vc] >= message_slots(vc, got_messages[side][vc])) begin
          error($sformatf("side %0d channel %0d message %0d longer than sent", side, vc, got_messages[side][vc]));
        end else if (data !== slot_value(sender, vc, got_messages[side][vc], got_slots[side][vc])) begin
          error($sformatf("side %0d channel %0d message %0d slot %0d: got %h", side, vc, got_messages[side][vc],
                          got_slots[side][vc], data));
        end
        got_slots[side][vc]++;
      end
      if (m_tlast[side][vc] === 1'b1) begin
        if (got_slots[side][vc] != message_slots(vc, got_messages[side][vc])) begin
          error($sformatf("side %0d channel %0d message %0d ended after %0d of %0d slots", side, vc,
                          got_messages[side][vc], got_slots[side][vc], message_slots(vc, got_messages[side][vc])));
        end
        got_messages[side][vc]++;
        got_slots[side][vc] = 0;
      end
    end
  endtask

  function automatic bit all_delivered;
    bit done;
    done = 1'b1;
    for (int side = 0; side < SIDES; side++) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (got_messages[side][vc] < messages) done = 1'b0;
      end
    end
    return done;
  endfunction

  // Control outputs: AXI valids and readys, PHY valids and reset requests, APB, interrupt
  int samples_in_reset = 0;
  int unknown_in_reset = 0;
  int unknown_after_reset = 0;
  logic in_reset = 1'b1;
  bit id_done = 1'b0;

  task automatic check_control(int side);
    logic [2*NUM_VC+2*MAX_LANES+2:0] control;
    control = {s_tready[side], m_tvalid[side], tx_valid[side], rst_req[side], pready[side], pslverr[side], irq[side]};
    if (in_reset) samples_in_reset++;
    if ($isunknown(control)) begin
      if (in_reset) begin
        unknown_in_reset++;
      end else begin
        unknown_after_reset++;
        error($sformatf("side %0d control outputs unknown: AXI ready %b valid %b, PHY valid %b reset %b, APB %b %b, IRQ %b",
                        side, s_tready[side], m_tvalid[side], tx_valid[side], rst_req[side], pready[side],
                        pslverr[side], irq[side]));
      end
    end
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                          output logic slave_error);
    bit done;
    psel[0] = 1'b1;
    paddr = address;
    @(negedge clk[0]);
    penable[0] = 1'b1;
    data = 'x;
    slave_error = 1'bx;
    done = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 100 && !done; wait_cycles++) begin
      #(SETTLE_PS);
      if (pready[0] === 1'b1) begin
        data = prdata[0];
        slave_error = pslverr[0];
        done = 1'b1;
      end
      @(negedge clk[0]);
    end
    if (!done) $display("FAIL no PREADY in 100 cycles");
    id_done = done;
    @(negedge clk[0]);
    psel[0] = 1'b0;
    penable[0] = 1'b0;
  endtask

  // Each side's ports are served at its own falling core clock edge
  logic [SIDES-1:0] released = '0;

  for (genvar side = 0; side < SIDES; side++) begin : g_traffic
    always @(negedge clk[side]) begin
      if (released[side]) begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          if (taken[side][vc]) advance_source(side, vc);
          drive_source(side, vc);
          ready_lfsr[side] = {ready_lfsr[side][30:0], ready_lfsr[side][31] ^ ready_lfsr[side][21] ^
                                                      ready_lfsr[side][1] ^ ready_lfsr[side][0]};
          m_tready[side][vc] = ready_lfsr[side][3:0] != 4'h0;
        end
        #(SETTLE_PS);
        check_control(side);
        for (int vc = 0; vc < NUM_VC; vc++) begin
          taken[side][vc] = s_tvalid[side][vc] && s_tready[side][vc] === 1'b1;
          if (m_tvalid[side][vc] === 1'b1 && m_tready[side][vc]) check_word(side, vc);
        end
      end
    end
  end

`ifdef CLL_PROBE
  // Unit ports of side 0, one line per signal and core cycle from the reset
  // release, so that a netlist run and an RTL run of this testbench can be
  // compared line by line. Data is written only while its valid is set.
  int probe_file;
  int probe_cycle = 0;

  `define CLL_PROBE_DUT g_side[0].u_dut
  `define CLL_PROBE_SHOW(name, value) $fwrite(probe_file, "%0d %s %h\n", probe_cycle, name, value);
  `define CLL_PROBE_BEAT(name, valid, value) \
    if (valid !== 1'b0) $fwrite(probe_file, "%0d %s %b %h\n", probe_cycle, name, valid, value);

  initial begin
    string path;
    if (!$value$plusargs("probe=%s", path)) path = "probe.txt";
    probe_file = $fopen(path, "w");
  end

  always @(posedge clk[0]) begin
    #(2 * CORE_HALF_PS - 2 * SETTLE_PS);
    if (released[0] && !in_reset) begin
      probe_cycle++;
      `CLL_PROBE_SHOW("lt_state", `CLL_PROBE_DUT.u_ltssm.state_o)
      `CLL_PROBE_SHOW("link_ctrl", `CLL_PROBE_DUT.u_ltssm.link_ctrl_o)
      `CLL_PROBE_SHOW("s_tvalid", `CLL_PROBE_DUT.u_tx_packer.s_axis_tvalid_i)
      `CLL_PROBE_SHOW("s_tready", `CLL_PROBE_DUT.u_tx_packer.s_axis_tready_o)
      `CLL_PROBE_SHOW("credit_avail", `CLL_PROBE_DUT.u_tx_packer.credit_avail_i)
      `CLL_PROBE_BEAT("packer_flit", `CLL_PROBE_DUT.u_tx_packer.flit_valid_o, `CLL_PROBE_DUT.u_tx_packer.flit_o)
      `CLL_PROBE_SHOW("seq_ready", `CLL_PROBE_DUT.u_tx_seq.flit_ready_o)
      `CLL_PROBE_SHOW("seq_next", `CLL_PROBE_DUT.u_tx_seq.next_seq_o)
      `CLL_PROBE_SHOW("seq_acked", `CLL_PROBE_DUT.u_tx_seq.acked_o)
      `CLL_PROBE_BEAT("seq_beat", `CLL_PROBE_DUT.u_tx_seq.beat_valid_o, `CLL_PROBE_DUT.u_tx_seq.beat_o)
      `CLL_PROBE_BEAT("fill_beat", `CLL_PROBE_DUT.u_tx_ctrl_fill.beat_valid_o, `CLL_PROBE_DUT.u_tx_ctrl_fill.beat_o)
      `CLL_PROBE_BEAT("rx_word", |`CLL_PROBE_DUT.u_lane_adapter_rx.word_valid_o, {
                      `CLL_PROBE_DUT.u_lane_adapter_rx.word_valid_o, `CLL_PROBE_DUT.u_lane_adapter_rx.word_o})
      `CLL_PROBE_SHOW("lane_locked", `CLL_PROBE_DUT.u_rx_aligner.lane_locked_o)
      `CLL_PROBE_SHOW("deskewed", `CLL_PROBE_DUT.u_rx_aligner.deskewed_o)
      `CLL_PROBE_BEAT("column", `CLL_PROBE_DUT.u_rx_aligner.col_valid_o, {
                      `CLL_PROBE_DUT.u_rx_aligner.col_first_o, `CLL_PROBE_DUT.u_rx_aligner.col_words_o})
      `CLL_PROBE_BEAT("rx_beat", `CLL_PROBE_DUT.u_lane_destripe.beat_valid_o, `CLL_PROBE_DUT.u_lane_destripe.beat_o)
      `CLL_PROBE_BEAT("decoded", `CLL_PROBE_DUT.u_rx_decode.out_valid_o, `CLL_PROBE_DUT.u_rx_decode.out_o)
      `CLL_PROBE_SHOW("decode_events", `CLL_PROBE_DUT.u_rx_decode.events_o)
      `CLL_PROBE_BEAT("released", `CLL_PROBE_DUT.u_rx_reorder.out_valid_o, `CLL_PROBE_DUT.u_rx_reorder.out_o)
      `CLL_PROBE_BEAT("feedback", `CLL_PROBE_DUT.u_rx_reorder.fb_valid_o, `CLL_PROBE_DUT.u_rx_reorder.fb_o)
      `CLL_PROBE_SHOW("reorder_expected", `CLL_PROBE_DUT.u_rx_reorder.expected_o)
      `CLL_PROBE_SHOW("reorder_events", `CLL_PROBE_DUT.u_rx_reorder.events_o)
      `CLL_PROBE_BEAT("nak", `CLL_PROBE_DUT.u_rx_reorder.nak_valid_o, `CLL_PROBE_DUT.u_rx_reorder.nak_o)
      `CLL_PROBE_SHOW("m_tvalid", `CLL_PROBE_DUT.u_rx_unpacker.m_axis_tvalid_o)
      `CLL_PROBE_SHOW("m_tready", `CLL_PROBE_DUT.u_rx_unpacker.m_axis_tready_i)
      `CLL_PROBE_SHOW("unpacker_freed", `CLL_PROBE_DUT.u_rx_unpacker.freed_o)
      `CLL_PROBE_SHOW("unpacker_used", `CLL_PROBE_DUT.u_rx_unpacker.used_o)
      $fflush(probe_file);
    end
  end
`endif

  initial begin
    int cycles;
    logic id_ok;
    logic reset_pass;
    logic [APB_DATA_W-1:0] id;
    logic slave_error;
    void'($value$plusargs("messages=%d", messages));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    for (int side = 0; side < SIDES; side++) begin
      s_tvalid[side] = '0;
      s_tdata[side] = '0;
      s_tkeep[side] = '0;
      s_tlast[side] = '0;
      m_tready[side] = '1;
      lock[side] = '0;
      rst_ack[side] = '0;
      rx_data[side] = '0;
      rx_valid[side] = '0;
      ready_lfsr[side] = 32'h1234_5678 + side;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        sent_messages[side][vc] = 0;
        sent_slots[side][vc] = 0;
        got_messages[side][vc] = 0;
        got_slots[side][vc] = 0;
        taken[side][vc] = 1'b0;
      end
      for (int lane = 0; lane < MAX_LANES; lane++) begin
        phy_count[side][lane] = 0;
        phy_seen[side][lane] = 1'b0;
      end
    end
    for (int side = 0; side < SIDES; side++) begin
      for (int stage = 0; stage < CHANNEL_DELAY; stage++) begin
        pipe_data[side][stage] = '0;
        pipe_valid[side][stage] = '0;
      end
    end

    // Power-up with every flop unknown, then both resets
    #1;
    rst_n = '0;
    lane_rst_n = '0;
    repeat (4) @(negedge clk[0]);
    repeat (RESET_CYCLES) begin
      @(negedge clk[0]);
      #(SETTLE_PS);
      for (int side = 0; side < SIDES; side++) check_control(side);
    end

    // Lane reset ends first. The sources start with the core reset release,
    // and the ID register is read in the first cycle after it.
    lane_rst_n = '1;
    repeat (2) @(negedge clk[0]);

    // Set the start flag half a cycle early. Set at the falling edge itself, it
    // raced the traffic blocks woken by that edge, and Icarus and Verilator
    // then started the ready pattern one step apart.
    @(posedge clk[0]);
    released = '1;
    @(negedge clk[0]);
    rst_n = '1;
    in_reset = 1'b0;
    apb_read(12'h000, id, slave_error);
    id_ok = id_done && id === ID_VALUE && slave_error === 1'b0;
    if (!id_ok) $display("FAIL ID register read %h with PSLVERR %b, expected %h", id, slave_error, ID_VALUE);
    repeat (RESET_CHECK_CYCLES) @(negedge clk[0]);
    reset_pass = id_ok && unknown_after_reset == 0;
    $display("reset_from_x: %0d of %0d control samples unknown in reset, %0d unknown in the %0d cycles after it, ID %h",
             unknown_in_reset, samples_in_reset, unknown_after_reset, RESET_CHECK_CYCLES, id);
    $display("reset_from_x: %s", reset_pass ? "pass" : "FAIL");
    $fflush;

    cycles = 0;
    while (!all_delivered() && cycles < max_cycles && errors == 0) begin
      @(posedge clk[0]);
      cycles++;
      if (cycles % 500 == 0) begin
        $display("cycle %0d: %0d messages sent and %0d delivered on side 0 channel 0", cycles,
                 sent_messages[0][0], got_messages[0][0]);
        $fflush;
      end
    end

    for (int side = 0; side < SIDES; side++) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        $display("side %0d channel %0d: %0d of %0d messages delivered", side, vc, got_messages[side][vc],
                 messages);
      end
    end
    if (!all_delivered()) error($sformatf("not all messages delivered after %0d core cycles", cycles));
    $display("traffic: %0d core cycles after reset, %0d errors", cycles + RESET_CHECK_CYCLES, errors);
    $display("traffic: %s", (errors == 0) ? "pass" : "FAIL");
    $display("%0d passed, %0d failed", int'(reset_pass) + int'(errors == 0), int'(!reset_pass) + int'(errors != 0));
    $finish;
  end

endmodule
