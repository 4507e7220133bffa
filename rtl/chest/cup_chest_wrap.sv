// Timing discriminator wrapped into one period of 4096/12 samples.
module cup_chest_wrap
  import cup_pkg::*;
#(
    parameter int unsigned IN_W = 26
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  logic signed [            IN_W-1:0] i_value,  // tau - B, Q8.8
    output logic                               o_valid,
    output logic signed [TIMING_WRAPPED_W-1:0] o_value   // Q9.8, two cycles after i_valid
);

  // The period is 87,381.33 in Q8.8. Its multiples are rounded, so a wrapped
  // value is off by at most a third of an LSB.
  localparam logic signed [IN_W-1:0] HALF_PERIOD = IN_W'(43690);
  localparam logic signed [IN_W-1:0] PERIOD = IN_W'(87381);
  localparam logic signed [IN_W-1:0] TWO_PERIODS = IN_W'(174763);

  logic                   value_valid_r;
  logic signed [IN_W-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_valid_r <= 1'b0;
      o_valid       <= 1'b0;
    end else begin
      value_valid_r <= i_valid;
      o_valid       <= value_valid_r;
    end
  end

  // zero, one or two periods added
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      value_r <= i_value;
    end
    if (value_valid_r) begin
      if (value_r < -(HALF_PERIOD + PERIOD)) begin
        o_value <= TIMING_WRAPPED_W'(value_r + TWO_PERIODS);
      end else if (value_r < -HALF_PERIOD) begin
        o_value <= TIMING_WRAPPED_W'(value_r + PERIOD);
      end else begin
        o_value <= TIMING_WRAPPED_W'(value_r);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_input_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_value >= -(HALF_PERIOD + TWO_PERIODS)) && (i_value <= HALF_PERIOD + IN_W'(1)))
  else $error("discriminator beyond the two periods that the wrap adds");

  a_output_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (IN_W'(o_value) >= -HALF_PERIOD) && (IN_W'(o_value) <= HALF_PERIOD + IN_W'(1)))
  else $error("wrapped discriminator outside one period");
`endif

endmodule
