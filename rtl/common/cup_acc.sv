// Wide accumulator split into a low and a high half, the high half one cycle behind.
module cup_acc #(
    parameter int unsigned TERM_W  = 36,
    parameter int unsigned SUM_W   = 48,
    parameter int unsigned LOW_W   = SUM_W / 2,
    parameter bit          SIGNED  = 1'b1,       // sign-extend the term
    parameter bit          SETTLED = 1'b0        // fold the pending high add into o_sum
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,     // starts a new sum with the term of the same cycle
    input  logic              i_valid,
    input  logic              i_subtract,
    input  logic [TERM_W-1:0] i_term,
    output logic [ SUM_W-1:0] o_sum
);

  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  logic [ SUM_W-1:0] term_wide;
  logic [ SUM_W-1:0] operand;
  logic [ LOW_W-1:0] low_base;
  logic [   LOW_W:0] low_sum;
  logic [ LOW_W-1:0] low_r;
  logic              carry_r;
  logic [HIGH_W-1:0] high_term_r;
  logic [HIGH_W-1:0] high_r;
  logic [HIGH_W-1:0] high_next;

  // LOW HALF
  // A subtraction adds the complement with a carry into the low half.
  assign term_wide = SIGNED ? SUM_W'($signed(i_term)) : SUM_W'(i_term);
  assign operand = i_valid ? (term_wide ^ {SUM_W{i_subtract}}) : '0;
  assign low_base = i_clear ? '0 : low_r;
  assign low_sum   = {1'b0, low_base} + {1'b0, operand[LOW_W-1:0]} +
      (LOW_W + 1)'(i_valid && i_subtract);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r       <= '0;
      carry_r     <= 1'b0;
      high_term_r <= '0;
    end else begin
      low_r       <= low_sum[LOW_W-1:0];
      carry_r     <= low_sum[LOW_W];
      high_term_r <= operand[SUM_W-1:LOW_W];
    end
  end

  // HIGH HALF
  assign high_next = high_r + high_term_r + HIGH_W'(carry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      high_r <= '0;
    end else begin
      high_r <= high_next;
    end
  end

  // Without SETTLED the sum is complete one cycle after the last term.
  assign o_sum = SETTLED ? {high_next, low_r} : {high_r, low_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SUM_W-1:0] check_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_sum_r <= '0;
    end else begin
      check_sum_r <= (i_clear ? '0 : check_sum_r) +
          (i_valid ? (i_subtract ? -term_wide : term_wide) : '0);
    end
  end

  a_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) {high_next, low_r} == check_sum_r)
  else $error("split sum %0h, expected %0h", {high_next, low_r}, check_sum_r);

  if (!SIGNED) begin : g_unsigned
    logic [HIGH_W:0] high_check;

    assign high_check = {1'b0, high_r} + {1'b0, high_term_r} + (HIGH_W + 1)'(carry_r);

    a_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !high_check[HIGH_W])
    else $error("accumulator wrapped");
  end
`endif

endmodule
