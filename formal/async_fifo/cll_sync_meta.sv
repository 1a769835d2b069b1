// Formal stand-in for cll_sync with metastable first flops
//
// A bit whose input changed in the solver step just before a clock edge can
// resolve to its old value at that edge and then arrives one edge late, so the
// bits of one word can reach the output an edge apart. Beside each output we
// keep the input values from just before and just after that change, which
// the properties use to tell a torn word from a whole one.

module cll_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  localparam int unsigned STEP_BYTES = (WIDTH + 7) / 8;

  // Input one solver step ago
  logic [8*STEP_BYTES-1:0] step_in;
  logic [8*STEP_BYTES-1:0] step_out;
  logic [WIDTH-1:0] d_before;

  assign step_in  = (8 * STEP_BYTES)'(d_i);
  assign d_before = step_out[WIDTH-1:0];

  for (genvar g = 0; g < STEP_BYTES; g++) begin : g_step
    cll_formal_gff u_step (
        .d_i(step_in[8*g+:8]),
        .q_o(step_out[8*g+:8])
    );
  end

  // Late bits, chosen freely among those that just changed
  logic [8*STEP_BYTES-1:0] choice;
  logic [WIDTH-1:0] late_choice;
  logic [WIDTH-1:0] late;

  for (genvar g = 0; g < STEP_BYTES; g++) begin : g_choice
    cll_formal_any u_choice (.q_o(choice[8*g+:8]));
  end

  assign late_choice = choice[WIDTH-1:0];

  assign late = late_choice & (d_i ^ d_before);

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;
  logic [WIDTH-1:0] meta_new_q;
  logic [WIDTH-1:0] meta_old_q;
  logic [WIDTH-1:0] sync_new_q;
  logic [WIDTH-1:0] sync_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q     <= RESET_VALUE;
      sync_q     <= RESET_VALUE;
      meta_new_q <= RESET_VALUE;
      meta_old_q <= RESET_VALUE;
      sync_new_q <= RESET_VALUE;
      sync_old_q <= RESET_VALUE;
    end else begin
      meta_q     <= (d_i & ~late) | (d_before & late);
      sync_q     <= meta_q;
      meta_new_q <= d_i;
      meta_old_q <= d_before;
      sync_new_q <= meta_new_q;
      sync_old_q <= meta_old_q;
    end
  end

  assign q_o = sync_q;

endmodule
