// Pilot SNR tests against the lock and loss-of-lock thresholds.
module cup_loops_snr
  import cup_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_valid,
    input  logic [NVAR_W-1:0] i_power,
    input  logic [NVAR_W-1:0] i_nvar,
    input  logic [      15:0] i_lock_threshold,  // unsigned Q8.8
    input  logic [      15:0] i_lol_threshold,   // unsigned Q8.8
    output logic              o_valid,
    output logic              o_lock_pass,       // power * 256 >= threshold * nvar
    output logic              o_lol_pass
);

  localparam int unsigned PRODUCT_W = 48;
  localparam int unsigned HALF_W = PRODUCT_W / 2;
  localparam int unsigned TESTS = 2;

  logic [4:0] valid_r;
  logic [NVAR_W-1:0] power_in_r;
  logic [NVAR_W-1:0] nvar_r;
  logic [TESTS-1:0][15:0] threshold_r;
  logic [NVAR_W-1:0] power_r;
  logic [PRODUCT_W-1:0] scaled_r;
  logic [TESTS-1:0][PRODUCT_W-1:0] product_r;
  logic [TESTS-1:0] product_valid_unused;
  logic [TESTS-1:0] high_greater_r;
  logic [TESTS-1:0] high_equal_r;
  logic [TESTS-1:0] low_not_less_r;
  logic [TESTS-1:0] pass_r;

  // VALID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:0], i_valid};
    end
  end

  // INPUTS
  always_ff @(posedge i_clk) begin
    power_in_r  <= i_power;
    nvar_r      <= i_nvar;
    threshold_r <= {i_lol_threshold, i_lock_threshold};
  end

  // SCALED POWER
  always_ff @(posedge i_clk) begin
    power_r  <= power_in_r;
    scaled_r <= {8'd0, power_r, 8'd0};
  end

  for (genvar t = 0; t < TESTS; t++) begin : g_test

    // PRODUCT
    cup_mul_split #(
        .A_W      (16),
        .B_W      (NVAR_W),
        .A_SIGNED (1'b0),
        .B_SIGNED (1'b0),
        .PRODUCT_W(PRODUCT_W)
    ) u_mul (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (valid_r[0]),
        .i_a      (threshold_r[t]),
        .i_b      (nvar_r),
        .i_addend ('0),
        .o_valid  (product_valid_unused[t]),
        .o_product(product_r[t])
    );

    // COMPARE BY HALVES
    always_ff @(posedge i_clk) begin
      high_greater_r[t] <= scaled_r[PRODUCT_W-1:HALF_W] > product_r[t][PRODUCT_W-1:HALF_W];
      high_equal_r[t]   <= scaled_r[PRODUCT_W-1:HALF_W] == product_r[t][PRODUCT_W-1:HALF_W];
      low_not_less_r[t] <= scaled_r[HALF_W-1:0] >= product_r[t][HALF_W-1:0];
    end

    always_ff @(posedge i_clk) begin
      pass_r[t] <= high_greater_r[t] || (high_equal_r[t] && low_not_less_r[t]);
    end

  end

  assign o_valid     = valid_r[4];
  assign o_lock_pass = pass_r[0];
  assign o_lol_pass  = pass_r[1];

endmodule
