// Unsigned frame sum in two lanes, the upper lane a cycle behind, with clear and add behind the adder.
module cup_regs_sum #(
    parameter int unsigned TERM_W = 32,
    parameter int unsigned SUM_W  = 40,
    parameter int unsigned LOW_W  = SUM_W / 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,  // starts a new sum with the term of the same cycle
    input  logic              i_add,
    input  logic [TERM_W-1:0] i_term,
    output logic [ SUM_W-1:0] o_sum
);

  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  logic  [SUM_W-1:0] term_wide;
  logic  [  LOW_W:0] low_sum;
  low_t              low_r;
  logic              carry_r;
  high_t             top_r;  // upper term bits, added a cycle later
  high_t             high_r;
  high_t             high_next;

  assign term_wide = SUM_W'(i_term);

  // LOWER LANE
  // The clear and the add load every bit, so they select behind the adder
  // and stay out of the carry chain.
  assign low_sum   = {1'b0, low_r} + {1'b0, term_wide[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      carry_r <= 1'b0;
      top_r   <= '0;
    end else begin
      carry_r <= 1'b0;
      top_r   <= '0;
      if (i_clear) begin
        low_r <= i_add ? term_wide[LOW_W-1:0] : '0;
      end else if (i_add) begin
        low_r   <= low_sum[LOW_W-1:0];
        carry_r <= low_sum[LOW_W];
      end
      if (i_add) begin
        top_r <= term_wide[SUM_W-1:LOW_W];
      end
    end
  end

  // UPPER LANE
  assign high_next = high_r + top_r + high_t'(carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r <= '0;
    end else begin
      high_r <= i_clear ? '0 : high_next;
    end
  end

  assign o_sum = {high_next, low_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SUM_W-1:0] check_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_sum_r <= '0;
    end else begin
      check_sum_r <= (i_clear ? '0 : check_sum_r) + (i_add ? term_wide : '0);
    end
  end

  a_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sum == check_sum_r)
  else $error("frame sum %0h, expected %0h", o_sum, check_sum_r);

  logic [HIGH_W:0] high_check;

  assign high_check = {1'b0, high_r} + {1'b0, top_r} + (HIGH_W + 1)'(carry_r);

  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !high_check[HIGH_W])
  else $error("frame sum wrapped");
`endif

endmodule
