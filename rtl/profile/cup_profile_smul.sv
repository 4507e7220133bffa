// Serial multiplier of a wide unsigned value by a 16-bit factor, one limb a cycle.
module cup_profile_smul #(
    parameter int unsigned LIMBS = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_start,
    input  logic [ 16*LIMBS-1:0] i_value,
    input  logic [         15:0] i_factor,
    output logic                 o_done,
    output logic [16*LIMBS+15:0] o_product
);

  localparam int unsigned COUNT_W = $clog2(LIMBS + 2);

  logic [16*LIMBS-1:0] value_r;
  logic [15:0] factor_r;
  logic [COUNT_W-1:0] count_r;
  logic busy_r;
  logic part_valid_r;
  logic product_valid;
  logic [31:0] product;
  logic [16:0] carry_r;
  logic [16*LIMBS-1:0] digits_r;
  logic [32:0] sum;

  // LIMB SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      count_r <= '0;
      part_valid_r <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_done <= 1'b0;
      part_valid_r <= busy_r;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= '0;
      end else if (busy_r) begin
        count_r <= count_r + 1'b1;
        if (count_r == COUNT_W'(LIMBS - 1)) begin
          busy_r <= 1'b0;
        end
      end
      if (product_valid && !part_valid_r) begin
        o_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      value_r  <= i_value;
      factor_r <= i_factor;
    end else if (busy_r) begin
      value_r <= value_r >> 16;
    end
  end

  // LIMB PRODUCT
  // The 16 x 16 product takes two stages, two 16 x 8 halves and their sum,
  // because one stage missed the clock at the slow corner.
  cup_mul_split #(
      .A_W      (16),
      .B_W      (16),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b0),
      .PRODUCT_W(32)
  ) u_limb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (busy_r),
      .i_a      (value_r[15:0]),
      .i_b      (factor_r),
      .i_addend ('0),
      .o_valid  (product_valid),
      .o_product(product)
  );

  // CARRY CHAIN
  assign sum = 33'(product) + 33'(carry_r);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      carry_r  <= '0;
      digits_r <= '0;
    end else if (product_valid) begin
      carry_r  <= sum[32:16];
      digits_r <= {sum[15:0], digits_r[16*LIMBS-1:16]};
    end
  end

  assign o_product = {carry_r[15:0], digits_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !busy_r && !part_valid_r && !product_valid);
  a_carry_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !carry_r[16]);
`endif

endmodule
