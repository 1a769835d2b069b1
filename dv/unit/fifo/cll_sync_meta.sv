// Bench model of cll_sync: a bit whose input (or rst_ni release) moved less than
// WINDOW_PS before an edge settles at random to old or new, so it can be an edge late

`timescale 1ns / 1ps

`ifndef CLL_SYNC_WINDOW_PS
`define CLL_SYNC_WINDOW_PS 20
`endif

module cll_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter int unsigned WINDOW_PS = `CLL_SYNC_WINDOW_PS
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  localparam realtime WINDOW = WINDOW_PS / 1000.0;

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  // Input history
  logic [WIDTH-1:0] current;
  logic [WIDTH-1:0] previous;
  realtime changed_at[WIDTH];
  realtime released_at = -1.0e9;

  initial begin
    for (int i = 0; i < WIDTH; i++) begin
      changed_at[i] = -1.0e9;
    end
  end

  always @(d_i) begin
    for (int i = 0; i < WIDTH; i++) begin
      if (d_i[i] !== current[i]) begin
        previous[i]   = current[i];
        current[i]    = d_i[i];
        changed_at[i] = $realtime;
      end
    end
  end

  always @(posedge rst_ni) released_at = $realtime;

  // Second flop
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= RESET_VALUE;
    end else begin
      sync_q <= meta_q;
    end
  end

  // First flop. We settle it 1 ps after the edge, so that an input that moves
  // in the same time step as the edge is seen and counted inside the window.
  always @(negedge rst_ni) meta_q <= RESET_VALUE;

  always @(posedge clk_i) begin
    realtime                 edge_time;
    logic        [WIDTH-1:0] early;
    logic        [WIDTH-1:0] late;
    logic        [WIDTH-1:0] settled;
    int unsigned             kept_old;
    int unsigned             took_new;
    edge_time = $realtime;
    #0.001;
    if (rst_ni) begin
      kept_old = 0;
      took_new = 0;
      for (int i = 0; i < WIDTH; i++) begin
        late[i]  = current[i];
        early[i] = (changed_at[i] >= edge_time - WINDOW) ? previous[i] : current[i];
        if (released_at >= edge_time - WINDOW) begin
          early[i] = meta_q[i];
        end
        if (early[i] === late[i]) begin
          settled[i] = late[i];
        end else if ($urandom % 2 == 0) begin
          settled[i] = early[i];
          kept_old++;
        end else begin
          settled[i] = late[i];
          took_new++;
        end
      end
      meta_q <= settled;
      cll_sync_meta_pkg::random_bits += kept_old + took_new;
      cll_sync_meta_pkg::late_bits += kept_old;
      if (kept_old != 0 && took_new != 0) begin
        cll_sync_meta_pkg::split_edges++;
      end
    end
  end

  assign q_o = sync_q;

endmodule
