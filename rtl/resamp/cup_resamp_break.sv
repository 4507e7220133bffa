// Detector of lost samples between two valid slots of the resampler's input.
module cup_resamp_break
  import cup_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_valid,
    input  tstamp_t i_t,
    output logic    o_break   // two cycles after the slot
);

  localparam int unsigned HALF_W = T_W / 2;
  localparam logic [HALF_W-1:0] STEP_MIN = 1 << (T_FRAC_W - 1);  // 0.5 samples
  localparam logic [HALF_W-1:0] STEP_MAX = 3 << (T_FRAC_W - 1);  // 1.5 samples

  // STEP FROM THE LAST VALID SLOT
  // The low half of the step is subtracted in the first stage and the high
  // halves are compared for equal or one more, so no stage holds more than
  // one 32-bit carry chain.
  logic [HALF_W-1:0] last_lo_r;
  logic [HALF_W-1:0] last_hi_r;
  logic [HALF_W-1:0] last_hi_next_r;
  logic              last_primed_r;
  logic [  HALF_W:0] step_lo;
  logic [HALF_W-1:0] step_lo_r;
  logic              step_wrap_r;
  logic              hi_same_r;
  logic              hi_next_r;
  logic              step_primed_r;
  logic              step_valid_r;

  assign step_lo = {1'b0, i_t[HALF_W-1:0]} - {1'b0, last_lo_r};

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      last_lo_r      <= i_t[HALF_W-1:0];
      last_hi_r      <= i_t[T_W-1:HALF_W];
      last_hi_next_r <= i_t[T_W-1:HALF_W] + 1'b1;
    end
    step_lo_r   <= step_lo[HALF_W-1:0];
    step_wrap_r <= step_lo[HALF_W];
    hi_same_r   <= i_t[T_W-1:HALF_W] == last_hi_r;
    hi_next_r   <= i_t[T_W-1:HALF_W] == last_hi_next_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_primed_r <= 1'b0;
      step_primed_r <= 1'b0;
      step_valid_r  <= 1'b0;
    end else begin
      last_primed_r <= last_primed_r || i_valid;
      step_primed_r <= last_primed_r;
      step_valid_r  <= i_valid;
    end
  end

  // BREAK
  // The first valid slot after reset has no step, and the reset itself
  // restarts the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_break <= 1'b0;
    end else begin
      o_break <= step_valid_r && step_primed_r && ((step_wrap_r ? !hi_next_r : !hi_same_r) ||
          step_lo_r < STEP_MIN || step_lo_r > STEP_MAX);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_break_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_break |-> $past(i_valid, 2));
`endif

endmodule
