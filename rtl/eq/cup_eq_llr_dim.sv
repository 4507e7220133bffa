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
    input logic [SR_W-1:0] i_shift,  // nine stages after i_uf
    output logic [DIM_BITS-1:0][LLR_W-1:0] o_llr  // eleven stages after i_uf
);

  localparam int unsigned LEVELS = 7;
  localparam int unsigned CMP_W = WP_W + 5;
  localparam int unsigned HALF_W = SCALE_W / 2;
  localparam int unsigned PART_W = LINE_W + HALF_W;
  localparam int unsigned MAG_W = LINE_W + SCALE_W;
  localparam int unsigned PAD_W = LLR_SCALE_FRAC_W + 1;
  localparam int unsigned ROUND_W = LLR_W + 1;

  // THRESHOLDS
  logic [LEVELS:1][CMP_W-1:0] threshold_r6;
  logic signed [UF_W-1:0] uf_r6;
  logic [WP_W-1:0] wp_r6;
  logic [CMP_W-1:0] wp2;
  logic [CMP_W-1:0] wp4;
  logic [CMP_W-1:0] wp8;
  logic [CMP_W-1:0] wp16;
  mod_e modulation_r6;

  assign wp2  = CMP_W'(i_wp) << 1;
  assign wp4  = CMP_W'(i_wp) << 2;
  assign wp8  = CMP_W'(i_wp) << 3;
  assign wp16 = CMP_W'(i_wp) << 4;

  always_ff @(posedge i_clk) begin
    threshold_r6[1] <= wp2;
    threshold_r6[2] <= wp4;
    threshold_r6[3] <= wp4 + wp2;
    threshold_r6[4] <= wp8;
    threshold_r6[5] <= wp8 + wp2;
    threshold_r6[6] <= wp8 + wp4;
    threshold_r6[7] <= wp16 - wp2;
    uf_r6           <= i_uf;
    wp_r6           <= i_wp;
    modulation_r6   <= i_modulation;
  end

  // REGION
  logic signed [CMP_W:0] uf_wide;
  logic [REGION_W-1:0] region;
  logic [REGION_W-1:0] region_r7;
  logic signed [UF_W-1:0] uf_r7;
  logic [WP_W-1:0] wp_r7;
  mod_e modulation_r7;

  // Region r covers 2(r-8) <= u/w < 2(r-7) in level units, clamped to 0..15
  assign uf_wide = (CMP_W + 1)'(uf_r6);

  always_comb begin
    region = REGION_W'(uf_wide >= 0);
    for (int j = 1; j <= LEVELS; j++) begin
      region = region + REGION_W'(uf_wide >= $signed({1'b0, threshold_r6[j]}));
      region = region + REGION_W'(uf_wide >= -$signed({1'b0, threshold_r6[j]}));
    end
  end

  always_ff @(posedge i_clk) begin
    region_r7     <= region;
    uf_r7         <= uf_r6;
    wp_r7         <= wp_r6;
    modulation_r7 <= modulation_r6;
  end

  // LINE TABLE
  logic signed [ALPHA_W-1:0] alpha[DIM_BITS];
  logic signed [BETA_W-1:0] beta[DIM_BITS];
  logic signed [ALPHA_W-1:0] alpha_r8[DIM_BITS];
  logic signed [BETA_W-1:0] beta_r8[DIM_BITS];
  logic signed [UF_W-1:0] uf_r8;
  logic [WP_W-1:0] wp_r8;

  for (genvar b = 0; b < DIM_BITS; b++) begin : g_table
    cup_eq_llr_table u_table (
        .i_modulation(modulation_r7),
        .i_bit       (2'(b)),
        .i_region    (region_r7),
        .o_alpha     (alpha[b]),
        .o_beta      (beta[b])
    );
  end

  always_ff @(posedge i_clk) begin
    alpha_r8 <= alpha;
    beta_r8  <= beta;
    uf_r8    <= uf_r7;
    wp_r8    <= wp_r7;
  end

  // LINE TERMS
  logic signed [LINE_W-1:0] slope_r9 [DIM_BITS];
  logic signed [LINE_W-1:0] offset_r9[DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      slope_r9[b]  <= LINE_W'(alpha_r8[b]) * LINE_W'(uf_r8);
      offset_r9[b] <= LINE_W'(beta_r8[b]) * LINE_W'($signed({1'b0, wp_r8}));
    end
  end

  // LINE VALUE
  logic signed [LINE_W-1:0] line_r10[DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      line_r10[b] <= slope_r9[b] + offset_r9[b];
    end
  end

  // SCALE PARTIAL PRODUCTS
  logic signed [PART_W-1:0] part_low_r11 [DIM_BITS];
  logic signed [PART_W-1:0] part_high_r11[DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      part_low_r11[b]  <= PART_W'(line_r10[b]) * PART_W'($signed({1'b0, i_scale[b][HALF_W-1:0]}));
      part_high_r11[b] <= PART_W'(line_r10[b]) * PART_W'($signed(i_scale[b][SCALE_W:HALF_W]));
    end
  end

  // SCALE SUM
  // The sum is split at LOW_W bits, and the high lane takes the low lane's
  // carry one stage later.
  localparam int unsigned LOW_W = 26;
  localparam int unsigned HIGH_W = MAG_W - LOW_W;

  logic [LOW_W-1:0] sum_low_r12[DIM_BITS];
  logic sum_carry_r12[DIM_BITS];
  logic signed [HIGH_W-1:0] high_term_r12[DIM_BITS];
  logic signed [HIGH_W-1:0] low_term_r12[DIM_BITS];
  logic signed [MAG_W-1:0] product_r13[DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      {sum_carry_r12[b], sum_low_r12[b]} <= {1'b0, LOW_W'(MAG_W'(part_high_r11[b]) <<< HALF_W)} +
          {1'b0, LOW_W'(part_low_r11[b])};
      high_term_r12[b] <= HIGH_W'((MAG_W'(part_high_r11[b]) <<< HALF_W) >>> LOW_W);
      low_term_r12[b] <= HIGH_W'(MAG_W'(part_low_r11[b]) >>> LOW_W);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      product_r13[b] <= {
        high_term_r12[b] + low_term_r12[b] + HIGH_W'(sum_carry_r12[b]), sum_low_r12[b]
      };
    end
  end

  // MAGNITUDE
  logic [DIM_BITS-1:0][MAG_W-1:0] magnitude_r14;
  logic [DIM_BITS-1:0] negative_r14;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      negative_r14[b]  <= NEGATED ? product_r13[b] > 0 : product_r13[b] < 0;
      magnitude_r14[b] <= product_r13[b] < 0 ? -product_r13[b] : product_r13[b];
    end
  end

  // SHIFT AND SATURATE
  // The padding holds the scale's six fraction bits and one rounding bit.
  logic [DIM_BITS-1:0][MAG_W+PAD_W-1:0] doubled;
  logic [DIM_BITS-1:0][ROUND_W-1:0] halves_r15;
  logic [DIM_BITS-1:0] negative_r15;

  always_comb begin
    for (int b = 0; b < DIM_BITS; b++) begin
      doubled[b] = {magnitude_r14[b], PAD_W'(0)} >> i_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      halves_r15[b]   <= doubled[b] > (MAG_W + PAD_W)'(2 * LLR_MAX) ? ROUND_W'(2 * LLR_MAX) :
          ROUND_W'(doubled[b]);
      negative_r15[b] <= negative_r14[b];
    end
  end

  // ROUND
  logic [DIM_BITS-1:0][LLR_W-1:0] rounded;
  logic [DIM_BITS-1:0][LLR_W-1:0] llr_r16;

  always_comb begin
    for (int b = 0; b < DIM_BITS; b++) begin
      rounded[b] = LLR_W'((halves_r15[b] + ROUND_W'(1)) >> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < DIM_BITS; b++) begin
      llr_r16[b] <= negative_r15[b] ? -rounded[b] : rounded[b];
    end
  end

  assign o_llr = llr_r16;

endmodule
