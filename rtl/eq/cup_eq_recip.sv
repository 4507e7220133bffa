// Pipelined reciprocal: normalize, table seed and one Newton step.
module cup_eq_recip #(
    parameter  int unsigned IN_W   = 32,
    parameter  int unsigned EXP_W  = $clog2(IN_W),
    localparam int unsigned MANT_W = 18
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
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
  localparam int unsigned PRODUCT_W = 2 * MANT_W;
  localparam int unsigned REFINED_W = 2 * MANT_W + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product_r5;  // truncated to Q2.17
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] seed_r4;
  logic [MANT_W-1:0] seed_r5;
  logic [EXP_W-1:0] msb_r4;
  logic [EXP_W-1:0] msb_r5;
  logic product_valid_unused;

  cup_mul_split #(
      .A_W      (MANT_W),
      .B_W      (MANT_W),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b0),
      .PRODUCT_W(PRODUCT_W)
  ) u_product (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (mant_r3),
      .i_b      (seed_r3),
      .i_addend ('0),
      .o_valid  (product_valid_unused),
      .o_product(product_r5)
  );

  always_ff @(posedge i_clk) begin
    seed_r4 <= seed_r3;
    msb_r4  <= msb_r3;
    seed_r5 <= seed_r4;
    msb_r5  <= msb_r4;
  end

  // NEWTON CORRECTION
  // seed * (2 - product) is taken as 2 seed - seed * product. The product stays
  // near 1.0, so the difference never wraps and the result is exact.
  localparam int unsigned CORR_W = MANT_W + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [REFINED_W-1:0] refined_r7;  // truncated to Q1.17
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] seed_r6;
  logic [EXP_W-1:0] msb_r6;
  logic [EXP_W-1:0] msb_r7;
  logic refined_valid_unused;

  cup_mul_split #(
      .A_W      (MANT_W),
      .B_W      (CORR_W),
      .LOW_W    (MANT_W / 2),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b0),
      .SUBTRACT (1'b1),
      .PRODUCT_W(REFINED_W)
  ) u_refine (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (seed_r5),
      .i_b      (product_r5[FRAC_W+:CORR_W]),
      .i_addend (REFINED_W'(seed_r6) << (FRAC_W + 1)),
      .o_valid  (refined_valid_unused),
      .o_product(refined_r7)
  );

  always_ff @(posedge i_clk) begin
    seed_r6 <= seed_r5;
    msb_r6  <= msb_r5;
    msb_r7  <= msb_r6;
  end

  assign o_recip    = refined_r7[FRAC_W+:MANT_W];
  assign o_exponent = msb_r7;

endmodule
