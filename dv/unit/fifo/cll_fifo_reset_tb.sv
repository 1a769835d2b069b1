// Lane FIFO reset bench: a transmit and a receive lane FIFO

`timescale 1ns / 1ps

`ifndef CLL_SYNC_WINDOW_PS
`define CLL_SYNC_WINDOW_PS 20
`endif

module cll_fifo_reset_tb;

  localparam real CORE_PERIOD = 2.778;
  localparam real LANE_PERIOD = 4.0;

  logic tx_done;
  logic rx_done;
  int unsigned tx_errors;
  int unsigned rx_errors;

  cll_fifo_reset_bench #(
      .NAME         ("transmit"),
      .WRITE_PERIOD (CORE_PERIOD),
      .READ_PERIOD  (LANE_PERIOD),
      .READ_FLUSHES (1'b0),
      .DEPTH        (16),
      .RESTART_EDGES(22),
      .WINDOW_PS    (`CLL_SYNC_WINDOW_PS)
  ) u_transmit (
      .done_o  (tx_done),
      .errors_o(tx_errors)
  );

  cll_fifo_reset_bench #(
      .NAME         ("receive"),
      .WRITE_PERIOD (LANE_PERIOD),
      .READ_PERIOD  (CORE_PERIOD),
      .READ_FLUSHES (1'b1),
      .DEPTH        (8),
      .RESTART_EDGES(15),
      .WINDOW_PS    (`CLL_SYNC_WINDOW_PS)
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
`ifdef CLL_SYNC_META
    $display(
        "synchronizers: %0d bits settled at random within %0d ps, %0d of them late, %0d split edges",
        cll_sync_meta_pkg::random_bits, `CLL_SYNC_WINDOW_PS, cll_sync_meta_pkg::late_bits,
        cll_sync_meta_pkg::split_edges);
`endif
    if (tx_errors + rx_errors == 0) begin
      $display("fifo reset: PASS");
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("fifo reset: FAIL, %0d errors", tx_errors + rx_errors);
      $display("0 passed, 1 failed");
      $fatal(1, "fifo reset failed");
    end
  end

endmodule
