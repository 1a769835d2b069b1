// Two-error Peterson solver for one codeword, two pipeline stages. We keep the
// locator unnormalized, sigma(x) = D + A x + B x^2 with D the determinant, so
// no division sits in front of the Chien search. When D is zero the codeword
// can only hold a single error, and sigma becomes S0 + S1 x.

`include "cll_assert.svh"

module cll_fec_solver
  import cll_pkg::*;
  import cll_gf_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic [          1:0]      enable_i,
    input  logic [RS_PARITY-1:0][7:0] syndrome_i,
    output logic [          2:0][7:0] sigma_o,
    output gf_t                       det_o,
    output gf_t                       a_inv_o,
    output gf_t                       s0_o,
    output gf_t                       s1_o,
    output logic                      two_o,
    output logic                      single_ok_o,
    output logic                      zero_o
);

  gf_t s0;
  gf_t s1;
  gf_t s2;
  gf_t s3;

  assign s0 = syndrome_i[0];
  assign s1 = syndrome_i[1];
  assign s2 = syndrome_i[2];
  assign s3 = syndrome_i[3];

  // Determinant and locator numerators
  gf_t  det_q;
  gf_t  a_q;
  gf_t  b_q;
  gf_t  s0_q;
  gf_t  s1_q;
  logic zero_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[0]) begin
      det_q  <= gf_square(s1) ^ gf_mul(s0, s2);
      a_q    <= gf_mul(s1, s2) ^ gf_mul(s0, s3);
      b_q    <= gf_mul(s1, s3) ^ gf_square(s2);
      s0_q   <= s0;
      s1_q   <= s1;
      zero_q <= (syndrome_i == '0);
    end
  end

  // Error count, locator coefficients, 1/A for Forney
  logic two;
  logic [2:0][7:0] sigma_q;
  gf_t det2_q;
  gf_t a_inv_q;
  gf_t s0_2_q;
  gf_t s1_2_q;
  logic two_q;
  logic single_ok_q;
  logic zero2_q;

  assign two = (det_q != '0);

  always_ff @(posedge clk_i) begin
    if (enable_i[1]) begin
      sigma_q     <= two ? {b_q, a_q, det_q} : {8'h00, s1_q, s0_q};
      det2_q      <= det_q;
      a_inv_q     <= gf_inv(a_q);
      s0_2_q      <= s0_q;
      s1_2_q      <= s1_q;
      two_q       <= two;
      single_ok_q <= (a_q == '0);
      zero2_q     <= zero_q;
    end
  end

  assign sigma_o     = sigma_q;
  assign det_o       = det2_q;
  assign a_inv_o     = a_inv_q;
  assign s0_o        = s0_2_q;
  assign s1_o        = s1_2_q;
  assign two_o       = two_q;
  assign single_ok_o = single_ok_q;
  assign zero_o      = zero2_q;

  // Zero syndromes give a zero locator
  `CLL_ASSERT(zero_has_no_det_a, !(enable_i[1] && zero_q) || (det_q == '0 && a_q == '0), clk_i,
              rst_ni)

endmodule
