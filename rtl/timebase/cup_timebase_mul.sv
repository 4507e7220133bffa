// Two-stage signed by unsigned multiplier for the time-base loop.
module cup_timebase_mul (
    input  logic               i_clk,
    input  logic signed [31:0] i_a,
    input  logic        [15:0] i_b,
    output logic signed [47:0] o_p
);

  localparam int unsigned A_W = 32;
  localparam int unsigned B_W = 16;
  localparam int unsigned PRODUCT_W = 48;

  // SPLIT PRODUCT
  // The shared module splits its i_b, so the 32-bit operand goes there and is
  // split at bit 16. The time base gives this product no reset. The valid pipe
  // is held in reset, because a free-running one starts from an unknown state,
  // and the product is checked below instead of in the shared module.
  logic product_valid_unused;

  cup_mul_split #(
      .A_W      (B_W),
      .B_W      (A_W),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b1),
      .PRODUCT_W(PRODUCT_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (1'b0),
      .i_valid  (1'b0),
      .i_a      (i_b),
      .i_b      (i_a),
      .i_addend ('0),
      .o_valid  (product_valid_unused),
      .o_product(o_p)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each attempt keeps its own product, so the check needs no reset.
  property p_product;
    logic signed [PRODUCT_W-1:0] expected;
    @(posedge i_clk) (!$isunknown(
        {i_a, i_b}
    ),
    expected = PRODUCT_W'(i_a) * PRODUCT_W'($signed({1'b0, i_b}))
    ) |-> ##2 o_p == expected;
  endproperty

  a_product :
  assert property (p_product)
  else $error("time-base product %0d wrong", o_p);
`endif

endmodule
