// Pilot sums of one symbol from split products and split accumulators.
module cup_chest_sums
  import cup_pkg::*;
  import cup_chest_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,           // start of a symbol
    input  logic                       i_valid,
    input  logic                       i_last,
    input  logic                       i_negative,        // pilot below DC
    input  logic                       i_pair,            // a pair 12 bins apart
    input  logic                       i_pair_negative,   // its sign product
    input  cplx16_t                    i_pilot,
    input  cplx16_t                    i_previous_pilot,
    input  logic signed [CSHIFT_W-1:0] i_comb_re,         // comb entry scaled to the symbol
    input  logic signed [CSHIFT_W-1:0] i_comb_im,
    output logic                       o_valid,           // sums complete and held
    output logic signed [   ACC_W-1:0] o_corr_re,
    output logic signed [   ACC_W-1:0] o_corr_im,
    output logic signed [   ACC_W-1:0] o_pilot_energy,
    output logic signed [   ACC_W-1:0] o_comb_energy,
    output logic signed [   ACC_W-1:0] o_slope_re,
    output logic signed [   ACC_W-1:0] o_slope_im
);

  // Comb values are split into a 16-bit signed high part and a 2-bit low part
  localparam int unsigned COMB_LOW_W = CSHIFT_W - 1 - SAMPLE_W;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned TERM_W = PRODUCT_W + COMB_LOW_W + 2;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // PARTIAL PRODUCTS
  // A comb value c is 4 * high + low, so Y * c = 4 * (Y * high) + Y * low and
  // c^2 = 16 * high^2 + 8 * high * low + low^2.
  sample_t comb_high_re;
  sample_t comb_high_im;
  logic signed [COMB_LOW_W:0] comb_low_re;
  logic signed [COMB_LOW_W:0] comb_low_im;

  assign comb_high_re = sample_t'(i_comb_re >>> COMB_LOW_W);
  assign comb_high_im = sample_t'(i_comb_im >>> COMB_LOW_W);
  assign comb_low_re  = $signed({1'b0, i_comb_re[COMB_LOW_W-1:0]});
  assign comb_low_im  = $signed({1'b0, i_comb_im[COMB_LOW_W-1:0]});

  logic product_valid_r;
  logic product_last_r;
  logic product_negative_r;
  logic product_pair_negative_r;
  logic product_pair_r;
  product_t corr_high_rr_r;  // Y.i * C.re
  product_t corr_high_ii_r;  // Y.q * C.im
  product_t corr_high_ir_r;  // Y.q * C.re
  product_t corr_high_ri_r;  // Y.i * C.im
  logic signed [SAMPLE_W+COMB_LOW_W:0] corr_low_rr_r;
  logic signed [SAMPLE_W+COMB_LOW_W:0] corr_low_ii_r;
  logic signed [SAMPLE_W+COMB_LOW_W:0] corr_low_ir_r;
  logic signed [SAMPLE_W+COMB_LOW_W:0] corr_low_ri_r;
  product_t comb_square_re_r;
  product_t comb_square_im_r;
  logic signed [SAMPLE_W+COMB_LOW_W:0] comb_cross_re_r;
  logic signed [SAMPLE_W+COMB_LOW_W:0] comb_cross_im_r;
  logic [2*COMB_LOW_W-1:0] comb_low_square_re_r;
  logic [2*COMB_LOW_W-1:0] comb_low_square_im_r;
  product_t power_i_r;
  product_t power_q_r;
  product_t slope_rr_r;  // Y.i * Yprev.i
  product_t slope_qq_r;  // Y.q * Yprev.q
  product_t slope_qi_r;  // Y.q * Yprev.i
  product_t slope_iq_r;  // Y.i * Yprev.q

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= 1'b0;
      product_last_r <= 1'b0;
      product_negative_r <= 1'b0;
      product_pair_negative_r <= 1'b0;
      product_pair_r <= 1'b0;
    end else begin
      product_valid_r <= i_valid;
      product_last_r <= i_last;
      product_negative_r <= i_negative;
      product_pair_negative_r <= i_pair_negative;
      product_pair_r <= i_pair;
    end
  end

  always_ff @(posedge i_clk) begin
    corr_high_rr_r <= i_pilot.i * comb_high_re;
    corr_high_ii_r <= i_pilot.q * comb_high_im;
    corr_high_ir_r <= i_pilot.q * comb_high_re;
    corr_high_ri_r <= i_pilot.i * comb_high_im;
    corr_low_rr_r <= i_pilot.i * comb_low_re;
    corr_low_ii_r <= i_pilot.q * comb_low_im;
    corr_low_ir_r <= i_pilot.q * comb_low_re;
    corr_low_ri_r <= i_pilot.i * comb_low_im;
    comb_square_re_r <= comb_high_re * comb_high_re;
    comb_square_im_r <= comb_high_im * comb_high_im;
    comb_cross_re_r <= comb_high_re * comb_low_re;
    comb_cross_im_r <= comb_high_im * comb_low_im;
    comb_low_square_re_r <= i_comb_re[COMB_LOW_W-1:0] * i_comb_re[COMB_LOW_W-1:0];
    comb_low_square_im_r <= i_comb_im[COMB_LOW_W-1:0] * i_comb_im[COMB_LOW_W-1:0];
    power_i_r <= i_pilot.i * i_pilot.i;
    power_q_r <= i_pilot.q * i_pilot.q;
    slope_rr_r <= i_pilot.i * i_previous_pilot.i;
    slope_qq_r <= i_pilot.q * i_previous_pilot.q;
    slope_qi_r <= i_pilot.q * i_previous_pilot.i;
    slope_iq_r <= i_pilot.i * i_previous_pilot.q;
  end

  // JOIN
  // The low partial product covers the low bits alone and joins the bits
  // above them with one add.
  function automatic term_t join_corr(product_t high, logic signed [SAMPLE_W+COMB_LOW_W:0] low);
    logic signed [PRODUCT_W:0] upper;
    upper = (PRODUCT_W + 1)'(high) + (PRODUCT_W + 1)'(low >>> COMB_LOW_W);
    return term_t'($signed({upper, low[COMB_LOW_W-1:0]}));
  endfunction

  logic join_valid_r;
  logic join_last_r;
  logic join_negative_r;
  logic join_pair_negative_r;
  logic join_pair_r;
  term_t corr_rr_r;
  term_t corr_ii_r;
  term_t corr_ir_r;
  term_t corr_ri_r;
  product_t comb_square_re_2_r;
  product_t comb_square_im_2_r;
  logic signed [SAMPLE_W+2*COMB_LOW_W+1:0] comb_rest_re_r;  // 8 * high * low + low^2
  logic signed [SAMPLE_W+2*COMB_LOW_W+1:0] comb_rest_im_r;
  product_t power_i_2_r;
  product_t power_q_2_r;
  product_t slope_rr_2_r;
  product_t slope_qq_2_r;
  product_t slope_qi_2_r;
  product_t slope_iq_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_valid_r <= 1'b0;
      join_last_r <= 1'b0;
      join_negative_r <= 1'b0;
      join_pair_negative_r <= 1'b0;
      join_pair_r <= 1'b0;
    end else begin
      join_valid_r <= product_valid_r;
      join_last_r <= product_last_r;
      join_negative_r <= product_negative_r;
      join_pair_negative_r <= product_pair_negative_r;
      join_pair_r <= product_pair_r;
    end
  end

  always_ff @(posedge i_clk) begin
    corr_rr_r <= join_corr(corr_high_rr_r, corr_low_rr_r);
    corr_ii_r <= join_corr(corr_high_ii_r, corr_low_ii_r);
    corr_ir_r <= join_corr(corr_high_ir_r, corr_low_ir_r);
    corr_ri_r <= join_corr(corr_high_ri_r, corr_low_ri_r);
    comb_square_re_2_r <= comb_square_re_r;
    comb_square_im_2_r <= comb_square_im_r;
    comb_rest_re_r <= ($bits(
        comb_rest_re_r
    ))'(comb_cross_re_r <<< 3) + ($bits(
        comb_rest_re_r
    ))'(comb_low_square_re_r);
    comb_rest_im_r <= ($bits(
        comb_rest_im_r
    ))'(comb_cross_im_r <<< 3) + ($bits(
        comb_rest_im_r
    ))'(comb_low_square_im_r);
    power_i_2_r <= power_i_r;
    power_q_2_r <= power_q_r;
    slope_rr_2_r <= slope_rr_r;
    slope_qq_2_r <= slope_qq_r;
    slope_qi_2_r <= slope_qi_r;
    slope_iq_2_r <= slope_iq_r;
  end

  // TERMS
  logic term_valid_r;
  logic term_last_r;
  logic term_negative_r;
  logic term_pair_negative_r;
  logic term_pair_r;
  term_t corr_rr_3_r;
  term_t corr_ii_3_r;
  term_t corr_ir_3_r;
  term_t corr_ri_3_r;
  term_t comb_power_re_r;
  term_t comb_power_im_r;
  product_t power_i_3_r;
  product_t power_q_3_r;
  product_t slope_rr_3_r;
  product_t slope_qq_3_r;
  product_t slope_qi_3_r;
  product_t slope_iq_3_r;

  function automatic term_t join_square(product_t square,
                                        logic signed [SAMPLE_W+2*COMB_LOW_W+1:0] rest);
    logic signed [PRODUCT_W:0] upper;
    upper = (PRODUCT_W + 1)'(square) + (PRODUCT_W + 1)'(rest >>> (2 * COMB_LOW_W));
    return term_t'($signed({upper, rest[2*COMB_LOW_W-1:0]}));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
      term_last_r <= 1'b0;
      term_negative_r <= 1'b0;
      term_pair_negative_r <= 1'b0;
      term_pair_r <= 1'b0;
    end else begin
      term_valid_r <= join_valid_r;
      term_last_r <= join_last_r;
      term_negative_r <= join_negative_r;
      term_pair_negative_r <= join_pair_negative_r;
      term_pair_r <= join_pair_r;
    end
  end

  always_ff @(posedge i_clk) begin
    corr_rr_3_r <= corr_rr_r;
    corr_ii_3_r <= corr_ii_r;
    corr_ir_3_r <= corr_ir_r;
    corr_ri_3_r <= corr_ri_r;
    comb_power_re_r <= join_square(comb_square_re_2_r, comb_rest_re_r);
    comb_power_im_r <= join_square(comb_square_im_2_r, comb_rest_im_r);
    power_i_3_r <= power_i_2_r;
    power_q_3_r <= power_q_2_r;
    slope_rr_3_r <= slope_rr_2_r;
    slope_qq_3_r <= slope_qq_2_r;
    slope_qi_3_r <= slope_qi_2_r;
    slope_iq_3_r <= slope_iq_2_r;
  end

  // SUMS
  // Every product has its own accumulator. The sign of a pilot below DC and the
  // differences of the complex products are applied as subtractions there.
  localparam int unsigned SUMS = 12;

  logic                    sum_clear;
  logic        [ SUMS-1:0] sum_valid;
  logic        [ SUMS-1:0] sum_subtract;
  term_t                   sum_term     [SUMS];
  logic signed [ACC_W-1:0] sum_partial  [SUMS];

  assign sum_clear = i_clear;

  always_comb begin
    sum_term[0] = corr_rr_3_r;
    sum_term[1] = corr_ii_3_r;
    sum_term[2] = corr_ir_3_r;
    sum_term[3] = corr_ri_3_r;
    sum_term[4] = term_t'(power_i_3_r);
    sum_term[5] = term_t'(power_q_3_r);
    sum_term[6] = comb_power_re_r;
    sum_term[7] = comb_power_im_r;
    sum_term[8] = term_t'(slope_rr_3_r);
    sum_term[9] = term_t'(slope_qq_3_r);
    sum_term[10] = term_t'(slope_qi_3_r);
    sum_term[11] = term_t'(slope_iq_3_r);
    sum_valid = {{4{term_valid_r && term_pair_r}}, {8{term_valid_r}}};
    sum_subtract = {
      !term_pair_negative_r,
      term_pair_negative_r,
      term_pair_negative_r,
      term_pair_negative_r,
      4'b0000,
      !term_negative_r,
      term_negative_r,
      term_negative_r,
      term_negative_r
    };
  end

  for (genvar index = 0; index < SUMS; index++) begin : g_sum
    cup_acc #(
        .TERM_W(TERM_W),
        .SUM_W (ACC_W)
    ) u_acc (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_clear   (sum_clear),
        .i_valid   (sum_valid[index] && !sum_clear),
        .i_subtract(sum_subtract[index]),
        .i_term    (sum_term[index]),
        .o_sum     (sum_partial[index])
    );
  end

  // Pairs of partial sums are added over two stages once the last term is in
  logic terms_done_r;
  logic partial_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      terms_done_r    <= 1'b0;
      partial_ready_r <= 1'b0;
    end else begin
      terms_done_r    <= term_valid_r && term_last_r;
      partial_ready_r <= terms_done_r;
    end
  end

  logic [5:0] total_valid;
  logic signed [ACC_W-1:0] total[6];

  for (genvar pair = 0; pair < 6; pair++) begin : g_total
    cup_add #(
        .WIDTH   (ACC_W),
        .SUBTRACT(1'b0)
    ) u_add (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(partial_ready_r),
        .i_a    (sum_partial[2*pair]),
        .i_b    (sum_partial[2*pair+1]),
        .o_valid(total_valid[pair]),
        .o_sum  (total[pair])
    );
  end

  assign o_valid        = total_valid[0];
  assign o_corr_re      = total[0];
  assign o_corr_im      = total[1];
  assign o_pilot_energy = total[2];
  assign o_comb_energy  = total[3];
  assign o_slope_re     = total[4];
  assign o_slope_im     = total[5];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_totals_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_valid == '0 || total_valid == '1);
`endif

endmodule

