// Twiddle multiplier between two radix-2^2 stage pairs.
module cup_fft_twiddle #(
    parameter int unsigned PAIR = 0  // 0..4, after butterfly stages 2 * PAIR + 1 and 2 * PAIR + 2
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  cup_fft_pkg::fbeat_t i_beat,
    output cup_fft_pkg::fbeat_t o_beat
);

  import cup_pkg::*;
  import cup_fft_pkg::*;
  import cup_fft_twiddle_pkg::*;

  localparam int unsigned SPAN_LOG2 = FFT_LOG2 - 2 * PAIR;  // sub-transform size
  localparam int unsigned QUARTER_LOG2 = SPAN_LOG2 - 2;
  localparam int unsigned LATENCY = 7;
  localparam int unsigned HIGH_W = TW_W + TW_W;
  localparam int unsigned LOW_W = SPLIT_W + TW_W + 1;
  localparam int unsigned PART_W = HIGH_W + 1;  // product above its SPLIT_W low bits
  localparam int unsigned ROUND_W = TW_FRAC_W - SPLIT_W;  // part bits below the result
  localparam int unsigned TOP_W = PART_W - ROUND_W;  // part bits at and above the result

  // INDEX
  logic [POS_W-1:0] count_r;
  logic [SPAN_LOG2-1:0] position;
  logic [1:0] quarter;
  logic [1:0] row;
  logic [TW_INDEX_W-1:0] step;
  logic [TW_INDEX_W-1:0] index_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_beat.valid) begin
      count_r <= count_r + 1'b1;
    end
  end

  // The delays ahead put the sub-transform start three quarters into the count
  assign position = count_r[SPAN_LOG2-1:0] + SPAN_LOG2'(1 << QUARTER_LOG2);
  assign quarter = position[SPAN_LOG2-1-:2];
  assign row = {quarter[0], quarter[1]};
  assign step = TW_INDEX_W'(position[QUARTER_LOG2-1:0]);

  always_comb begin
    case (row)
      2'd0: index_nxt = '0;
      2'd1: index_nxt = step;
      2'd2: index_nxt = step << 1;
      default: index_nxt = (step << 1) + step;
    endcase
    index_nxt = index_nxt << (2 * PAIR);
  end

  // VALID AND DATA PIPELINE
  logic [LATENCY-1:0] valid_r;
  fcplx_t data_r[4];
  logic [FFT_EXP_W-1:0] exponent_r[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      exponent_r <= '{default: '0};
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_beat.valid};
      exponent_r[0] <= i_beat.exponent;
      for (int i = 1; i < LATENCY; i++) begin
        exponent_r[i] <= exponent_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r[0] <= i_beat.data;
    for (int i = 1; i < 4; i++) begin
      data_r[i] <= data_r[i-1];
    end
  end

  // TABLE LOOKUP
  logic [TW_INDEX_W-1:0] index_r;
  logic [1:0] quadrant_r;
  logic signed [TW_W-1:0] cos_near_r;
  logic signed [TW_W-1:0] cos_far_r;
  logic signed [TW_W-1:0] cosine_nxt;
  logic signed [TW_W-1:0] sine_nxt;
  logic signed [TW_W-1:0] minus_sine_nxt;
  logic signed [TW_W-1:0] cosine_r;
  logic signed [TW_W-1:0] cosine_copy_r;
  logic signed [TW_W-1:0] sine_r;
  logic signed [TW_W-1:0] minus_sine_r;
  fcplx_t data_copy_r;
  logic [TW_QUARTER_W-1:0] near;
  logic [TW_QUARTER_W-1:0] far;

  // far = quarter - near, modulo the quarter
  assign near = index_r[TW_QUARTER_W-1:0];
  assign far  = -near;

  always_ff @(posedge i_clk) begin
    index_r <= index_nxt;
    quadrant_r <= index_r[TW_INDEX_W-1-:2];
    cos_near_r <= QUARTER_COS[{1'b0, near}];
    // The quarter's end, cos(pi/2) = 0, is the only far value past the index width
    cos_far_r <= (near == '0) ? '0 : QUARTER_COS[{1'b0, far}];
  end

  // W = cos - j sin by quadrant
  // The negated sine turns the imaginary difference into a sum. Table values
  // stay within +-2^14, so every negation fits.
  always_comb begin
    case (quadrant_r)
      2'd0: begin
        cosine_nxt     = cos_near_r;
        sine_nxt       = cos_far_r;
        minus_sine_nxt = -cos_far_r;
      end
      2'd1: begin
        cosine_nxt     = -cos_far_r;
        sine_nxt       = cos_near_r;
        minus_sine_nxt = -cos_near_r;
      end
      2'd2: begin
        cosine_nxt     = -cos_near_r;
        sine_nxt       = -cos_far_r;
        minus_sine_nxt = cos_far_r;
      end
      default: begin
        cosine_nxt     = cos_far_r;
        sine_nxt       = -cos_near_r;
        minus_sine_nxt = cos_near_r;
      end
    endcase
  end

  // Parts 2 and 3 read their own copies of the cosine and the data, because a
  // register that loads four products is too slow before layout buffers it.
  // The copies are zero in invalid beats, so that synthesis keeps them apart.
  always_ff @(posedge i_clk) begin
    cosine_r      <= cosine_nxt;
    cosine_copy_r <= valid_r[1] ? cosine_nxt : '0;
    sine_r        <= sine_nxt;
    minus_sine_r  <= minus_sine_nxt;
    data_copy_r   <= valid_r[1] ? data_r[1] : '0;
  end

  // PARTIAL PRODUCTS
  // Each real product is split into a narrow low part and a high part of the
  // top 16 data bits, itself taken as two 16x8 halves of the twiddle. The low
  // part joins the halves in the next stage, and only the bits above its low
  // SPLIT_W bits take the add.
  function automatic logic signed [LOW_W-1:0] low_part(logic [SPLIT_W-1:0] low,
                                                       logic signed [TW_W-1:0] factor);
    return signed'({1'b0, low}) * factor;
  endfunction

  logic signed [LOW_W-1:0] low_r[4];
  logic signed [TW_W-1:0] data_high[4];
  logic [SPLIT_W-1:0] data_low[4];
  logic signed [TW_W-1:0] twiddle[4];
  logic signed [PART_W-1:0] part_r[4];
  logic [SPLIT_W-1:0] part_low_r[4];
  logic [3:0] part_valid_unused;

  assign data_high[0] = data_r[2].re[DATA_W-1-:TW_W];
  assign data_high[1] = data_r[2].im[DATA_W-1-:TW_W];
  assign data_high[2] = data_copy_r.im[DATA_W-1-:TW_W];
  assign data_high[3] = data_copy_r.re[DATA_W-1-:TW_W];
  assign data_low[0]  = data_r[2].re[SPLIT_W-1:0];
  assign data_low[1]  = data_r[2].im[SPLIT_W-1:0];
  assign data_low[2]  = data_copy_r.im[SPLIT_W-1:0];
  assign data_low[3]  = data_copy_r.re[SPLIT_W-1:0];
  assign twiddle[0]   = cosine_r;
  assign twiddle[1]   = sine_r;
  assign twiddle[2]   = cosine_copy_r;
  assign twiddle[3]   = minus_sine_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 4; i++) begin
      low_r[i]      <= low_part(data_low[i], twiddle[i]);
      part_low_r[i] <= low_r[i][SPLIT_W-1:0];
    end
  end

  for (genvar part = 0; part < 4; part++) begin : g_part
    cup_mul_split #(
        .A_W      (TW_W),
        .B_W      (TW_W),
        .PRODUCT_W(PART_W)
    ) u_mul (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (1'b1),
        .i_a      (data_high[part]),
        .i_b      (twiddle[part]),
        .i_addend (PART_W'(low_r[part] >>> SPLIT_W)),
        .o_valid  (part_valid_unused[part]),
        .o_product(part_r[part])
    );
  end

  // COMPLEX SUM AND ROUNDING
  // The bits below the result and the rounding half are summed apart, and their
  // carry (0 to 2) joins the upper sum one stage later. Adding the half to a
  // fraction of TW_FRAC_W bits only flips its top bit and sets the next.
  typedef logic [TW_FRAC_W+1:0] fraction_t;
  typedef logic signed [TOP_W:0] top_t;

  fraction_t fraction[4];
  logic [1:0] carry_re;
  logic [1:0] carry_im;
  top_t top[4];

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      fraction[i] = fraction_t'({part_r[i][ROUND_W-1:0], part_low_r[i]});
      top[i] = top_t'(part_r[i] >>> ROUND_W);
    end
    fraction[1][TW_FRAC_W]   = fraction[1][TW_FRAC_W-1];
    fraction[1][TW_FRAC_W-1] = !fraction[1][TW_FRAC_W-1];
    fraction[3][TW_FRAC_W]   = fraction[3][TW_FRAC_W-1];
    fraction[3][TW_FRAC_W-1] = !fraction[3][TW_FRAC_W-1];
  end

  assign carry_re = 2'((fraction[0] + fraction[1]) >> TW_FRAC_W);
  assign carry_im = 2'((fraction[2] + fraction[3]) >> TW_FRAC_W);

  logic [1:0] carry_re_r;
  logic [1:0] carry_im_r;
  top_t top_re_r;
  top_t top_im_r;
  fcplx_t result_r;

  always_ff @(posedge i_clk) begin
    carry_re_r <= carry_re;
    carry_im_r <= carry_im;
    top_re_r   <= top[0] + top[1];
    top_im_r   <= top[2] + top[3];
  end

  always_ff @(posedge i_clk) begin
    result_r.re <= fdata_t'(top_re_r + top_t'(carry_re_r));
    result_r.im <= fdata_t'(top_im_r + top_t'(carry_im_r));
  end

  assign o_beat.valid = valid_r[LATENCY-1];
  assign o_beat.data = result_r;
  assign o_beat.exponent = exponent_r[LATENCY-1];

endmodule
