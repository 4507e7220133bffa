// One width set of the split product, checked against the plain product.
module tb_mul_split_case #(
    parameter int unsigned A_W       = 16,
    parameter int unsigned B_W       = 16,
    parameter int unsigned LOW_W     = B_W / 2,
    parameter bit          A_SIGNED  = 1'b1,
    parameter bit          B_SIGNED  = 1'b1,
    parameter bit          SUBTRACT  = 1'b0,
    parameter int unsigned PRODUCT_W = A_W + B_W
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_checks,
    output int   o_corner_checks,  // both operands at their most negative or largest value
    output int   o_errors
);

  typedef logic signed [127:0] wide_t;

  logic                        valid;
  logic        [      A_W-1:0] a;
  logic        [      B_W-1:0] b;
  logic signed [PRODUCT_W-1:0] addend;
  logic                        out_valid;
  logic signed [PRODUCT_W-1:0] product;

  cup_mul_split #(
      .A_W      (A_W),
      .B_W      (B_W),
      .LOW_W    (LOW_W),
      .A_SIGNED (A_SIGNED),
      .B_SIGNED (B_SIGNED),
      .SUBTRACT (SUBTRACT),
      .PRODUCT_W(PRODUCT_W)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid),
      .i_a      (a),
      .i_b      (b),
      .i_addend (addend),
      .o_valid  (out_valid),
      .o_product(product)
  );

  // OPERAND PICKS
  // Extremes of the operand's own range, small values, or random bits
  function automatic logic [63:0] pick(int unsigned width, bit is_signed);
    logic [63:0] mask;
    logic [63:0] top;
    mask = (64'd1 << width) - 64'd1;
    top  = 64'd1 << (width - 1);
    case ($urandom_range(
        9
    ))
      0: return is_signed ? top : mask;
      1: return is_signed ? top - 64'd1 : mask;
      2: return is_signed ? top + 64'd1 : mask - 64'd1;
      3: return mask;
      4: return 64'd0;
      5: return 64'd1;
      6: return ({$urandom(), $urandom()} & mask) >> $urandom_range(width - 1);
      default: return {$urandom(), $urandom()} & mask;
    endcase
  endfunction

  function automatic wide_t value_of(logic [63:0] bits, int unsigned width, bit is_signed);
    wide_t value;
    value = wide_t'(bits);
    if (is_signed && bits[width-1]) begin
      value = value - (wide_t'(1) <<< width);
    end
    return value;
  endfunction

  function automatic bit extreme(logic [63:0] bits, int unsigned width, bit is_signed);
    logic [63:0] mask;
    mask = (64'd1 << width) - 64'd1;
    return is_signed ? bits == (64'd1 << (width - 1)) : bits == mask;
  endfunction

  // REFERENCE
  wide_t plain_history;
  bit    corner_history;
  wide_t expected_history;
  bit    expected_corner;
  bit    valid_history[2];

  initial begin
    valid_history   = '{default: 1'b0};
    valid           = 1'b0;
    o_checks        = 0;
    o_corner_checks = 0;
    o_errors        = 0;
  end

  always @(negedge i_clk) begin
    if (i_rst_n) begin
      if (out_valid !== valid_history[1]) begin
        o_errors++;
        $display("%m: valid %b, expected %b", out_valid, valid_history[1]);
      end
      if (valid_history[1]) begin
        o_checks++;
        o_corner_checks += int'(expected_corner);
        if (product !== PRODUCT_W'(expected_history)) begin
          o_errors++;
          if (o_errors <= 10) begin
            $display("%m: product %0d, expected %0d", product, PRODUCT_W'(expected_history));
          end
        end
      end
    end

    valid            = i_rst_n && ($urandom_range(3) != 0);
    a                = A_W'(pick(A_W, A_SIGNED));
    b                = B_W'(pick(B_W, B_SIGNED));
    addend           = ($urandom_range(3) == 0) ? PRODUCT_W'(pick(PRODUCT_W, 1'b1)) : '0;
    valid_history[1] = valid_history[0];
    valid_history[0] = valid;
    if (SUBTRACT) begin
      expected_history = value_of(64'(addend), PRODUCT_W, 1'b1) - plain_history;
    end else begin
      expected_history = plain_history + value_of(64'(addend), PRODUCT_W, 1'b1);
    end
    expected_corner = corner_history;
    plain_history   = value_of(64'(a), A_W, A_SIGNED) * value_of(64'(b), B_W, B_SIGNED);
    corner_history  = extreme(64'(a), A_W, A_SIGNED) && extreme(64'(b), B_W, B_SIGNED);
  end

endmodule
