// Sum of a sample times the conjugate of its partner over a block, shifted to fit a CORDIC input.
module cup_slope_sum
  import cup_pkg::*;
#(
    parameter int unsigned SUM_W = 44,
    parameter int unsigned OUT_W = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,  // starts a new sum, without a term of this cycle
    input  logic                    i_valid,
    input  logic                    i_flush,  // drops the products in flight
    input  cplx16_t                 i_a,
    input  cplx16_t                 i_b,      // partner, conjugated
    input  logic                    i_take,   // registers the shifted sum
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int unsigned TERM_W = 33;

  logic                     term_valid;
  logic signed [TERM_W-1:0] term_re;
  logic signed [TERM_W-1:0] term_im;
  logic signed [ SUM_W-1:0] sum_re;
  logic signed [ SUM_W-1:0] sum_im;

  // CONJUGATE PRODUCT
  cup_conj_mul u_product (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_flush(i_flush),
      .i_a    (i_a),
      .i_b    (i_b),
      .o_valid(term_valid),
      .o_re   (term_re),
      .o_im   (term_im)
  );

  // SPLIT ACCUMULATORS
  cup_acc #(
      .TERM_W(TERM_W),
      .SUM_W (SUM_W)
  ) u_sum_re (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_valid   (term_valid && !i_clear),
      .i_subtract(1'b0),
      .i_term    (term_re),
      .o_sum     (sum_re)
  );

  cup_acc #(
      .TERM_W(TERM_W),
      .SUM_W (SUM_W)
  ) u_sum_im (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_valid   (term_valid && !i_clear),
      .i_subtract(1'b0),
      .i_term    (term_im),
      .o_sum     (sum_im)
  );

  // NORMALIZATION
  cup_norm #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W)
  ) u_norm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (i_take),
      .i_re   (sum_re),
      .i_im   (sum_im),
      .o_re   (o_re),
      .o_im   (o_im)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sum_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !term_valid)
  else $error("slope sum taken while terms still arrive");
`endif

endmodule
