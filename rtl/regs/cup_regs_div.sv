// Sequential restoring divider for the per-frame means, several dividends over one divisor.
module cup_regs_div #(
    parameter int unsigned LANES      = 3,
    parameter int unsigned DIVIDEND_W = 40,
    parameter int unsigned DIVISOR_W  = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic [    LANES-1:0][DIVIDEND_W-1:0] i_dividend,
    input  logic [DIVISOR_W-1:0]                 i_divisor,   // not zero
    output logic                                 o_done,
    output logic [    LANES-1:0][DIVIDEND_W-1:0] o_quotient
);

  localparam int unsigned STEP_W = $clog2(DIVIDEND_W + 1);

  // Dividend bits shift out at the top as quotient bits shift in at the bottom
  logic [    LANES-1:0][DIVIDEND_W-1:0] quotient_r;
  logic [    LANES-1:0][ DIVISOR_W-1:0] remainder_r;
  logic [DIVISOR_W-1:0]                 divisor_r;
  logic [   STEP_W-1:0]                 steps_r;
  logic                                 done_r;
  logic [    LANES-1:0][   DIVISOR_W:0] trial;
  logic [    LANES-1:0][   DIVISOR_W:0] difference;
  logic [    LANES-1:0]                 fits;

  // STEP
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      trial[lane]      = {remainder_r[lane], quotient_r[lane][DIVIDEND_W-1]};
      difference[lane] = trial[lane] - {1'b0, divisor_r};
      fits[lane]       = !difference[lane][DIVISOR_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= (steps_r == STEP_W'(1));
      if (i_start) begin
        steps_r <= STEP_W'(DIVIDEND_W);
      end else if (steps_r != '0) begin
        steps_r <= steps_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      quotient_r  <= i_dividend;
      divisor_r   <= i_divisor;
      remainder_r <= '0;
    end else if (steps_r != '0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        quotient_r[lane] <= {quotient_r[lane][DIVIDEND_W-2:0], fits[lane]};
        remainder_r[lane] <= fits[lane] ? difference[lane][DIVISOR_W-1:0] :
            trial[lane][DIVISOR_W-1:0];
      end
    end
  end

  assign o_done = done_r;
  assign o_quotient = quotient_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (steps_r == '0))
  else $error("divider started while busy");

  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_divisor != '0))
  else $error("divider started with a zero divisor");
`endif

endmodule
