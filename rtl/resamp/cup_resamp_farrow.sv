// Cubic Farrow interpolator with four 8-tap branch filters and a Horner evaluation.
module cup_resamp_farrow
  import cup_pkg::*;
  import cup_resamp_farrow_pkg::*;
#(
    parameter int unsigned MU_W = 16
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_item,                   // new base sample in the window
    input  cplx16_t            i_window  [FARROW_TAPS],  // x[n+4] first, x[n-3] last
    input  logic               i_use_prev,               // one cycle after the window
    input  logic    [MU_W-1:0] i_mu,                     // one cycle after the window
    output cplx16_t            o_data                    // 14 cycles after the decision
);

  // FORMATS
  localparam int unsigned PRODUCT_W = SAMPLE_W + FARROW_COEF_W;
  localparam int unsigned PRODUCT_DROP = FARROW_FRAC_W - 4;  // branch values in 2^-4 LSB
  localparam int unsigned TERM_W = PRODUCT_W - PRODUCT_DROP;
  localparam int unsigned BRANCH_W = TERM_W + 3;
  localparam int unsigned BRANCH_SHIFT = 2;  // Horner values in 2^-2 LSB
  localparam int unsigned HORNER_W = 22;
  localparam int unsigned ACC_LOW_W = HORNER_W - SAMPLE_W;  // low bits of the split multiplicand
  localparam int unsigned HIGH_PRODUCT_W = SAMPLE_W + MU_W + 1;
  localparam int unsigned MU_LOW_W = MU_W / 2;
  localparam int unsigned HALF_PRODUCT_W = SAMPLE_W + MU_W - MU_LOW_W + 1;
  localparam int unsigned LOW_PRODUCT_W = ACC_LOW_W + MU_W;
  localparam int unsigned JOIN_W = HIGH_PRODUCT_W + 1;
  localparam int unsigned STEPS = FARROW_ORDER - 1;
  localparam int unsigned STEP_STAGES = 3;  // partial products, join, add
  localparam int unsigned LAST_STAGE = 5 + STEPS * STEP_STAGES;  // last Horner sum
  localparam int unsigned QUADS = FARROW_TAPS / 4;
  localparam int unsigned PARTS = 2;  // I and Q

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [BRANCH_W-1:0] branch_t;
  typedef logic signed [HORNER_W-1:0] horner_t;
  typedef logic signed [HALF_PRODUCT_W-1:0] half_product_t;
  typedef logic [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [JOIN_W-1:0] join_t;

  // Bias corrections for the truncations: half an LSB for each of the eight
  // terms plus the rounding of the branch shift.
  localparam branch_t BRANCH_ROUND = branch_t'(FARROW_TAPS / 2 + (1 << (BRANCH_SHIFT - 1)));
  localparam horner_t OUT_ROUND = horner_t'(1) <<< (BRANCH_SHIFT - 1);
  localparam horner_t SAMPLE_MAX = horner_t'((1 << (SAMPLE_W - 1)) - 1);
  localparam horner_t SAMPLE_MIN = -horner_t'(1 << (SAMPLE_W - 1));

  // BRANCH FILTERS
  // Each constant product is split into a product with the coefficient's signed
  // high half and one with its unsigned low half, and the next stage joins them
  // and truncates. Four terms are then summed in one stage, so the branch value
  // is ready at stage 4 as with a single product.
  localparam int unsigned COEF_SPLIT = FARROW_COEF_W / 2;
  localparam int unsigned COEF_HIGH_W = FARROW_COEF_W - COEF_SPLIT;
  localparam int unsigned TAP_HIGH_W = SAMPLE_W + COEF_HIGH_W;
  localparam int unsigned TAP_LOW_W = SAMPLE_W + COEF_SPLIT + 1;

  typedef logic signed [TAP_HIGH_W-1:0] tap_high_t;
  typedef logic signed [TAP_LOW_W-1:0] tap_low_t;

  tap_high_t tap_high_r[PARTS] [FARROW_ORDER] [FARROW_TAPS];
  tap_low_t  tap_low_r [PARTS] [FARROW_ORDER] [FARROW_TAPS];
  term_t     term_r    [PARTS] [FARROW_ORDER] [FARROW_TAPS];
  branch_t   quad_r    [PARTS] [FARROW_ORDER] [      QUADS];
  branch_t   branch_r  [PARTS] [FARROW_ORDER];
  horner_t   prev_r    [PARTS] [FARROW_ORDER];
  logic      item_r    [  1:4];

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    for (genvar k = 0; k < FARROW_ORDER; k++) begin : g_branch
      for (genvar tap = 0; tap < FARROW_TAPS; tap++) begin : g_tap
        logic signed [COEF_HIGH_W-1:0] coef_high;
        logic [COEF_SPLIT-1:0] coef_low;
        logic signed [SAMPLE_W-1:0] sample;

        // Tap j of the table multiplies x[n-3+j], which sits at window[7-j]
        assign sample = part == 0 ? i_window[FARROW_TAPS-1-tap].i : i_window[FARROW_TAPS-1-tap].q;
        assign coef_high = COEF_HIGH_W'(FARROW_COEF[k][tap] >>> COEF_SPLIT);
        assign coef_low = FARROW_COEF[k][tap][COEF_SPLIT-1:0];

        always_ff @(posedge i_clk) begin
          tap_high_r[part][k][tap] <= TAP_HIGH_W'(sample) * TAP_HIGH_W'(coef_high);
          tap_low_r[part][k][tap] <= TAP_LOW_W'(sample) * TAP_LOW_W'($signed({1'b0, coef_low}));
          term_r[part][k][tap] <= term_t'(((PRODUCT_W'(tap_high_r[part][k][tap]) <<< COEF_SPLIT) +
              PRODUCT_W'(tap_low_r[part][k][tap])) >>> PRODUCT_DROP);
        end
      end

      always_ff @(posedge i_clk) begin
        for (int quad = 0; quad < QUADS; quad++) begin
          quad_r[part][k][quad] <= branch_t'(term_r[part][k][4*quad]) +
              branch_t'(term_r[part][k][4*quad+1]) + branch_t'(term_r[part][k][4*quad+2]) +
              branch_t'(term_r[part][k][4*quad+3]);
        end
        branch_r[part][k] <= quad_r[part][k][0] + quad_r[part][k][1] + BRANCH_ROUND;
      end

      // Branch values of the previous base sample
      always_ff @(posedge i_clk) begin
        if (item_r[4]) begin
          prev_r[part][k] <= horner_t'(branch_r[part][k] >>> BRANCH_SHIFT);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= 4; stage++) begin
        item_r[stage] <= 1'b0;
      end
    end else begin
      item_r[1] <= i_item;
      item_r[2] <= item_r[1];
      item_r[3] <= item_r[2];
      item_r[4] <= item_r[3];
    end
  end

  // DECISION ALIGNMENT
  logic            use_prev_r[                       2:4];
  logic [MU_W-1:0] mu_r      [2:LAST_STAGE-STEP_STAGES+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_prev_r[2] <= 1'b0;
      use_prev_r[3] <= 1'b0;
      use_prev_r[4] <= 1'b0;
    end else begin
      use_prev_r[2] <= i_use_prev;
      use_prev_r[3] <= use_prev_r[2];
      use_prev_r[4] <= use_prev_r[3];
    end
  end

  always_ff @(posedge i_clk) begin
    mu_r[2] <= i_mu;
    for (int stage = 3; stage <= LAST_STAGE - STEP_STAGES + 1; stage++) begin
      mu_r[stage] <= mu_r[stage-1];
    end
  end

  // HORNER EVALUATION
  // Stage 5 selects the base, then each of the three steps takes three stages.
  // The 22-bit value is split into a 16-bit signed high part and a 6-bit low
  // part, and the high part's product is taken in two halves of mu, so each
  // multiply is at most 16x9. The join sums the three partial products in one
  // stage. The result equals the full 22x17 product.
  //
  // The Q lane runs one stage behind the I lane and joins and adds its last
  // step in one stage. Each step of each lane therefore reads mu from its own
  // stage of the mu pipeline, which synthesis cannot merge, and no mu bit
  // loads the multipliers of both lanes.
  horner_t                      coef_r      [PARTS] [5:LAST_STAGE-1] [FARROW_ORDER];
  half_product_t                high_low_r  [PARTS] [         STEPS];
  half_product_t                high_high_r [PARTS] [         STEPS];
  low_product_t                 low_r       [PARTS] [         STEPS];
  horner_t                      acc_r       [PARTS] [         STEPS];
  horner_t                      multiplicand[PARTS] [         STEPS];
  horner_t                      out_round   [PARTS];
  cplx16_t                      data_r;
  logic                         sat         [PARTS];
  logic          [SAMPLE_W-1:0] clamped     [PARTS];

  for (genvar part = 0; part < PARTS; part++) begin : g_horner
    localparam int unsigned SKEW = part;

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < FARROW_ORDER; k++) begin
        coef_r[part][5][k] <= use_prev_r[4] ? prev_r[part][k] :
            horner_t'(branch_r[part][k] >>> BRANCH_SHIFT);
      end
      for (int stage = 6; stage < LAST_STAGE; stage++) begin
        coef_r[part][stage] <= coef_r[part][stage-1];
      end
    end

    assign multiplicand[part][0] = coef_r[part][5+SKEW][FARROW_ORDER-1];
    for (genvar step = 1; step < STEPS; step++) begin : g_chain
      assign multiplicand[part][step] = acc_r[part][step-1];
    end

    for (genvar step = 0; step < STEPS; step++) begin : g_step
      localparam int unsigned FIRST = 6 + SKEW + step * STEP_STAGES;
      localparam bit JOIN_ADD = SKEW == 1 && step == STEPS - 1;

      always_ff @(posedge i_clk) begin
        high_low_r[part][step] <= half_product_t'($signed(
            multiplicand[part][step][HORNER_W-1:ACC_LOW_W]
        )) * half_product_t'($signed(
            {1'b0, mu_r[FIRST-1][MU_LOW_W-1:0]}
        ));
        high_high_r[part][step] <= half_product_t'($signed(
            multiplicand[part][step][HORNER_W-1:ACC_LOW_W]
        )) * half_product_t'($signed(
            {1'b0, mu_r[FIRST-1][MU_W-1:MU_LOW_W]}
        ));
        low_r[part][step] <= multiplicand[part][step][ACC_LOW_W-1:0] * mu_r[FIRST-1];
      end

      if (JOIN_ADD) begin : g_join_add
        // The coefficient enters above the dropped bits, so the shifted sum
        // equals the shifted join plus the coefficient.
        localparam int unsigned DROP = MU_W - ACC_LOW_W;
        localparam int unsigned SUM_W = HORNER_W + DROP;

        logic signed [SUM_W-1:0] sum;

        assign sum = (SUM_W'(high_high_r[part][step]) <<< MU_LOW_W) +
            SUM_W'(high_low_r[part][step]) + SUM_W'(low_r[part][step] >> ACC_LOW_W) +
            (SUM_W'(coef_r[part][FIRST][FARROW_ORDER-2-step]) <<< DROP);

        always_ff @(posedge i_clk) begin
          acc_r[part][step] <= horner_t'(sum >>> DROP);
        end
      end else begin : g_join
        join_t join_r;

        always_ff @(posedge i_clk) begin
          join_r <= (JOIN_W'(high_high_r[part][step]) <<< MU_LOW_W) +
              JOIN_W'(high_low_r[part][step]) + JOIN_W'(low_r[part][step] >> ACC_LOW_W);
          acc_r[part][step] <= horner_t'(join_r >>> (MU_W - ACC_LOW_W)) +
              coef_r[part][FIRST+1][FARROW_ORDER-2-step];
        end
      end
    end

    assign out_round[part] = (acc_r[part][STEPS-1] + OUT_ROUND) >>> BRANCH_SHIFT;
    assign sat[part] = out_round[part] > SAMPLE_MAX || out_round[part] < SAMPLE_MIN;
    assign clamped[part] = sat[part] ? (out_round[part][HORNER_W-1] ? SAMPLE_MIN[SAMPLE_W-1:0] :
        SAMPLE_MAX[SAMPLE_W-1:0]) : out_round[part][SAMPLE_W-1:0];
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    data_r.i <= clamped[0];
    data_r.q <= clamped[1];
  end

  assign o_data = data_r;

endmodule
