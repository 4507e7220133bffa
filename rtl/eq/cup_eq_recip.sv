// Pipelined reciprocal: normalize, table seed and one Newton step.
module cup_eq_recip #(
    parameter  int unsigned IN_W   = 32,
    parameter  int unsigned EXP_W  = $clog2(IN_W),
    localparam int unsigned MANT_W = 18
) (
    input  logic              i_clk,
    input  logic [  IN_W-1:0] i_value,
    output logic [MANT_W-1:0] o_recip,    // 1/value = o_recip * 2^-(o_exponent + 17)
    output logic [ EXP_W-1:0] o_exponent
);

  localparam int unsigned FRAC_W = MANT_W - 1;
  localparam int unsigned INDEX_W = 7;
  localparam int unsigned PAD_W = IN_W + FRAC_W;

  // LEADING ONE
  logic [ IN_W-1:0] value;
  logic [EXP_W-1:0] msb;
  logic [ IN_W-1:0] value_r1;
  logic [EXP_W-1:0] msb_r1;

  // A zero input is taken as one
  assign value = (i_value == '0) ? 1 : i_value;

  always_comb begin
    msb = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (value[i]) begin
        msb = EXP_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    value_r1 <= value;
    msb_r1   <= msb;
  end

  // NORMALIZE
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ PAD_W-1:0] padded;  // bits above the mantissa are zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] mant_r2;
  logic [ EXP_W-1:0] msb_r2;

  assign padded = {value_r1, FRAC_W'(0)} >> msb_r1;

  always_ff @(posedge i_clk) begin
    mant_r2 <= padded[MANT_W-1:0];
    msb_r2  <= msb_r1;
  end

  // SEED
  logic [MANT_W-1:0] seed;
  logic [MANT_W-1:0] seed_r3;
  logic [MANT_W-1:0] mant_r3;
  logic [ EXP_W-1:0] msb_r3;

  cup_eq_recip_seed u_seed (
      .i_index(mant_r2[FRAC_W-1-:INDEX_W]),
      .o_seed (seed)
  );

  always_ff @(posedge i_clk) begin
    seed_r3 <= seed;
    mant_r3 <= mant_r2;
    msb_r3  <= msb_r2;
  end

  // NEWTON PRODUCT
  // Both Newton products are taken as two halves of the seed or of the first
  // product, and each is summed in the stage after its halves.
  localparam int unsigned HALF_W = MANT_W / 2;
  localparam int unsigned PART_W = MANT_W + HALF_W;

  logic [PART_W-1:0] product_low_r4;
  logic [PART_W-1:0] product_high_r4;
  logic [MANT_W-1:0] seed_r4;
  logic [ EXP_W-1:0] msb_r4;

  always_ff @(posedge i_clk) begin
    product_low_r4  <= PART_W'(mant_r3) * PART_W'(seed_r3[HALF_W-1:0]);
    product_high_r4 <= PART_W'(mant_r3) * PART_W'(seed_r3[MANT_W-1:HALF_W]);
    seed_r4         <= seed_r3;
    msb_r4          <= msb_r3;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*MANT_W-1:0] product;  // truncated to Q2.17
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W:0] product_r5;
  logic [MANT_W-1:0] seed_r5;
  logic [EXP_W-1:0] msb_r5;

  assign product = ((2 * MANT_W)'(product_high_r4) << HALF_W) + (2 * MANT_W)'(product_low_r4);

  always_ff @(posedge i_clk) begin
    product_r5 <= product[FRAC_W+:MANT_W+1];
    seed_r5    <= seed_r4;
    msb_r5     <= msb_r4;
  end

  // NEWTON CORRECTION
  // seed * (2 - product) is taken as 2 seed - seed * product. The product stays
  // near 1.0, so the difference never wraps and the result is exact.
  localparam int unsigned CORR_W = MANT_W + 1;
  localparam int unsigned CORR_HALF_W = CORR_W - HALF_W;

  logic [MANT_W+HALF_W-1:0] refine_low_r6;
  logic [MANT_W+CORR_HALF_W-1:0] refine_high_r6;
  logic [MANT_W-1:0] seed_r6;
  logic [EXP_W-1:0] msb_r6;

  always_ff @(posedge i_clk) begin
    refine_low_r6 <= (MANT_W + HALF_W)'(seed_r5) * (MANT_W + HALF_W)'(product_r5[HALF_W-1:0]);
    refine_high_r6 <= (MANT_W + CORR_HALF_W)'(seed_r5) *
        (MANT_W + CORR_HALF_W)'(product_r5[CORR_W-1:HALF_W]);
    seed_r6 <= seed_r5;
    msb_r6 <= msb_r5;
  end

  // NEWTON RESULT
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*MANT_W:0] refined;  // truncated to Q1.17
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] recip_r7;
  logic [ EXP_W-1:0] msb_r7;

  assign refined = ((2 * MANT_W + 1)'(seed_r6) << (FRAC_W + 1)) -
      ((2 * MANT_W + 1)'(refine_high_r6) << HALF_W) - (2 * MANT_W + 1)'(refine_low_r6);

  always_ff @(posedge i_clk) begin
    recip_r7 <= refined[FRAC_W+:MANT_W];
    msb_r7   <= msb_r6;
  end

  assign o_recip    = recip_r7;
  assign o_exponent = msb_r7;

endmodule
