// FEC decoder. Syndromes are folded over the beats of a flit, and a flit with
// errors then runs through the solver, Chien search and Forney stages of its
// four codewords side by side. The pipeline takes a flit every cycle and
// returns each correction with the caller's tag FEC_FIX_LATENCY cycles after
// the flit's last beat. The fix outputs hold until the next fix_valid_o.

`include "cll_assert.svh"

module cll_fec_dec
  import cll_pkg::*;
  import cll_gf_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          beat_valid_i,
    input  cll_beat_t                     beat_i,
    output logic                          syn_valid_o,
    output logic                          syn_clean_o,
    input  logic              [TAG_W-1:0] tag_i,
    output logic                          fix_valid_o,
    output logic              [TAG_W-1:0] fix_tag_o,
    output cll_fec_flit_fix_t             fix_o,
    output logic                          fix_uncorrectable_o,
    output logic              [      3:0] fix_symbols_o
);

  // Stages after the syndromes (solver 2, Chien 1, Forney 3)
  localparam int unsigned STAGES = FEC_FIX_LATENCY - 1;

  logic syn_valid;
  logic [RS_CODEWORDS-1:0][RS_PARITY-1:0][7:0] syndrome;
  logic launch;

  cll_fec_syndrome u_syndrome (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .done_o      (syn_valid),
      .syndrome_o  (syndrome)
  );

  assign syn_valid_o = syn_valid;
  assign syn_clean_o = (syndrome == '0);
  assign launch = syn_valid && !syn_clean_o && !flush_i;

  // Stage valids and tags
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] enable;
  logic [STAGES-1:0][TAG_W-1:0] tag_q;

  assign enable = {valid_q[STAGES-2:0], launch};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= enable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable[0]) begin
      tag_q[0] <= tag_i;
    end
    for (int s = 1; s < int'(STAGES); s++) begin
      if (enable[s]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // Codeword pipelines
  cll_fec_flit_fix_t fix;
  logic [RS_CODEWORDS-1:0] uncorrectable;
  logic [RS_CODEWORDS-1:0][1:0] count;

  for (genvar c = 0; c < RS_CODEWORDS; c++) begin : g_codeword
    logic [2:0][7:0] sigma;
    gf_t det;
    gf_t a_inv;
    gf_t s0;
    gf_t s1;
    logic two;
    logic single_ok;
    logic zero;
    logic [RS_SYMBOLS-1:0] hits;
    gf_t forney_q;
    gf_t s0_chien_q;
    gf_t s1_chien_q;
    logic two_chien_q;
    logic single_ok_chien_q;
    logic zero_chien_q;

    cll_fec_solver u_solver (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_i   (enable[1:0]),
        .syndrome_i (syndrome[c]),
        .sigma_o    (sigma),
        .det_o      (det),
        .a_inv_o    (a_inv),
        .s0_o       (s0),
        .s1_o       (s1),
        .two_o      (two),
        .single_ok_o(single_ok),
        .zero_o     (zero)
    );

    cll_fec_chien u_chien (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .enable_i  (enable[2]),
        .sigma_i   (sigma),
        .det_i     (det),
        .a_inv_i   (a_inv),
        .two_i     (two),
        .hits_o    (hits),
        .forney_q_o(forney_q)
    );

    // Solver flags ride beside the Chien stage
    always_ff @(posedge clk_i) begin
      if (enable[2]) begin
        s0_chien_q        <= s0;
        s1_chien_q        <= s1;
        two_chien_q       <= two;
        single_ok_chien_q <= single_ok;
        zero_chien_q      <= zero;
      end
    end

    cll_fec_forney u_forney (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .enable_i       (enable[5:3]),
        .hits_i         (hits),
        .forney_q_i     (forney_q),
        .s0_i           (s0_chien_q),
        .s1_i           (s1_chien_q),
        .two_i          (two_chien_q),
        .single_ok_i    (single_ok_chien_q),
        .zero_i         (zero_chien_q),
        .fix_o          (fix[c]),
        .uncorrectable_o(uncorrectable[c]),
        .count_o        (count[c])
    );
  end

  // An uncorrectable codeword leaves the whole flit uncorrected
  assign fix_valid_o = valid_q[STAGES-1];
  assign fix_tag_o = tag_q[STAGES-1];
  assign fix_uncorrectable_o = |uncorrectable;
  assign fix_o = fix_uncorrectable_o ? '0 : fix;
  assign fix_symbols_o = fix_uncorrectable_o ? 4'd0 :
      4'(count[0]) + 4'(count[1]) + 4'(count[2]) + 4'(count[3]);

  `CLL_ASSERT_INIT(stage_count_a, STAGES == 6)
  `CLL_ASSERT(fix_known_a, !fix_valid_o || !$isunknown({fix_o, fix_uncorrectable_o}), clk_i, rst_ni)

endmodule
