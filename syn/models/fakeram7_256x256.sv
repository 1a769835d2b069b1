// Simulation model of the fakeram7_256x256 macro, single port without write mask

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[256];

  // Only a read changes rd_out. The RAM wrappers rely on the output holding
  // between reads, as the flop model does. An unknown enable or address spoils
  // whatever it might have touched, so that the netlist cannot pass on an
  // optimistic model.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown(we_in))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0 && $isunknown(addr_in)) begin
        for (int row = 0; row < 256; row++) mem[row] <= 'x;
      end else if (we_in !== 1'b0) begin
        mem[addr_in] <= 'x;
      end
    end else if (ce_in) begin
      if (we_in) begin
        if ($isunknown(addr_in)) begin
          for (int row = 0; row < 256; row++) mem[row] <= 'x;
        end else begin
          mem[addr_in] <= wd_in;
        end
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
