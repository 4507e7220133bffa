// Two-stage signed by unsigned multiplier for the time-base loop.
module cup_timebase_mul (
    input  logic               i_clk,
    input  logic signed [31:0] i_a,
    input  logic        [15:0] i_b,
    output logic signed [47:0] o_p
);

  logic        [31:0] low_r;
  logic signed [31:0] high_r;  // |a_high * b| < 2^31
  logic signed [47:0] p_r;

  // PARTIAL PRODUCTS
  always_ff @(posedge i_clk) begin
    low_r  <= i_a[15:0] * i_b;
    high_r <= 32'($signed(i_a[31:16]) * $signed({1'b0, i_b}));
  end

  // SUM
  always_ff @(posedge i_clk) begin
    p_r[15:0]  <= low_r[15:0];
    p_r[47:16] <= high_r + {16'b0, low_r[31:16]};
  end

  assign o_p = p_r;

endmodule
