// Product of two operands over two stages, the second operand split in two halves.
module cup_mul_split #(
    parameter int unsigned A_W       = 16,
    parameter int unsigned B_W       = 16,
    parameter int unsigned LOW_W     = B_W / 2,   // bits of i_b in the low half
    parameter bit          A_SIGNED  = 1'b1,
    parameter bit          B_SIGNED  = 1'b1,
    parameter bit          SUBTRACT  = 1'b0,      // i_addend minus the product
    parameter int unsigned PRODUCT_W = A_W + B_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic        [      A_W-1:0] i_a,
    input  logic        [      B_W-1:0] i_b,
    input  logic signed [PRODUCT_W-1:0] i_addend,  // one cycle after its operands
    output logic                        o_valid,
    output logic signed [PRODUCT_W-1:0] o_product  // i_addend + i_a * i_b or - i_a * i_b, wrapping
);

  localparam int unsigned HIGH_W = B_W - LOW_W;
  localparam int unsigned A_EXT_W = A_W + (A_SIGNED ? 0 : 1);
  localparam int unsigned HIGH_EXT_W = HIGH_W + (B_SIGNED ? 0 : 1);
  localparam int unsigned LOW_PART_W = A_EXT_W + LOW_W + 1;
  localparam int unsigned HIGH_PART_W = A_EXT_W + HIGH_EXT_W;

  typedef logic signed [LOW_PART_W-1:0] low_part_t;
  typedef logic signed [HIGH_PART_W-1:0] high_part_t;

  // OPERANDS
  logic signed [   A_EXT_W-1:0] a_ext;
  logic signed [       LOW_W:0] b_low;
  logic signed [HIGH_EXT_W-1:0] b_high;

  if (A_SIGNED) begin : g_a_signed
    assign a_ext = $signed(i_a);
  end else begin : g_a_unsigned
    assign a_ext = $signed({1'b0, i_a});
  end

  if (B_SIGNED) begin : g_b_signed
    assign b_high = $signed(i_b[B_W-1:LOW_W]);
  end else begin : g_b_unsigned
    assign b_high = $signed({1'b0, i_b[B_W-1:LOW_W]});
  end

  assign b_low = $signed({1'b0, i_b[LOW_W-1:0]});

  // HALF PRODUCTS
  low_part_t                   low_r;
  high_part_t                  high_r;
  logic signed [PRODUCT_W-1:0] product_r;
  logic        [          1:0] valid_r;

  always_ff @(posedge i_clk) begin
    low_r  <= low_part_t'(a_ext) * low_part_t'(b_low);
    high_r <= high_part_t'(a_ext) * high_part_t'(b_high);
  end

  // JOIN
  always_ff @(posedge i_clk) begin
    if (SUBTRACT) begin
      product_r <= i_addend - (PRODUCT_W'(high_r) <<< LOW_W) - PRODUCT_W'(low_r);
    end else begin
      product_r <= (PRODUCT_W'(high_r) <<< LOW_W) + PRODUCT_W'(low_r) + i_addend;
    end
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
    end
  end

  assign o_valid   = valid_r[1];
  assign o_product = product_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned PLAIN_W = A_EXT_W + B_W + 1;
  localparam int unsigned CHECK_W = (PLAIN_W > PRODUCT_W ? PLAIN_W : PRODUCT_W) + 1;

  logic signed [PLAIN_W-1:0] plain;

  if (B_SIGNED) begin : g_plain_signed
    assign plain = PLAIN_W'(a_ext) * PLAIN_W'($signed(i_b));
  end else begin : g_plain_unsigned
    assign plain = PLAIN_W'(a_ext) * PLAIN_W'($signed({1'b0, i_b}));
  end

  logic signed [  PLAIN_W-1:0] plain_r;
  logic                        plain_known_r;
  logic signed [PRODUCT_W-1:0] expected_r;
  logic                        known_r;

  always_ff @(posedge i_clk) begin
    plain_r <= plain;
    plain_known_r <= !$isunknown({i_a, i_b});
    expected_r    <= SUBTRACT ? PRODUCT_W'(CHECK_W'(i_addend) - CHECK_W'(plain_r)) :
        PRODUCT_W'(CHECK_W'(i_addend) + CHECK_W'(plain_r));
    known_r <= plain_known_r && !$isunknown(i_addend);
  end

  // Unknown operands give no verdict, because a user that needs no valid ties
  // i_valid high and starts from unknown data.
  a_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && known_r |->
      o_product == expected_r)
  else $error("split product %0d wrong", o_product);
`endif

endmodule
