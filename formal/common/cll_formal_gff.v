// Eight bits on the solver's global clock, zero at the start, for stimulus
// that must move on every step
module cll_formal_gff (
    input  wire [7:0] d_i,
    output reg  [7:0] q_o
);

  initial q_o = 8'd0;

  always @($global_clock) q_o <= d_i;

endmodule
