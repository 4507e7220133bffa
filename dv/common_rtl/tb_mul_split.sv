// Split products of the users' width sets and two odd ones against the plain product.
`timescale 1ns / 1ps
module tb_mul_split;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned CASES = 9;

  logic clk;
  logic rst_n;
  int   checks       [CASES];
  int   corner_checks[CASES];
  int   errors       [CASES];

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  // WIDTH SETS
  // Sample by sample, the twiddle with its low part as the addend, an
  // ephemeris digit, the equalized product, the amplitude weight, the Newton
  // correction, an uneven split, a product that wraps and a wide low half.
  tb_mul_split_case u_sample (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[0]),
      .o_corner_checks(corner_checks[0]),
      .o_errors       (errors[0])
  );

  tb_mul_split_case #(
      .PRODUCT_W(33)
  ) u_twiddle (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[1]),
      .o_corner_checks(corner_checks[1]),
      .o_errors       (errors[1])
  );

  tb_mul_split_case #(
      .A_W      (17),
      .B_SIGNED (1'b0),
      .PRODUCT_W(36)
  ) u_digit (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[2]),
      .o_corner_checks(corner_checks[2]),
      .o_errors       (errors[2])
  );

  tb_mul_split_case #(
      .A_W     (18),
      .B_W     (18),
      .B_SIGNED(1'b0)
  ) u_equalized (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[3]),
      .o_corner_checks(corner_checks[3]),
      .o_errors       (errors[3])
  );

  tb_mul_split_case #(
      .A_W      (17),
      .B_W      (20),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b0),
      .PRODUCT_W(37)
  ) u_weight (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[4]),
      .o_corner_checks(corner_checks[4]),
      .o_errors       (errors[4])
  );

  tb_mul_split_case #(
      .A_W      (18),
      .B_W      (19),
      .LOW_W    (9),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b0),
      .SUBTRACT (1'b1),
      .PRODUCT_W(37)
  ) u_newton (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[8]),
      .o_corner_checks(corner_checks[8]),
      .o_errors       (errors[8])
  );

  tb_mul_split_case #(
      .A_W  (13),
      .B_W  (11),
      .LOW_W(4)
  ) u_uneven (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[5]),
      .o_corner_checks(corner_checks[5]),
      .o_errors       (errors[5])
  );

  tb_mul_split_case #(
      .A_SIGNED (1'b0),
      .PRODUCT_W(20)
  ) u_wrapping (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[6]),
      .o_corner_checks(corner_checks[6]),
      .o_errors       (errors[6])
  );

  tb_mul_split_case #(
      .A_W      (9),
      .B_W      (24),
      .LOW_W    (15),
      .B_SIGNED (1'b1),
      .PRODUCT_W(40)
  ) u_wide_low (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_checks       (checks[7]),
      .o_corner_checks(corner_checks[7]),
      .o_errors       (errors[7])
  );

  // RUN
  // A reset in mid-run checks that the valid pipe empties.
  initial begin
    int total_errors;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    @(negedge clk);
    total_errors = 0;
    for (int index = 0; index < CASES; index++) begin
      $display("width set %0d: %0d products, %0d at both extremes, %0d mismatches", index,
               checks[index], corner_checks[index], errors[index]);
      total_errors += errors[index];
      if (checks[index] < CYCLES / 2 || corner_checks[index] < 20) begin
        $error("width set %0d: too few checks", index);
      end
    end
    if (total_errors != 0) begin
      $error("%0d mismatches", total_errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
