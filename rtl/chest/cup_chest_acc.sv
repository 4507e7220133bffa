// Wide accumulator split at the middle bit, the upper half one cycle behind.
module cup_chest_acc #(
    parameter int unsigned TERM_W = 36,
    parameter int unsigned WIDTH  = 48
) (
    input  logic                     i_clk,
    input  logic                     i_clear,     // start a new sum
    input  logic                     i_valid,
    input  logic                     i_subtract,
    input  logic signed [TERM_W-1:0] i_term,
    output logic signed [ WIDTH-1:0] o_sum        // complete one cycle after the last term
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [WIDTH-1:0] operand;

  // A subtraction adds the complement with a carry into the low half
  assign operand = i_valid ? (WIDTH'(i_term) ^ {WIDTH{i_subtract}}) : '0;

  // LOW HALF
  logic [ LOW_W-1:0] low_r;
  logic              carry_r;
  logic [HIGH_W-1:0] high_term_r;
  logic [   LOW_W:0] low_sum;

  assign low_sum = {1'b0, low_r} + {1'b0, operand[LOW_W-1:0]} + (LOW_W + 1)'(i_valid && i_subtract);

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      low_r       <= '0;
      carry_r     <= 1'b0;
      high_term_r <= '0;
    end else begin
      low_r       <= low_sum[LOW_W-1:0];
      carry_r     <= low_sum[LOW_W];
      high_term_r <= operand[WIDTH-1:LOW_W];
    end
  end

  // HIGH HALF
  // The low half holds still once the terms end, so the whole sum is complete
  // one cycle after the last term reached the low half.
  logic [HIGH_W-1:0] high_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      high_r <= '0;
    end else begin
      high_r <= high_r + high_term_r + HIGH_W'(carry_r);
    end
  end

  assign o_sum = {high_r, low_r};

endmodule
