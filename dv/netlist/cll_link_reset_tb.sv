// Reset of the synthesized cll_link from an unknown state, in Icarus

`timescale 1ps / 1ps

module cll_link_reset_tb;

  // Default build, as the netlist flattens the port arrays
  localparam int MAX_LANES = 4;
  localparam int NUM_VC = 4;
  localparam int AXIS_DATA_W = 512;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;
  localparam int LANE_W = 256;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam int CORE_HALF_PS = 1390;
  localparam int LANE_HALF_PS = 2000;
  localparam int RESET_CYCLES = 20;
  localparam int CHECK_CYCLES = 400;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h434C4C01;

  logic clk = 1'b0;
  logic lane_clk = 1'b0;
  logic rst_n;
  logic lane_rst_n;

  logic [NUM_VC-1:0] s_tvalid = '0;
  wire [NUM_VC-1:0] s_tready;
  logic [NUM_VC*AXIS_DATA_W-1:0] s_tdata = '0;
  logic [NUM_VC*AXIS_KEEP_W-1:0] s_tkeep = '0;
  logic [NUM_VC-1:0] s_tlast = '0;
  wire [NUM_VC-1:0] m_tvalid;
  logic [NUM_VC-1:0] m_tready = '1;
  wire [NUM_VC*AXIS_DATA_W-1:0] m_tdata;
  wire [NUM_VC*AXIS_KEEP_W-1:0] m_tkeep;
  wire [NUM_VC-1:0] m_tlast;

  wire [MAX_LANES*LANE_W-1:0] phy_tx_data;
  wire [MAX_LANES-1:0] phy_tx_valid;
  wire [MAX_LANES-1:0] phy_rst_req;
  logic [MAX_LANES-1:0] phy_rst_ack = '0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  always #(CORE_HALF_PS) clk = !clk;
  always #(LANE_HALF_PS) lane_clk = !lane_clk;

  // The PHY is idle: no lock, no signal, no received words
  cll_link u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lane_clk_i     (lane_clk),
      .lane_rst_ni    (lane_rst_n),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tkeep_i (s_tkeep),
      .s_axis_tlast_i (s_tlast),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(m_tready),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tkeep_o (m_tkeep),
      .m_axis_tlast_o (m_tlast),
      .phy_tx_data_o  (phy_tx_data),
      .phy_tx_valid_o (phy_tx_valid),
      .phy_rx_data_i  ('0),
      .phy_rx_valid_i ('0),
      .phy_lock_i     ('0),
      .phy_sig_det_i  ('0),
      .phy_rst_req_o  (phy_rst_req),
      .phy_rst_ack_i  (phy_rst_ack),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pprot_i        (3'b000),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hf),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // The PHY acknowledges each reset request a lane cycle later
  always @(posedge lane_clk) phy_rst_ack <= phy_rst_req;

  int failures = 0;
  int checks = 0;

  task automatic check_known(input string name, input logic [7:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        failures++;
        if (failures <= 20) $display("FAIL %0t ps: %s[%0d] is %b", $time, name, i, value[i]);
      end
    end
    checks++;
  endtask

  // Control outputs are sampled just before each core edge
  task automatic check_outputs;
    check_known("s_axis_tready_o", 8'(s_tready), NUM_VC);
    check_known("m_axis_tvalid_o", 8'(m_tvalid), NUM_VC);
    check_known("phy_tx_valid_o", 8'(phy_tx_valid), MAX_LANES);
    check_known("phy_rst_req_o", 8'(phy_rst_req), MAX_LANES);
    check_known("pready_o", 8'(pready), 1);
    check_known("pslverr_o", 8'(pslverr), 1);
    check_known("irq_o", 8'(irq), 1);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                          output logic error);
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 100; wait_cycles++) begin
      @(posedge clk);
      if (pready === 1'b1) break;
    end
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    logic [APB_DATA_W-1:0] id;
    logic error;

    // Power-up: every flop unknown, then both resets asserted
    #1;
    rst_n = 1'b0;
    lane_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_outputs();
    end
    $display("in reset: %0d output checks, %0d unknown bits", checks, failures);

    // Release the lane reset first, then the core reset
    @(negedge lane_clk);
    lane_rst_n = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_outputs();
    end
    $display("after reset: %0d output checks in all, %0d unknown bits", checks, failures);

    apb_read(12'h000, id, error);
    if (id !== ID_VALUE || error !== 1'b0) begin
      failures++;
      $display("FAIL ID register read %h, PSLVERR %b, expected %h, 0", id, error, ID_VALUE);
    end else begin
      $display("ID register read %h", id);
    end
    repeat (10) begin
      @(negedge clk);
      check_outputs();
    end

    $display("%0d passed, %0d failed", (failures == 0) ? 1 : 0, (failures == 0) ? 0 : 1);
    $finish;
  end

endmodule
