// Eight free bits that the solver chooses anew at every step
module cll_formal_any (
    output wire [7:0] q_o
);

  assign q_o = $anyseq;

endmodule
