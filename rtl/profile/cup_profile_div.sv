// Sequential restoring divider, one quotient bit a cycle.
module cup_profile_div #(
    parameter int unsigned DIVIDEND_W = 64,
    parameter int unsigned DIVISOR_W  = 31
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,   // nonzero
    output logic                  o_done,
    output logic [DIVIDEND_W-1:0] o_quotient
);

  localparam int unsigned COUNT_W = $clog2(DIVIDEND_W + 1);

  logic busy_r;
  logic [COUNT_W-1:0] count_r;
  logic [DIVISOR_W-1:0] divisor_r;
  logic [DIVISOR_W-1:0] remainder_r;
  logic [DIVIDEND_W-1:0] shift_r;  // dividend bits still to come, then quotient bits
  logic [DIVISOR_W:0] trial;
  logic [DIVISOR_W:0] shifted;
  logic fits;

  // TRIAL SUBTRACTION
  assign shifted = {remainder_r, shift_r[DIVIDEND_W-1]};
  assign trial = shifted - {1'b0, divisor_r};
  assign fits = !trial[DIVISOR_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= '0;
      end else if (busy_r) begin
        count_r <= count_r + 1'b1;
        if (count_r == COUNT_W'(DIVIDEND_W - 1)) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      divisor_r <= i_divisor;
      remainder_r <= '0;
      shift_r <= i_dividend;
    end else if (busy_r) begin
      remainder_r <= fits ? DIVISOR_W'(trial) : DIVISOR_W'(shifted);
      shift_r <= {shift_r[DIVIDEND_W-2:0], fits};
    end
  end

  assign o_quotient = shift_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_divisor != '0);
  a_remainder_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> remainder_r < divisor_r);
`endif

endmodule
