// Two-stage signed by unsigned multiplier for the time-base loop.
module cup_timebase_mul (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic signed [31:0] i_a,
    input  logic        [15:0] i_b,
    output logic signed [47:0] o_p
);

  localparam int unsigned A_W = 32;
  localparam int unsigned B_W = 16;
  localparam int unsigned PRODUCT_W = 48;

  // SPLIT PRODUCT
  // The shared module splits its i_b, so the 32-bit operand goes there and is
  // split at bit 16. The loop reads the product on fixed sequencer steps, so
  // the valid is held high and serves only the shared module's own check.
  logic product_valid_unused;

  cup_mul_split #(
      .A_W      (B_W),
      .B_W      (A_W),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b1),
      .PRODUCT_W(PRODUCT_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (i_b),
      .i_b      (i_a),
      .i_addend ('0),
      .o_valid  (product_valid_unused),
      .o_product(o_p)
  );

endmodule
