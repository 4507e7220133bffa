// Distance of one switch-table entry's time from T, in two pipeline stages.
module cup_switch_due
  import cup_pkg::*;
#(
    parameter int unsigned WINDOW_LOG2 = 21,  // T units, above three of the largest T steps
    parameter int unsigned SOON_LOG2   = 28   // T units, far below one frame
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  tstamp_t i_t,
    input  logic    i_armed,
    input  tstamp_t i_time,
    output logic    o_soon,    // T - time >= -2^SOON_LOG2, two cycles ago
    output logic    o_window,  // T - time in [-2^WINDOW_LOG2, 0), two cycles ago
    output logic    o_late,    // T - time >= 0, two cycles ago
    output logic    o_past     // T - time > 0, two cycles ago
);

  localparam int unsigned HALF_W = T_W / 2;
  localparam int unsigned PART_W = HALF_W / 2;

  typedef logic [HALF_W:0] low_t;
  typedef logic [HALF_W-1:0] high_t;
  typedef logic [PART_W:0] part_t;

  // T starts at input ports and fans out to every entry, so each 32-bit
  // difference is taken as two 16-bit parts with the upper part formed for
  // both borrows
  function automatic low_t sub_parts(high_t a, high_t b, logic borrow);
    part_t low;
    part_t upper_plain;
    part_t upper_borrow;
    part_t upper;
    low = {1'b0, a[PART_W-1:0]} - {1'b0, b[PART_W-1:0]} - {{PART_W{1'b0}}, borrow};
    upper_plain = {1'b0, a[HALF_W-1:PART_W]} - {1'b0, b[HALF_W-1:PART_W]};
    upper_borrow = {1'b0, a[HALF_W-1:PART_W]} - {1'b0, b[HALF_W-1:PART_W]} - 1'b1;
    upper = low[PART_W] ? upper_borrow : upper_plain;
    return {upper, low[PART_W-1:0]};
  endfunction

  // STAGE A: low half and both high-half candidates
  logic  valid_a_r;
  low_t  low_a_r;
  high_t high_a_r;
  high_t high_borrow_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_a_r <= 1'b0;
    end else begin
      valid_a_r <= i_armed;
    end
  end

  always_ff @(posedge i_clk) begin
    low_a_r         <= sub_parts(i_t[HALF_W-1:0], i_time[HALF_W-1:0], 1'b0);
    high_a_r        <= high_t'(sub_parts(i_t[T_W-1:HALF_W], i_time[T_W-1:HALF_W], 1'b0));
    high_borrow_a_r <= high_t'(sub_parts(i_t[T_W-1:HALF_W], i_time[T_W-1:HALF_W], 1'b1));
  end

  // STAGE B: flags
  logic [HALF_W-1:0] high;
  logic              high_ones;
  logic              late;
  logic              past;
  logic              window;
  logic              soon;

  assign high = low_a_r[HALF_W] ? high_borrow_a_r : high_a_r;
  assign high_ones = (high == '1);
  assign late = !high[HALF_W-1];
  assign past = late && ((high != '0) || (low_a_r[HALF_W-1:0] != '0));
  assign window = high_ones && (low_a_r[HALF_W-1:WINDOW_LOG2] == '1);
  assign soon = late || (high_ones && (low_a_r[HALF_W-1:SOON_LOG2] == '1));

  logic soon_r;
  logic window_r;
  logic late_r;
  logic past_r;

  // An entry freed between the stages drops its flags, so a new switch in
  // the same entry never sees the old time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soon_r   <= 1'b0;
      window_r <= 1'b0;
      late_r   <= 1'b0;
      past_r   <= 1'b0;
    end else begin
      soon_r   <= valid_a_r && i_armed && soon;
      window_r <= valid_a_r && i_armed && window;
      late_r   <= valid_a_r && i_armed && late;
      past_r   <= valid_a_r && i_armed && past;
    end
  end

  assign o_soon   = soon_r;
  assign o_window = window_r;
  assign o_late   = late_r;
  assign o_past   = past_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  tstamp_t               t_q1;
  tstamp_t               t_q2;
  logic signed [T_W-1:0] distance;

  always_ff @(posedge i_clk) begin
    t_q1 <= i_t;
    t_q2 <= t_q1;
  end

  assign distance = $signed(t_q2 - i_time);

  a_window_inside_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window |-> o_soon && !o_late);

  a_late_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_late |-> distance >= 0);

  a_past_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_past == (o_late && (distance != 0)));

  a_window_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_window |-> (distance < 0) && (distance >= -(64'sd1 <<< WINDOW_LOG2)));

  a_armed_flags_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_armed && $past(
      i_armed
  ) && $past(
      i_armed, 2
  ) && $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && (distance >= 0) |-> o_late);
`endif

endmodule
