// Random run of the credit manager properties: two ends, lossy credit fields, restarts

module cll_credit_mgr_sva_tb
  import cll_pkg::*;
#(
    parameter int unsigned RX_VC_SLOTS = 32
);

  localparam int unsigned PROPS = 11;
  localparam string NAMES[PROPS] = '{
      "no_overrun_a",
      "window_a",
      "limit_behind_a",
      "field_in_flight_a",
      "avail_exact_a",
      "avail_bound_a",
      "field_exact_a",
      "field_rotation_a",
      "field_monotonic_a",
      "avail_zero_after_fresh_a",
      "credit_within_space_a"
  };
  localparam int unsigned SITUATIONS = 4;
  localparam string SITUATION_NAMES[SITUATIONS] = '{
      "sent count wrap with slots outstanding",
      "credit field dropped",
      "sender restart",
      "receiver restart"
  };

  logic clk = 1'b0;
  logic [NUM_VC-1:0][2:0] take_raw;
  logic [NUM_VC-1:0][2:0] arrive_raw;
  logic [NUM_VC-1:0][2:0] free_raw;
  logic field_take_raw;
  logic field_keep;
  logic field_deliver;
  logic sender_reset;
  logic receiver_reset;
  logic resume;

  int unsigned cycles = 200000;
  int unsigned seed = 1;

  cll_credit_mgr_props #(
      .RX_VC_SLOTS(RX_VC_SLOTS)
  ) u_props (
      .clk_i           (clk),
      .take_raw_i      (take_raw),
      .arrive_raw_i    (arrive_raw),
      .free_raw_i      (free_raw),
      .field_take_raw_i(field_take_raw),
      .field_keep_i    (field_keep),
      .field_deliver_i (field_deliver),
      .sender_reset_i  (sender_reset),
      .receiver_reset_i(receiver_reset),
      .resume_i        (resume)
  );

  always #1 clk = !clk;

  // Bursts of slow freeing let the receiver buffer fill up
  int unsigned phase = 0;

  always @(negedge clk) begin
    phase <= phase + 1;
    for (int c = 0; c < NUM_VC; c++) begin
      take_raw[c]   <= 3'($urandom % 6);
      arrive_raw[c] <= 3'($urandom % 6);
      free_raw[c]   <= ((phase / 500) % 3 == 0) ? 3'($urandom % 6) : 3'($urandom % 2);
    end
    field_take_raw <= ($urandom % 3) != 0;
    field_keep <= ($urandom % 10) != 0;
    field_deliver <= ($urandom % 3) == 0;
    sender_reset <= ($urandom % 20000) == 0;
    receiver_reset <= ($urandom % 20000) == 0;
    resume <= ($urandom % 40) == 0;
  end

  initial begin
    int unsigned passed;
    int unsigned failed;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (cycles) @(posedge clk);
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
    // A situation never reached would leave the properties untested there
    for (int i = 0; i < SITUATIONS; i++) begin
      if (u_props.reach_count[i] != 0) begin
        passed++;
        $display("reached %-38s pass  (%0d times)", SITUATION_NAMES[i], u_props.reach_count[i]);
      end else begin
        failed++;
        $display("reached %-38s FAIL  (never)", SITUATION_NAMES[i]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "property failures");
    $finish;
  end

endmodule
