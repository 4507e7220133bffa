// Wide accumulator with the carry out of its low word registered.
module cup_regs_acc #(
    parameter int unsigned SUM_W  = 51,
    parameter int unsigned TERM_W = 32
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,  // starts a new sum with the term of the same cycle
    input  logic              i_add,
    input  logic [TERM_W-1:0] i_term,
    output logic [ SUM_W-1:0] o_sum     // settled sum of every term added before this cycle
);

  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  logic [ LOW_W-1:0] low_r;
  logic [HIGH_W-1:0] high_r;
  logic              carry_r;
  logic [   LOW_W:0] term_wide;
  logic [   LOW_W:0] low_sum;

  assign term_wide = (LOW_W + 1)'(i_term);
  assign low_sum   = {1'b0, low_r} + term_wide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      high_r  <= '0;
      carry_r <= 1'b0;
    end else if (i_clear) begin
      low_r   <= i_add ? term_wide[LOW_W-1:0] : '0;
      high_r  <= '0;
      carry_r <= 1'b0;
    end else begin
      high_r <= high_r + HIGH_W'(carry_r);
      if (i_add) begin
        low_r   <= low_sum[LOW_W-1:0];
        carry_r <= low_sum[LOW_W];
      end else begin
        carry_r <= 1'b0;
      end
    end
  end

  // The pending carry is folded in here, a short increment on flops
  assign o_sum = {high_r + HIGH_W'(carry_r), low_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(carry_r && (&high_r)))
  else $error("accumulator wrapped");
`endif

endmodule
