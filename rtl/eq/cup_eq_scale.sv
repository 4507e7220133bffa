// Per-bin LLR scale: llr_scale * A / nvar as mantissa and exponent.
module cup_eq_scale
  import cup_pkg::*;
  import cup_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [NVAR_W-1:0] i_nvar,
    input logic [LLR_SCALE_W-1:0] i_llr_scale,
    input mod_e i_modulation,
    output logic [DIM_BITS-1:0][SCALE_W:0] o_scale_i,  // eleven stages after the inputs
    output logic [DIM_BITS-1:0][SCALE_W:0] o_scale_q,  // negated
    output logic signed [NEXP_W+1:0] o_exponent  // nvar exponent minus scale exponent
);

  localparam int unsigned WEIGHT_W = LLR_SCALE_W + AMP_W;
  localparam int unsigned WEIGHT_EXP_W = $clog2(WEIGHT_W);
  localparam int unsigned S1_W = 2 * MANT_W;
  localparam int unsigned S1_EXP_W = $clog2(S1_W);
  localparam int unsigned EXP_W = NEXP_W + 2;

  // The offset keeps scale * 2^-exponent equal to llr_scale * A * recip *
  // 2^-(nvar exponent + 1), which the final shift of the demapper expects.
  localparam int unsigned EXP_OFFSET = (MANT_W - 1) + (SCALE_W - 1) + 1;

  // NVAR RECIPROCAL
  logic [MANT_W-1:0] nvar_recip;
  logic [NEXP_W-1:0] nvar_exp;

  cup_eq_recip #(
      .IN_W (NVAR_W),
      .EXP_W(NEXP_W)
  ) u_recip (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_value   (i_nvar),
      .o_recip   (nvar_recip),
      .o_exponent(nvar_exp)
  );

  // MODULATION DELAY
  mod_e modulation_r[1:10];

  always_ff @(posedge i_clk) begin
    modulation_r[1] <= i_modulation;
    for (int i = 2; i <= 10; i++) begin
      modulation_r[i] <= modulation_r[i-1];
    end
  end

  // WEIGHT PRODUCT
  // llr_scale and the constellation amplitude are per-frame fields, so their
  // product is formed while the reciprocal is still in flight.
  localparam int unsigned AMP_HALF_W = AMP_W / 2;

  logic [AMP_W-1:0] amp_r1;
  logic [LLR_SCALE_W-1:0] llr_scale_r1;
  logic [WEIGHT_W-1:0] weight_r3;
  logic weight_valid_unused;

  always_ff @(posedge i_clk) begin
    amp_r1       <= amplitude(i_modulation);
    llr_scale_r1 <= i_llr_scale;
  end

  cup_mul_split #(
      .A_W      (LLR_SCALE_W),
      .B_W      (AMP_W),
      .LOW_W    (AMP_HALF_W),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b0),
      .PRODUCT_W(WEIGHT_W)
  ) u_weight (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (llr_scale_r1),
      .i_b      (amp_r1),
      .i_addend ('0),
      .o_valid  (weight_valid_unused),
      .o_product(weight_r3)
  );

  // WEIGHT LEADING ONE
  logic [WEIGHT_EXP_W-1:0] weight_msb;
  logic [WEIGHT_W-1:0] weight_r4;
  logic [WEIGHT_EXP_W-1:0] weight_msb_r4;

  always_comb begin
    weight_msb = '0;
    for (int i = 0; i < WEIGHT_W; i++) begin
      if (weight_r3[i]) begin
        weight_msb = WEIGHT_EXP_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    weight_r4     <= weight_r3;
    weight_msb_r4 <= weight_msb;
  end

  // WEIGHT NORMALIZE
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WEIGHT_W+MANT_W-2:0] weight_padded;  // bits above the mantissa are zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0][MANT_W-1:0] weight_norm_r;  // stages 5 to 7
  logic [2:0][WEIGHT_EXP_W-1:0] weight_msb_r;
  logic [2:0] weight_zero_r;

  assign weight_padded = {weight_r4, (MANT_W - 1)'(0)} >> weight_msb_r4;

  always_ff @(posedge i_clk) begin
    weight_norm_r[0] <= weight_padded[MANT_W-1:0];
    weight_msb_r[0]  <= weight_msb_r4;
    weight_zero_r[0] <= weight_r4 == '0;
    for (int i = 1; i < 3; i++) begin
      weight_norm_r[i] <= weight_norm_r[i-1];
      weight_msb_r[i]  <= weight_msb_r[i-1];
      weight_zero_r[i] <= weight_zero_r[i-1];
    end
  end

  // SCALE PRODUCT
  logic [S1_W-1:0] s1_r9;
  logic s1_valid_unused;
  logic signed [EXP_W:0] exp_r8;
  logic signed [EXP_W:0] exp_r9;
  logic zero_r8;
  logic zero_r9;
  logic signed [EXP_W:0] exp_sum;

  assign exp_sum = (EXP_W + 1)'(nvar_exp) + (EXP_W + 1)'(EXP_OFFSET) - (EXP_W + 1)'(weight_msb_r[2]);

  cup_mul_split #(
      .A_W      (MANT_W),
      .B_W      (MANT_W),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b0),
      .PRODUCT_W(S1_W)
  ) u_s1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (weight_norm_r[2]),
      .i_b      (nvar_recip),
      .i_addend ('0),
      .o_valid  (s1_valid_unused),
      .o_product(s1_r9)
  );

  always_ff @(posedge i_clk) begin
    exp_r8  <= exp_sum;
    zero_r8 <= weight_zero_r[2];
    exp_r9  <= exp_r8;
    zero_r9 <= zero_r8;
  end

  // SCALE LEADING ONE
  logic [S1_EXP_W-1:0] s1_msb;
  logic [S1_W-1:0] s1_r10;
  logic [S1_EXP_W-1:0] s1_msb_r10;
  logic signed [EXP_W:0] exp_r10;
  logic zero_r10;

  always_comb begin
    s1_msb = '0;
    for (int i = 0; i < S1_W; i++) begin
      if (s1_r9[i]) begin
        s1_msb = S1_EXP_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r10     <= s1_r9;
    s1_msb_r10 <= s1_msb;
    exp_r10    <= exp_r9;
    zero_r10   <= zero_r9;
  end

  // SCALE NORMALIZE
  /* verilator lint_off UNUSEDSIGNAL */
  logic [S1_W+SCALE_W-2:0] s1_padded;  // bits above the mantissa are zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SCALE_W:0] scale;
  logic signed [EXP_W-1:0] exponent_r11;

  assign s1_padded = {s1_r10, (SCALE_W - 1)'(0)} >> s1_msb_r10;
  assign scale = zero_r10 ? '0 : $signed({1'b0, s1_padded[SCALE_W-1:0]});

  // A zero weight (llr_scale 0 or no modulation) gives a zero scale, and the
  // exponent is held at zero so that the final shift stays in range.
  always_ff @(posedge i_clk) begin
    exponent_r11 <= zero_r10 ? '0 : EXP_W'(exp_r10 - $signed((EXP_W + 1)'(s1_msb_r10)));
  end

  // DEMAPPER COPIES
  // Each LLR bit of each dimension takes a scale register of its own, zero when
  // the modulation does not use the bit, where its line is zero anyway. The Q
  // dimension gets the negated scale. Synthesis cannot join registers that
  // differ, so each one loads the multipliers of a single LLR bit.
  logic [DIM_BITS-1:0][SCALE_W:0] scale_i_r11;
  logic [DIM_BITS-1:0][SCALE_W:0] scale_q_r11;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      scale_i_r11[b] <= int'(modulation_r[10]) >= b ? scale : '0;
      scale_q_r11[b] <= int'(modulation_r[10]) >= b ? -scale : '0;
    end
  end

  assign o_scale_i  = scale_i_r11;
  assign o_scale_q  = scale_q_r11;
  assign o_exponent = exponent_r11;

endmodule
