// Random run of the async FIFO properties: +flush_rate and +reset_rate per mille

module cll_async_fifo_sva_tb;

  localparam int unsigned PROPS = 7;
  localparam string NAMES[PROPS] = '{
      "popped_was_pushed_a",
      "in_order_exactly_once_a",
      "never_backwards_a",
      "read_clear_drops_a",
      "write_clear_drops_a",
      "ready_not_full_a",
      "bounded_wait_a"
  };

  logic wclk = 1'b0;
  logic rclk = 1'b0;
  logic wrst_request_n = 1'b1;
  logic rrst_request_n = 1'b1;
  logic wflush = 1'b0;
  logic rflush = 1'b0;
  logic wvalid_raw = 1'b0;
  logic rready_raw = 1'b0;

  int unsigned cycles = 200000;
  int unsigned flush_rate = 0;
  int unsigned reset_rate = 0;
  int unsigned seed = 1;
  real wperiod = 4.0;
  real rperiod = 2.78;

  cll_async_fifo_props u_props (
      .wclk_i         (wclk),
      .rclk_i         (rclk),
      .wrst_request_ni(wrst_request_n),
      .rrst_request_ni(rrst_request_n),
      .wflush_i       (wflush),
      .rflush_i       (rflush),
      .wvalid_raw_i   (wvalid_raw),
      .rready_raw_i   (rready_raw)
  );

  // Clocks with a seed-dependent phase
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    #(($urandom % 1000) / 1000.0 * wperiod);
    forever #(wperiod / 2) wclk = !wclk;
  end

  initial begin
    #(($urandom % 1000) / 1000.0 * rperiod);
    forever #(rperiod / 2) rclk = !rclk;
  end

  // Write side stimulus, changed on the falling edge
  always @(negedge wclk) begin
    wvalid_raw <= ($urandom % 4) != 0;
    wflush <= ($urandom % 1000) < flush_rate;
    if (($urandom % 1000) < reset_rate) begin
      wrst_request_n <= 1'b0;
    end else if (($urandom % 4) == 0) begin
      wrst_request_n <= 1'b1;
    end
  end

  always @(negedge rclk) begin
    rready_raw <= ($urandom % 3) != 0;
    rflush <= ($urandom % 1000) < flush_rate;
    if (($urandom % 1000) < reset_rate) begin
      rrst_request_n <= 1'b0;
    end else if (($urandom % 4) == 0) begin
      rrst_request_n <= 1'b1;
    end
  end

  initial begin
    int unsigned passed;
    int unsigned failed;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("flush_rate=%d", flush_rate));
    void'($value$plusargs("reset_rate=%d", reset_rate));
    repeat (cycles) @(posedge rclk);
    passed = 0;
    failed = 0;
    for (int i = 0; i < PROPS; i++) begin
      if (u_props.fail_count[i] == 0 && u_props.hit_count[i] != 0) begin
        passed++;
        $display("%-26s pass  (%0d activations)", NAMES[i], u_props.hit_count[i]);
      end else begin
        failed++;
        $display("%-26s FAIL  (%0d failures, %0d activations)", NAMES[i], u_props.fail_count[i],
                 u_props.hit_count[i]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "property failures");
    $finish;
  end

endmodule
