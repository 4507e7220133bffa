// Restoring divider of an unsigned dividend, one quotient bit a cycle.
module cup_div #(
    parameter int unsigned DIVIDEND_W = 33,
    parameter int unsigned DIVISOR_W  = 8
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_abort,     // drops a division in flight
    input  logic                  i_start,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,   // nonzero
    output logic                  o_done,      // one-cycle pulse
    output logic [DIVIDEND_W-1:0] o_quotient   // floor(dividend / divisor)
);

  localparam int unsigned COUNT_W = $clog2(DIVIDEND_W + 1);

  logic                  busy_r;
  logic                  done_r;
  logic [   COUNT_W-1:0] count_r;
  logic [ DIVISOR_W-1:0] divisor_r;
  logic [ DIVISOR_W-1:0] remainder_r;
  logic [DIVIDEND_W-1:0] shift_r;  // dividend bits still to come, then quotient bits
  logic [   DIVISOR_W:0] shifted;
  logic [   DIVISOR_W:0] trial;
  logic                  fits;

  // TRIAL SUBTRACTION
  assign shifted = {remainder_r, shift_r[DIVIDEND_W-1]};
  assign trial   = shifted - {1'b0, divisor_r};
  assign fits    = !trial[DIVISOR_W];

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r  <= 1'b0;
      count_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= '0;
      end else if (busy_r) begin
        count_r <= count_r + COUNT_W'(1);
        if (count_r == COUNT_W'(DIVIDEND_W - 1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // QUOTIENT BITS
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      divisor_r   <= i_divisor;
      remainder_r <= '0;
      shift_r     <= i_dividend;
    end else if (busy_r) begin
      remainder_r <= fits ? trial[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
      shift_r     <= {shift_r[DIVIDEND_W-2:0], fits};
    end
  end

  assign o_done     = done_r;
  assign o_quotient = shift_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned CHECK_W = DIVIDEND_W + DIVISOR_W + 1;

  logic [DIVIDEND_W-1:0] check_dividend_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      check_dividend_r <= i_dividend;
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("division started while busy");

  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_divisor != '0)
  else $error("division by zero");

  a_remainder_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> remainder_r < divisor_r)
  else $error("remainder %0d not below divisor %0d", remainder_r, divisor_r);

  a_quotient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_done |->
                   (CHECK_W'(o_quotient) * CHECK_W'(divisor_r) <= CHECK_W'(check_dividend_r)) &&
                   ((CHECK_W'(o_quotient) + CHECK_W'(1)) * CHECK_W'(divisor_r) >
                    CHECK_W'(check_dividend_r)))
  else $error("quotient %0d wrong for %0d / %0d", o_quotient, check_dividend_r, divisor_r);
`endif

endmodule
