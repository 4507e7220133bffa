// Preamble timing from the phase slope of the even-bin estimate over bins two apart.
module cup_chest_slope
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,    // one bin of a preamble pass
    input  logic                        i_first,    // bin 0
    input  cplx16_t                     i_hp,       // zero off the even active bins
    input  logic        [BACKOFF_W-1:0] i_backoff,
    output logic                        o_valid,
    output logic signed [         15:0] o_timing    // samples, Q8.8
);

  localparam int unsigned STEP = 2;
  localparam int unsigned SUM_W = 44;  // 33-bit terms over 1,598 pairs
  localparam int unsigned LO_W = SUM_W / 2;
  localparam int unsigned HI_W = SUM_W - LO_W;
  localparam int unsigned VEC_W = 24;  // CORDIC input
  localparam logic [6:0] VEC_LEAD = 7'(VEC_W - 3);  // headroom for the CORDIC gain
  localparam logic [BIN_W-1:0] POS_FIRST = BIN_W'(2 + STEP);
  localparam logic [BIN_W-1:0] POS_LAST = BIN_W'(ACTIVE_HALF);
  localparam logic [BIN_W-1:0] NEG_FIRST = BIN_W'(FFT_N - ACTIVE_HALF + STEP);
  localparam logic [BIN_W-1:0] NEG_LAST = BIN_W'(FFT_N - 2);
  localparam int unsigned TAU_W = ANGLE_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic logic [6:0] lead_one(logic [SUM_W-1:0] value);
    logic [6:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (value[bit_index]) begin
        position = 7'(bit_index);
      end
    end
    return position;
  endfunction

  // INPUT AND PAIR DELAY
  // The partner two bins down on the same side of DC is two bins back.
  logic                in_valid_r;
  logic                in_pair_r;
  logic                in_last_r;
  logic    [BIN_W-1:0] bin_r;
  cplx16_t             in_data_r;
  cplx16_t [ STEP-1:0] history_r;
  logic    [BIN_W-1:0] bin;

  assign bin = i_first ? '0 : bin_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      bin_r      <= '0;
    end else begin
      in_valid_r <= i_valid;
      if (i_valid) begin
        bin_r <= bin;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_data_r <= i_hp;
      in_pair_r <= !bin[0] && ((bin >= POS_FIRST && bin <= POS_LAST) ||
                               (bin >= NEG_FIRST && bin <= NEG_LAST));
      in_last_r <= bin == BIN_W'(FFT_N - 1);
      history_r <= {history_r[STEP-2:0], in_data_r};
    end
  end

  // PRODUCTS
  logic               prod_valid_r;
  logic               prod_last_r;
  logic signed [31:0] prod_ii_r;
  logic signed [31:0] prod_qq_r;
  logic signed [31:0] prod_qi_r;
  logic signed [31:0] prod_iq_r;
  cplx16_t            partner;

  assign partner = history_r[STEP-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      prod_last_r  <= 1'b0;
    end else begin
      prod_valid_r <= in_valid_r && in_pair_r;
      prod_last_r  <= in_valid_r && in_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      prod_ii_r <= in_data_r.i * partner.i;
      prod_qq_r <= in_data_r.q * partner.q;
      prod_qi_r <= in_data_r.q * partner.i;
      prod_iq_r <= in_data_r.i * partner.q;
    end
  end

  // TERM
  logic               term_valid_r;
  logic               term_last_r;
  logic signed [32:0] term_re_r;
  logic signed [32:0] term_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
      term_last_r  <= 1'b0;
    end else begin
      term_valid_r <= prod_valid_r;
      term_last_r  <= prod_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      term_re_r <= 33'(prod_ii_r) + 33'(prod_qq_r);
      term_im_r <= 33'(prod_qi_r) - 33'(prod_iq_r);
    end
  end

  // SPLIT ACCUMULATOR
  // Cleared with bin 0 of every pass, which never carries a term.
  logic [LO_W-1:0] sum_re_lo_r;
  logic [LO_W-1:0] sum_im_lo_r;
  logic [HI_W-1:0] sum_re_hi_r;
  logic [HI_W-1:0] sum_im_hi_r;
  logic            carry_re_r;
  logic            carry_im_r;
  logic            hi_valid_r;
  logic            hi_last_r;
  logic [HI_W-1:0] term_re_hi_r;
  logic [HI_W-1:0] term_im_hi_r;
  logic [  LO_W:0] add_re_lo;
  logic [  LO_W:0] add_im_lo;
  sum_t            term_re_wide;
  sum_t            term_im_wide;

  assign term_re_wide = SUM_W'(term_re_r);
  assign term_im_wide = SUM_W'(term_im_r);
  assign add_re_lo    = {1'b0, sum_re_lo_r} + {1'b0, term_re_wide[LO_W-1:0]};
  assign add_im_lo    = {1'b0, sum_im_lo_r} + {1'b0, term_im_wide[LO_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_valid && i_first)) begin
      sum_re_lo_r <= '0;
      sum_im_lo_r <= '0;
      sum_re_hi_r <= '0;
      sum_im_hi_r <= '0;
      carry_re_r  <= 1'b0;
      carry_im_r  <= 1'b0;
      hi_valid_r  <= 1'b0;
      hi_last_r   <= 1'b0;
    end else begin
      hi_valid_r <= term_valid_r;
      hi_last_r  <= term_last_r;
      if (term_valid_r) begin
        sum_re_lo_r  <= add_re_lo[LO_W-1:0];
        sum_im_lo_r  <= add_im_lo[LO_W-1:0];
        carry_re_r   <= add_re_lo[LO_W];
        carry_im_r   <= add_im_lo[LO_W];
        term_re_hi_r <= term_re_wide[SUM_W-1:LO_W];
        term_im_hi_r <= term_im_wide[SUM_W-1:LO_W];
      end
      if (hi_valid_r) begin
        sum_re_hi_r <= sum_re_hi_r + term_re_hi_r + HI_W'(carry_re_r);
        sum_im_hi_r <= sum_im_hi_r + term_im_hi_r + HI_W'(carry_im_r);
      end
    end
  end

  // NORMALIZATION
  sum_t                    sum_re;
  sum_t                    sum_im;
  logic        [      6:0] sum_lead_r;
  logic        [      5:0] shift;
  logic                    done_r;
  logic                    norm_r;
  logic                    vec_valid_r;
  logic signed [VEC_W-1:0] vec_re_r;
  logic signed [VEC_W-1:0] vec_im_r;

  assign sum_re = {sum_re_hi_r, sum_re_lo_r};
  assign sum_im = {sum_im_hi_r, sum_im_lo_r};
  assign shift  = (sum_lead_r > VEC_LEAD) ? 6'(sum_lead_r - VEC_LEAD) : '0;

  always_ff @(posedge i_clk) begin
    logic [SUM_W-1:0] magnitude_bits;
    magnitude_bits = (sum_re[SUM_W-1] ? ~sum_re : sum_re) | (sum_im[SUM_W-1] ? ~sum_im : sum_im);
    sum_lead_r <= lead_one(magnitude_bits);
    if (norm_r) begin
      vec_re_r <= VEC_W'(sum_re >>> shift);
      vec_im_r <= VEC_W'(sum_im >>> shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r      <= 1'b0;
      norm_r      <= 1'b0;
      vec_valid_r <= 1'b0;
    end else begin
      done_r      <= hi_last_r;
      norm_r      <= done_r;
      vec_valid_r <= norm_r;
    end
  end

  // ANGLE
  logic                      angle_valid;
  logic signed [  VEC_W+1:0] angle_x_unused;
  logic signed [  VEC_W+1:0] angle_y_unused;
  logic signed [ANGLE_W-1:0] angle;

  cup_chest_cordic #(
      .DATA_W   (VEC_W),
      .VECTORING(1'b1)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vec_valid_r),
      .i_x    (vec_re_r),
      .i_y    (vec_im_r),
      .i_z    ('0),
      .o_valid(angle_valid),
      .o_x    (angle_x_unused),
      .o_y    (angle_y_unused),
      .o_z    (angle)
  );

  // DELAY AND BACKOFF
  // tau = -angle * 4096 / (2 * pi * 2) is -angle / 2^13 samples for an angle
  // in 2^-24 cycles, so Q8.8 is -angle / 2^5, rounded.
  logic        [BACKOFF_W-1:0] backoff_r;
  logic                        tau_valid_r;
  logic signed [    TAU_W-1:0] tau_r;  // 2^-5 of the Q8.8 unit
  logic signed [         20:0] disc;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      backoff_r <= i_backoff;
    end
    if (angle_valid) begin
      tau_r <= TAU_W'(16) - TAU_W'(angle);
    end
  end

  assign disc = 21'(tau_r >>> 5) - 21'({backoff_r, 8'd0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tau_valid_r <= 1'b0;
      o_valid     <= 1'b0;
    end else begin
      tau_valid_r <= angle_valid;
      o_valid     <= tau_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tau_valid_r) begin
      if (disc > 21'sd32767) begin
        o_timing <= 16'sh7FFF;
      end else if (disc < -21'sd32768) begin
        o_timing <= 16'sh8000;
      end else begin
        o_timing <= 16'(disc);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) norm_r |->
                   ((sum_re >>> shift) >>> (VEC_W - 2)) == sum_t'(sum_re[SUM_W-1] ? -1 : 0));
  a_sum_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) norm_r |-> !hi_valid_r && !term_valid_r);
`endif

endmodule
