// Wide adder or subtractor split over two register stages.
module cup_add #(
    parameter int unsigned WIDTH    = 64,
    parameter int unsigned LOW_W    = WIDTH / 2,
    parameter bit          SUBTRACT = 1'b0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [WIDTH-1:0] i_a,
    input  logic signed [WIDTH-1:0] i_b,
    output logic                    o_valid,
    output logic signed [WIDTH-1:0] o_sum     // i_a + i_b, or i_a - i_b, two cycles later
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [ WIDTH-1:0] operand;
  logic [   LOW_W:0] low_r;  // carry in the top bit
  logic [HIGH_W-1:0] a_high_r;
  logic [HIGH_W-1:0] b_high_r;
  logic [ WIDTH-1:0] sum_r;
  logic [       1:0] valid_r;

  // A subtraction adds the complement with a carry into the low half
  assign operand = SUBTRACT ? ~i_b : i_b;

  // LOW HALF
  always_ff @(posedge i_clk) begin
    low_r    <= {1'b0, i_a[LOW_W-1:0]} + {1'b0, operand[LOW_W-1:0]} + (LOW_W + 1)'(SUBTRACT);
    a_high_r <= i_a[WIDTH-1:LOW_W];
    b_high_r <= operand[WIDTH-1:LOW_W];
  end

  // HIGH HALF
  always_ff @(posedge i_clk) begin
    sum_r <= {a_high_r + b_high_r + HIGH_W'(low_r[LOW_W]), low_r[LOW_W-1:0]};
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
    end
  end

  assign o_valid = valid_r[1];
  assign o_sum   = sum_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_sum == $past(
      SUBTRACT ? i_a - i_b : i_a + i_b, 2
  ))
  else $error("split sum %0d wrong", o_sum);
`endif

endmodule
