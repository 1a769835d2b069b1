// Lane FIFO clock domain crossing bench: a transmit and a receive lane FIFO

`timescale 1ns / 1ps

module cll_fifo_cdc_tb;

  localparam real CORE_PERIOD = 2.778;
  localparam real LANE_PERIOD = 4.0;

  logic tx_done;
  logic rx_done;
  int unsigned tx_errors;
  int unsigned rx_errors;

  cll_fifo_cdc_bench #(
      .NAME        ("transmit"),
      .WRITE_PERIOD(CORE_PERIOD),
      .READ_PERIOD (LANE_PERIOD),
      .READ_FLUSHES(1'b0),
      .DEPTH       (16)
  ) u_transmit (
      .done_o  (tx_done),
      .errors_o(tx_errors)
  );

  cll_fifo_cdc_bench #(
      .NAME        ("receive"),
      .WRITE_PERIOD(LANE_PERIOD),
      .READ_PERIOD (CORE_PERIOD),
      .READ_FLUSHES(1'b1),
      .DEPTH       (8)
  ) u_receive (
      .done_o  (rx_done),
      .errors_o(rx_errors)
  );

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    wait (tx_done && rx_done);
    if (tx_errors + rx_errors == 0) begin
      $display("fifo cdc: PASS");
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("fifo cdc: FAIL, %0d errors", tx_errors + rx_errors);
      $display("0 passed, 1 failed");
      $fatal(1, "fifo cdc failed");
    end
  end

endmodule
