// Pipelined signed 64 by unsigned 48 multiplier returning the product over 2^40.
module cup_ephem_mul (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [ 2:0][63:0] i_a,      // one copy for each 16-bit digit of i_b
    input  logic        [ 3:0][47:0] i_b,      // one copy for each 16-bit digit of i_a
    output logic signed [63:0]       o_p       // bits 103:40 of the product, LATENCY cycles later
);

  // Twelve 16x16 partial products, each taken in two 16x8 halves, are summed
  // by 16-bit column, then the column sums are carried upwards one column per
  // stage.
  localparam int unsigned A_DIGITS = 4;
  localparam int unsigned B_DIGITS = 3;
  localparam int unsigned COLUMNS = A_DIGITS + B_DIGITS - 1;
  localparam int unsigned SUM_W = 36;

  // PARTIAL PRODUCTS
  // Digits below the top one of i_a are unsigned.
  logic signed [SUM_W-1:0] product_r[A_DIGITS][B_DIGITS];
  logic [B_DIGITS-1:0] product_valid_unused[A_DIGITS];

  for (genvar i = 0; i < A_DIGITS; i++) begin : g_a_digit
    for (genvar j = 0; j < B_DIGITS; j++) begin : g_b_digit
      cup_mul_split #(
          .A_W      (16),
          .B_W      (16),
          .A_SIGNED (i == A_DIGITS - 1),
          .B_SIGNED (1'b0),
          .PRODUCT_W(SUM_W)
      ) u_mul (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_valid  (1'b1),
          .i_a      (i_a[j][16*i+:16]),
          .i_b      (i_b[i][16*j+:16]),
          .i_addend ('0),
          .o_valid  (product_valid_unused[i][j]),
          .o_product(product_r[i][j])
      );
    end
  end

  // COLUMN SUMS
  // The up to three products of a column are summed in two lanes of 18 bits.
  // The first stage adds the low lanes, and the second adds the high lanes
  // with the low lanes' carry.
  localparam int unsigned TERMS = 3;
  localparam int unsigned LANE_W = SUM_W / 2;

  logic [SUM_W-1:0] term[COLUMNS][TERMS];
  logic [LANE_W+1:0] lane_low_r[COLUMNS];
  logic signed [LANE_W-1:0] lane_high_r[COLUMNS][TERMS];
  logic signed [SUM_W-1:0] column_r[COLUMNS];

  always_comb begin
    for (int k = 0; k < COLUMNS; k++) begin
      for (int j = 0; j < TERMS; j++) begin
        term[k][j] = '0;
        for (int i = 0; i < A_DIGITS; i++) begin
          if (i + j == k) term[k][j] = product_r[i][j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < COLUMNS; k++) begin
      lane_low_r[k] <= (LANE_W + 2)'(term[k][0][LANE_W-1:0]) + (LANE_W + 2)'(term[k][1][LANE_W-1:0]) +
          (LANE_W + 2)'(term[k][2][LANE_W-1:0]);
      for (int j = 0; j < TERMS; j++) begin
        lane_high_r[k][j] <= term[k][j][SUM_W-1:LANE_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < COLUMNS; k++) begin
      column_r[k] <= {
        lane_high_r[k][0] + lane_high_r[k][1] + lane_high_r[k][2] + LANE_W'(lane_low_r[k][LANE_W+1:LANE_W]),
        lane_low_r[k][LANE_W-1:0]
      };
    end
  end

  // CARRY RIPPLE
  // ripple_r[s] holds the columns after s carry steps: columns below s are
  // final 16-bit digits, column s holds its sum with the carry from below.
  logic signed [SUM_W-1:0] ripple_r[COLUMNS][COLUMNS];

  always_ff @(posedge i_clk) begin
    ripple_r[0] <= column_r;
    for (int s = 1; s < COLUMNS; s++) begin
      ripple_r[s] <= ripple_r[s-1];
      ripple_r[s][s-1] <= {{(SUM_W - 16) {1'b0}}, ripple_r[s-1][s-1][15:0]};
      ripple_r[s][s] <= ripple_r[s-1][s] + (ripple_r[s-1][s-1] >>> 16);
    end
  end

  // bits 103:40 are digit 2 [15:8], digits 3 and 4 and the top column [23:0]
  assign o_p = {
    ripple_r[COLUMNS-1][5][23:0],
    ripple_r[COLUMNS-1][4][15:0],
    ripple_r[COLUMNS-1][3][15:0],
    ripple_r[COLUMNS-1][2][15:8]
  };

endmodule
