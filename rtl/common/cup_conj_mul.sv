// Product of a sample and the conjugate of another, over two register stages.
module cup_conj_mul
  import cup_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic               i_flush,  // drops the products in flight
    input  cplx16_t            i_a,
    input  cplx16_t            i_b,
    output logic               o_valid,
    output logic signed [32:0] o_re,     // re(a conj(b))
    output logic signed [32:0] o_im      // im(a conj(b))
);

  logic               prod_valid_r;
  logic               term_valid_r;
  logic signed [31:0] prod_ii_r;
  logic signed [31:0] prod_qq_r;
  logic signed [31:0] prod_qi_r;
  logic signed [31:0] prod_iq_r;
  logic signed [32:0] term_re_r;
  logic signed [32:0] term_im_r;

  // PRODUCTS
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      prod_ii_r <= i_a.i * i_b.i;
      prod_qq_r <= i_a.q * i_b.q;
      prod_qi_r <= i_a.q * i_b.i;
      prod_iq_r <= i_a.i * i_b.q;
    end
  end

  // TERM
  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      term_re_r <= 33'(prod_ii_r) + 33'(prod_qq_r);
      term_im_r <= 33'(prod_qi_r) - 33'(prod_iq_r);
    end
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      term_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= i_valid && !i_flush;
      term_valid_r <= prod_valid_r && !i_flush;
    end
  end

  assign o_valid = term_valid_r;
  assign o_re    = term_re_r;
  assign o_im    = term_im_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic signed [32:0] check_re;
  logic signed [32:0] check_im;

  assign check_re = 33'(i_a.i * i_b.i) + 33'(i_a.q * i_b.q);
  assign check_im = 33'(i_a.q * i_b.i) - 33'(i_a.i * i_b.q);

  a_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_re == $past(
      check_re, 2
  ) && o_im == $past(
      check_im, 2
  ))
  else $error("conjugate product %0d %0d wrong", o_re, o_im);
`endif

endmodule
