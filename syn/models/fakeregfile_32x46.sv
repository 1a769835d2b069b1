// Simulation model of the fakeregfile_32x46 macro, one write port and one read port

module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem[32];

  // An unknown enable or address spoils whatever the write might have touched,
  // so that the netlist cannot pass on an optimistic model
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int row = 0; row < 32; row++) mem[row] <= 'x;
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end else begin
        mem[waddr_in] <= 'x;
      end
    end
  end

  // Only a read changes rdata_out, and the RAM wrappers rely on that. A read of
  // the row being written in the same cycle gives unknown data.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in)) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      if (wen_in !== 1'b0 && (waddr_in == raddr_in) !== 1'b0) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
