// Per-bin LLR scale: llr_scale * A / nvar as mantissa and exponent.
module cup_eq_scale
  import cup_pkg::*;
  import cup_eq_pkg::*;
(
    input  logic                          i_clk,
    input  logic        [     NVAR_W-1:0] i_nvar,
    input  logic        [LLR_SCALE_W-1:0] i_llr_scale,
    input  mod_e                          i_modulation,
    output logic        [    SCALE_W-1:0] o_scale,       // ten stages after the inputs
    output logic signed [     NEXP_W+1:0] o_exponent     // nvar exponent minus scale exponent
);

  localparam int unsigned S1_W = LLR_SCALE_W + MANT_W - 1;
  localparam int unsigned S1_EXP_W = $clog2(S1_W);
  localparam int unsigned RECIP_LAT = 6;

  // NVAR RECIPROCAL
  logic [MANT_W-1:0] nvar_recip;
  logic [NEXP_W-1:0] nvar_exp;
  logic [LLR_SCALE_W-1:0] llr_scale_d;
  mod_e modulation_d;

  cup_eq_recip #(
      .IN_W (NVAR_W),
      .EXP_W(NEXP_W)
  ) u_recip (
      .i_clk     (i_clk),
      .i_value   (i_nvar),
      .o_recip   (nvar_recip),
      .o_exponent(nvar_exp)
  );

  // Data delays without reset, because the valid flags travel in the parent
  logic [RECIP_LAT-1:0][LLR_SCALE_W-1:0] llr_scale_r;
  mod_e modulation_r[RECIP_LAT+3];

  always_ff @(posedge i_clk) begin
    llr_scale_r[0]  <= i_llr_scale;
    modulation_r[0] <= i_modulation;
    for (int i = 1; i < RECIP_LAT; i++) begin
      llr_scale_r[i] <= llr_scale_r[i-1];
    end
    for (int i = 1; i < RECIP_LAT + 3; i++) begin
      modulation_r[i] <= modulation_r[i-1];
    end
  end

  assign llr_scale_d  = llr_scale_r[RECIP_LAT-1];
  assign modulation_d = modulation_r[RECIP_LAT+2];

  // SCALE PRODUCT
  logic [  S1_W-1:0] s1_r7;
  logic [NEXP_W-1:0] nvar_exp_r7;

  always_ff @(posedge i_clk) begin
    s1_r7       <= S1_W'(llr_scale_d * nvar_recip);
    nvar_exp_r7 <= nvar_exp;
  end

  // SCALE LEADING ONE
  logic [S1_EXP_W-1:0] s1_msb;
  logic [S1_W-1:0] s1_r8;
  logic [S1_EXP_W-1:0] s1_msb_r8;
  logic [NEXP_W-1:0] nvar_exp_r8;

  always_comb begin
    s1_msb = '0;
    for (int i = 0; i < S1_W; i++) begin
      if (s1_r7[i]) begin
        s1_msb = S1_EXP_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r8       <= s1_r7;
    s1_msb_r8   <= s1_msb;
    nvar_exp_r8 <= nvar_exp_r7;
  end

  // SCALE NORMALIZE
  /* verilator lint_off UNUSEDSIGNAL */
  logic [S1_W+MANT_W-2:0] s1_padded;  // bits above the mantissa are zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] s1_norm_r9;
  logic signed [NEXP_W+1:0] exponent_r9;

  assign s1_padded = {s1_r8, (MANT_W - 1)'(0)} >> s1_msb_r8;

  always_ff @(posedge i_clk) begin
    s1_norm_r9  <= s1_padded[MANT_W-1:0];
    exponent_r9 <= $signed({2'b00, nvar_exp_r8}) - $signed((NEXP_W + 2)'(s1_msb_r8));
  end

  // AMPLITUDE
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MANT_W+AMP_W-1:0] amp_product;  // truncated to the scale mantissa
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SCALE_W-1:0] scale_r10;
  logic signed [NEXP_W+1:0] exponent_r10;

  assign amp_product = s1_norm_r9 * amplitude(modulation_d);

  always_ff @(posedge i_clk) begin
    scale_r10    <= amp_product[MANT_W+:SCALE_W];
    exponent_r10 <= exponent_r9;
  end

  assign o_scale    = scale_r10;
  assign o_exponent = exponent_r10;

endmodule
