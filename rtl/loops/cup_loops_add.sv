// Wide adder split at bit 32 over two register stages.
module cup_loops_add #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic [WIDTH-1:0] o_sum
);

  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [   LOW_W:0] low_r;  // carry in the top bit
  logic [HIGH_W-1:0] high_a_r;
  logic [HIGH_W-1:0] high_b_r;
  logic [ LOW_W-1:0] sum_low_r;
  logic [HIGH_W-1:0] sum_high_r;

  // LOW HALF
  always_ff @(posedge i_clk) begin
    low_r    <= {1'b0, i_a[LOW_W-1:0]} + {1'b0, i_b[LOW_W-1:0]};
    high_a_r <= i_a[WIDTH-1:LOW_W];
    high_b_r <= i_b[WIDTH-1:LOW_W];
  end

  // HIGH HALF
  always_ff @(posedge i_clk) begin
    sum_low_r  <= low_r[LOW_W-1:0];
    sum_high_r <= high_a_r + high_b_r + HIGH_W'(low_r[LOW_W]);
  end

  assign o_sum = {sum_high_r, sum_low_r};

endmodule
