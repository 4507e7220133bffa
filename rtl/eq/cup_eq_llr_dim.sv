// Max-log LLRs of the four Gray PAM bits of one dimension.
module cup_eq_llr_dim
  import cup_pkg::*;
  import cup_eq_pkg::*;
#(
    parameter bit NEGATED = 1'b0  // i_scale carries the negated scale
) (
    input logic i_clk,
    input logic signed [UF_W-1:0] i_uf,  // A-free symbol, Q.4
    input logic [WP_W-1:0] i_wp,  // A * P, Q.4
    input mod_e i_modulation,
    input logic [DIM_BITS-1:0][SCALE_W:0] i_scale,  // five stages after i_uf, per bit
    input logic [SR_W-1:0] i_shift,  // ten stages after i_uf
    output logic [DIM_BITS-1:0][LLR_W-1:0] o_llr  // twelve stages after i_uf
);

  localparam int unsigned LEVELS = 7;
  localparam int unsigned CMP_W = WP_W + 5;
  localparam int unsigned HALF_W = SCALE_W / 2;
  localparam int unsigned MAG_W = LINE_W + SCALE_W;
  localparam int unsigned PAD_W = LLR_SCALE_FRAC_W + 1;
  localparam int unsigned ROUND_W = LLR_W + 1;

  // THRESHOLDS
  logic [LEVELS:1][CMP_W-1:0] threshold_r8;
  logic signed [UF_W-1:0] uf_r8;
  logic [WP_W-1:0] wp_r8;
  logic [CMP_W-1:0] wp2;
  logic [CMP_W-1:0] wp4;
  logic [CMP_W-1:0] wp8;
  logic [CMP_W-1:0] wp16;
  mod_e modulation_r8;

  assign wp2  = CMP_W'(i_wp) << 1;
  assign wp4  = CMP_W'(i_wp) << 2;
  assign wp8  = CMP_W'(i_wp) << 3;
  assign wp16 = CMP_W'(i_wp) << 4;

  always_ff @(posedge i_clk) begin
    threshold_r8[1] <= wp2;
    threshold_r8[2] <= wp4;
    threshold_r8[3] <= wp4 + wp2;
    threshold_r8[4] <= wp8;
    threshold_r8[5] <= wp8 + wp2;
    threshold_r8[6] <= wp8 + wp4;
    threshold_r8[7] <= wp16 - wp2;
    uf_r8           <= i_uf;
    wp_r8           <= i_wp;
    modulation_r8   <= i_modulation;
  end

  // REGION
  logic signed [CMP_W:0] uf_wide;
  logic [REGION_W-1:0] region;
  logic [REGION_W-1:0] region_r9;
  logic signed [UF_W-1:0] uf_r9;
  logic [WP_W-1:0] wp_r9;
  mod_e modulation_r9;

  // Region r covers 2(r-8) <= u/w < 2(r-7) in level units, clamped to 0..15
  assign uf_wide = (CMP_W + 1)'(uf_r8);

  always_comb begin
    region = REGION_W'(uf_wide >= 0);
    for (int j = 1; j <= LEVELS; j++) begin
      region = region + REGION_W'(uf_wide >= $signed({1'b0, threshold_r8[j]}));
      region = region + REGION_W'(uf_wide >= -$signed({1'b0, threshold_r8[j]}));
    end
  end

  always_ff @(posedge i_clk) begin
    region_r9     <= region;
    uf_r9         <= uf_r8;
    wp_r9         <= wp_r8;
    modulation_r9 <= modulation_r8;
  end

  // LINE TABLE
  logic signed [ALPHA_W-1:0] alpha[DIM_BITS];
  logic signed [BETA_W-1:0] beta[DIM_BITS];
  logic signed [ALPHA_W-1:0] alpha_r10[DIM_BITS];
  logic signed [BETA_W-1:0] beta_r10[DIM_BITS];
  logic signed [UF_W-1:0] uf_r10[DIM_BITS];
  logic [WP_W-1:0] wp_r10[DIM_BITS];

  for (genvar b = 0; b < DIM_BITS; b++) begin : g_table
    cup_eq_llr_table u_table (
        .i_modulation(modulation_r9),
        .i_bit       (2'(b)),
        .i_region    (region_r9),
        .o_alpha     (alpha[b]),
        .o_beta      (beta[b])
    );
  end

  // Each bit takes its own copy of uf and W, zero where the modulation does
  // not use the bit and its line is zero anyway. The copies differ, so
  // synthesis keeps them apart and each loads the multipliers of one bit.
  always_ff @(posedge i_clk) begin
    alpha_r10 <= alpha;
    beta_r10  <= beta;
    for (int b = 0; b < DIM_BITS; b++) begin
      uf_r10[b] <= int'(modulation_r9) >= b ? uf_r9 : '0;
      wp_r10[b] <= int'(modulation_r9) >= b ? wp_r9 : '0;
    end
  end

  // LINE TERMS
  logic signed [LINE_W-1:0] slope_r11 [DIM_BITS];
  logic signed [LINE_W-1:0] offset_r11[DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      slope_r11[b]  <= LINE_W'(alpha_r10[b]) * LINE_W'(uf_r10[b]);
      offset_r11[b] <= LINE_W'(beta_r10[b]) * LINE_W'($signed({1'b0, wp_r10[b]}));
    end
  end

  // LINE VALUE
  logic signed [LINE_W-1:0] line_r12[DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      line_r12[b] <= slope_r11[b] + offset_r11[b];
    end
  end

  // SCALE PARTIAL PRODUCTS
  // line * scale is taken as four products of the line's and the scale's
  // halves, summed pairwise in the next stage.
  localparam int unsigned LINE_LOW_W = 16;
  localparam int unsigned QUARTER_W = LINE_LOW_W + HALF_W + 2;
  localparam int unsigned PAIR_W = QUARTER_W + HALF_W + 1;

  typedef logic signed [QUARTER_W-1:0] quarter_t;
  typedef logic signed [PAIR_W-1:0] pair_t;

  quarter_t low_low_r13  [DIM_BITS];
  quarter_t low_high_r13 [DIM_BITS];
  quarter_t high_low_r13 [DIM_BITS];
  quarter_t high_high_r13[DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      quarter_t line_low;
      quarter_t line_high;
      quarter_t scale_low;
      quarter_t scale_high;
      line_low   = quarter_t'($signed({1'b0, line_r12[b][LINE_LOW_W-1:0]}));
      line_high  = quarter_t'($signed(line_r12[b][LINE_W-1:LINE_LOW_W]));
      scale_low  = quarter_t'($signed({1'b0, i_scale[b][HALF_W-1:0]}));
      scale_high = quarter_t'($signed(i_scale[b][SCALE_W:HALF_W]));
      low_low_r13[b]   <= line_low * scale_low;
      low_high_r13[b]  <= line_low * scale_high;
      high_low_r13[b]  <= line_high * scale_low;
      high_high_r13[b] <= line_high * scale_high;
    end
  end

  // SCALE PAIR SUMS
  pair_t low_r14 [DIM_BITS];  // line's low half times the scale
  pair_t high_r14[DIM_BITS];  // line's high half times the scale

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      low_r14[b]  <= (pair_t'(low_high_r13[b]) <<< HALF_W) + pair_t'(low_low_r13[b]);
      high_r14[b] <= (pair_t'(high_high_r13[b]) <<< HALF_W) + pair_t'(high_low_r13[b]);
    end
  end

  // SCALE SUM
  // The sum is split at SUM_LOW_W bits above the line's low half, and the high
  // lane takes the low lane's carry one stage later.
  localparam int unsigned SUM_LOW_W = 20;
  localparam int unsigned SUM_HIGH_W = MAG_W - LINE_LOW_W - SUM_LOW_W;

  logic [LINE_LOW_W-1:0] bottom_r15[DIM_BITS];
  logic [SUM_LOW_W-1:0] sum_low_r15[DIM_BITS];
  logic sum_carry_r15[DIM_BITS];
  logic signed [SUM_HIGH_W-1:0] high_term_r15[DIM_BITS];
  logic signed [SUM_HIGH_W-1:0] low_term_r15[DIM_BITS];
  logic signed [MAG_W-1:0] product_r16[DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      logic signed [MAG_W-LINE_LOW_W-1:0] upper_high;
      logic signed [MAG_W-LINE_LOW_W-1:0] upper_low;
      upper_high = (MAG_W - LINE_LOW_W)'(high_r14[b]);
      upper_low  = (MAG_W - LINE_LOW_W)'(low_r14[b] >>> LINE_LOW_W);
      bottom_r15[b] <= low_r14[b][LINE_LOW_W-1:0];
      {sum_carry_r15[b], sum_low_r15[b]} <= {1'b0, upper_high[SUM_LOW_W-1:0]} +
          {1'b0, upper_low[SUM_LOW_W-1:0]};
      high_term_r15[b] <= SUM_HIGH_W'(upper_high >>> SUM_LOW_W);
      low_term_r15[b] <= SUM_HIGH_W'(upper_low >>> SUM_LOW_W);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      product_r16[b] <= {
        high_term_r15[b] + low_term_r15[b] + SUM_HIGH_W'(sum_carry_r15[b]),
        sum_low_r15[b],
        bottom_r15[b]
      };
    end
  end

  // MAGNITUDE
  logic [DIM_BITS-1:0][MAG_W-1:0] magnitude_r17;
  logic [DIM_BITS-1:0] negative_r17;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      negative_r17[b]  <= NEGATED ? product_r16[b] > 0 : product_r16[b] < 0;
      magnitude_r17[b] <= product_r16[b] < 0 ? -product_r16[b] : product_r16[b];
    end
  end

  // SHIFT AND SATURATE
  // The padding holds the scale's six fraction bits and one rounding bit.
  logic [DIM_BITS-1:0][MAG_W+PAD_W-1:0] doubled;
  logic [DIM_BITS-1:0][ROUND_W-1:0] halves_r18;
  logic [DIM_BITS-1:0] negative_r18;

  always_comb begin
    for (int b = 0; b < DIM_BITS; b++) begin
      doubled[b] = {magnitude_r17[b], PAD_W'(0)} >> i_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      halves_r18[b]   <= doubled[b] > (MAG_W + PAD_W)'(2 * LLR_MAX) ? ROUND_W'(2 * LLR_MAX) :
          ROUND_W'(doubled[b]);
      negative_r18[b] <= negative_r17[b];
    end
  end

  // ROUND
  logic [DIM_BITS-1:0][LLR_W-1:0] rounded;
  logic [DIM_BITS-1:0][LLR_W-1:0] llr_r19;

  always_comb begin
    for (int b = 0; b < DIM_BITS; b++) begin
      rounded[b] = LLR_W'((halves_r18[b] + ROUND_W'(1)) >> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      llr_r19[b] <= negative_r18[b] ? -rounded[b] : rounded[b];
    end
  end

  assign o_llr = llr_r19;

endmodule
