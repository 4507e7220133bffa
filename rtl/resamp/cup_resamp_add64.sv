// Two-stage 64-bit adder or subtractor, split into 32-bit halves.
module cup_resamp_add64 #(
    parameter bit SUBTRACT = 1'b0
) (
    input  logic        i_clk,
    input  logic [63:0] i_a,
    input  logic [63:0] i_b,
    output logic [63:0] o_sum
);

  localparam int unsigned HALF_W = 32;

  logic [HALF_W-1:0] b_lo;
  logic [HALF_W-1:0] b_hi;
  logic [  HALF_W:0] sum_lo;
  logic [HALF_W-1:0] sum_lo_r;
  logic              carry_r;
  logic [HALF_W-1:0] a_hi_r;
  logic [HALF_W-1:0] b_hi_r;
  logic [HALF_W-1:0] sum_hi_r;
  logic [HALF_W-1:0] sum_lo_2_r;

  // A subtraction adds the complement with a carry in
  assign b_lo   = SUBTRACT ? ~i_b[HALF_W-1:0] : i_b[HALF_W-1:0];
  assign b_hi   = SUBTRACT ? ~i_b[63:HALF_W] : i_b[63:HALF_W];
  assign sum_lo = {1'b0, i_a[HALF_W-1:0]} + {1'b0, b_lo} + (HALF_W + 1)'(SUBTRACT);

  always_ff @(posedge i_clk) begin
    sum_lo_r   <= sum_lo[HALF_W-1:0];
    carry_r    <= sum_lo[HALF_W];
    a_hi_r     <= i_a[63:HALF_W];
    b_hi_r     <= b_hi;
    sum_hi_r   <= a_hi_r + b_hi_r + HALF_W'(carry_r);
    sum_lo_2_r <= sum_lo_r;
  end

  assign o_sum = {sum_hi_r, sum_lo_2_r};

endmodule
