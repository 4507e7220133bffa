// Wiener interpolation over the comb stream, common phase and scale to the symbol.
module cup_chest_fir
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,        // pass start: output front back to a = 0
    input  logic                       i_set,
    input  logic signed [  TRIG_W-1:0] i_cos,
    input  logic signed [  TRIG_W-1:0] i_sin,
    input  logic signed [         4:0] i_diff,         // symbol exponent minus comb exponent
    input  logic                       i_shift,        // a new comb value in entry order
    input  logic        [        31:0] i_shift_value,
    input  logic                       i_bin,          // one output bin, in increasing a
    input  logic                       i_coef_rst_n,
    input  logic                       i_coef_we,
    input  logic        [         9:0] i_coef_addr,
    input  logic        [        15:0] i_coef_wdata,
    output logic                       o_valid,
    output cplx16_t                    o_h,
    output cplx16_t                    o_h_comb,       // comb format, no phase or scale
    output logic        [ACTIVE_W-1:0] o_a
);

  localparam int unsigned BASE_W = $clog2(SR_DEPTH);
  localparam int unsigned STAGES = 14;

  logic [STAGES-1:0] valid_r;
  logic [ACTIVE_W-1:0] a_pipe_r[STAGES];

  // COMB WINDOW STORE
  logic [SR_DEPTH-1:0][31:0] sr_r;

  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      sr_r <= {sr_r[SR_DEPTH-2:0], i_shift_value};
    end
  end

  // OUTPUT FRONT
  logic [ACTIVE_W-1:0] a_r;
  logic [COMB_W-1:0] q3_r;
  logic [1:0] r3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      a_r  <= '0;
      q3_r <= '0;
      r3_r <= '0;
    end else if (i_bin) begin
      a_r  <= a_r + 1'b1;
      r3_r <= (r3_r == 2'd2) ? 2'd0 : r3_r + 2'd1;
      q3_r <= (r3_r == 2'd2) ? q3_r + 1'b1 : q3_r;
    end
  end

  // WINDOW PLACEMENT
  // The window is clamped inside its own half of the band, so DC is a band edge.
  logic neg_half;
  logic signed [COMB_W+1:0] start_raw;
  logic signed [COMB_W+1:0] start_lo;
  logic signed [COMB_W+1:0] start_hi;
  logic signed [COMB_W+1:0] start_clamped;
  logic signed [COMB_W+1:0] newest;
  logic signed [COMB_W+1:0] lead;
  logic [BASE_W-1:0] base_r;
  logic [4:0] position_r;

  assign neg_half = a_r < ACTIVE_W'(ACTIVE_HALF);
  assign start_raw = $signed({2'b0, q3_r}) - 13'sd3;
  assign start_lo = neg_half ? 13'sd0 : 13'(COMB_POS_FIRST);
  assign start_hi = neg_half ? 13'(COMB_NEG_LAST - WIENER_TAPS + 1) : 13'(COMB_ENTRIES - WIENER_TAPS);

  always_comb begin
    if (start_raw < start_lo) begin
      start_clamped = start_lo;
    end else if (start_raw > start_hi) begin
      start_clamped = start_hi;
    end else begin
      start_clamped = start_raw;
    end
    newest = $signed({2'b0, q3_r}) + 13'sd8;
    if (newest > 13'(COMB_ENTRIES - 1)) begin
      newest = 13'(COMB_ENTRIES - 1);
    end
    lead = $signed({2'b0, q3_r}) - start_clamped;
  end

  always_ff @(posedge i_clk) begin
    base_r <= BASE_W'(newest - start_clamped);
    position_r <= 5'(lead * 13'sd3 + $signed({11'b0, r3_r}) + 13'sd2);
  end

  // TAPS AND COEFFICIENTS
  logic [WIENER_TAPS-1:0][31:0] taps_r;
  logic [WIENER_TAPS-1:0][31:0] coef_row;

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < WIENER_TAPS; tap++) begin
      taps_r[tap] <= sr_r[base_r-BASE_W'(tap)];
    end
  end

  // The coefficients are configuration and survive the datapath reset
  cup_chest_coef u_coef (
      .i_clk     (i_clk),
      .i_rst_n   (i_coef_rst_n),
      .i_we      (i_coef_we),
      .i_addr    (i_coef_addr),
      .i_wdata   (i_coef_wdata),
      .i_set     (i_set),
      .i_position(position_r),
      .o_row     (coef_row)
  );

  // PRODUCTS
  // Each 16x16 product is taken as two 16x8 halves of the coefficient, because
  // one stage cannot hold the whole product with the load that the taps and
  // coefficients carry. The rounding half of h joins the first tap's products,
  // where it costs no add.
  localparam logic signed [31:0] H_ROUND = 32'sd1 <<< (COEF_FRAC - 1);

  logic signed [31:0] prod_rr_r[WIENER_TAPS];
  logic signed [31:0] prod_ii_r[WIENER_TAPS];
  logic signed [31:0] prod_ri_r[WIENER_TAPS];
  logic signed [31:0] prod_ir_r[WIENER_TAPS];
  logic [3:0] prod_valid_unused[WIENER_TAPS];

  for (genvar tap = 0; tap < WIENER_TAPS; tap++) begin : g_tap
    localparam logic signed [31:0] ROUND = (tap == 0) ? H_ROUND : 32'sd0;

    cup_mul_split #(
        .PRODUCT_W(32)
    ) u_rr (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (1'b1),
        .i_a      (taps_r[tap][15:0]),
        .i_b      (coef_row[tap][15:0]),
        .i_addend (ROUND),
        .o_valid  (prod_valid_unused[tap][0]),
        .o_product(prod_rr_r[tap])
    );

    cup_mul_split #(
        .PRODUCT_W(32)
    ) u_ii (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (1'b1),
        .i_a      (taps_r[tap][31:16]),
        .i_b      (coef_row[tap][31:16]),
        .i_addend ('0),
        .o_valid  (prod_valid_unused[tap][1]),
        .o_product(prod_ii_r[tap])
    );

    cup_mul_split #(
        .PRODUCT_W(32)
    ) u_ri (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (1'b1),
        .i_a      (taps_r[tap][15:0]),
        .i_b      (coef_row[tap][31:16]),
        .i_addend (ROUND),
        .o_valid  (prod_valid_unused[tap][2]),
        .o_product(prod_ri_r[tap])
    );

    cup_mul_split #(
        .PRODUCT_W(32)
    ) u_ir (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (1'b1),
        .i_a      (taps_r[tap][31:16]),
        .i_b      (coef_row[tap][15:0]),
        .i_addend ('0),
        .o_valid  (prod_valid_unused[tap][3]),
        .o_product(prod_ir_r[tap])
    );
  end

  // ADDER TREE
  // Every add of the tree is split into a low lane of LANE_W bits and a high
  // lane that runs one cycle behind and takes the low lane's carry.
  localparam int unsigned LANE_W = 18;
  localparam int unsigned TREE_W = 36;
  localparam int unsigned HIGH_W = TREE_W - LANE_W;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic signed [HIGH_W-1:0] high_t;

  function automatic high_t high_of(logic signed [31:0] value);
    return high_t'(value >>> LANE_W);
  endfunction

  // Level 0: re = rr - ii, im = ri + ir, per tap
  lane_t low0_re_r  [WIENER_TAPS];
  lane_t low0_im_r  [WIENER_TAPS];
  logic  carry0_re_r[WIENER_TAPS];
  logic  carry0_im_r[WIENER_TAPS];
  high_t rr_high_r  [WIENER_TAPS];
  high_t ii_high_r  [WIENER_TAPS];
  high_t ri_high_r  [WIENER_TAPS];
  high_t ir_high_r  [WIENER_TAPS];
  high_t high0_re_r [WIENER_TAPS];
  high_t high0_im_r [WIENER_TAPS];

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < WIENER_TAPS; tap++) begin
      {carry0_re_r[tap], low0_re_r[tap]} <= {1'b0, lane_t'(prod_rr_r[tap])} +
          {1'b0, ~lane_t'(prod_ii_r[tap])} + (LANE_W + 1)'(1);
      {carry0_im_r[tap], low0_im_r[tap]} <= {1'b0, lane_t'(prod_ri_r[tap])} +
          {1'b0, lane_t'(prod_ir_r[tap])};
      rr_high_r[tap] <= high_of(prod_rr_r[tap]);
      ii_high_r[tap] <= high_of(prod_ii_r[tap]);
      ri_high_r[tap] <= high_of(prod_ri_r[tap]);
      ir_high_r[tap] <= high_of(prod_ir_r[tap]);
      high0_re_r[tap] <= rr_high_r[tap] + ~ii_high_r[tap] + high_t'(carry0_re_r[tap]);
      high0_im_r[tap] <= ri_high_r[tap] + ir_high_r[tap] + high_t'(carry0_im_r[tap]);
    end
  end

  // Levels 1 to 3: pairwise sums down to one
  lane_t low1_re_r[4];
  lane_t low1_im_r[4];
  logic carry1_re_r[4];
  logic carry1_im_r[4];
  high_t high1_re_r[4];
  high_t high1_im_r[4];
  lane_t low2_re_r[2];
  lane_t low2_im_r[2];
  logic carry2_re_r[2];
  logic carry2_im_r[2];
  high_t high2_re_r[2];
  high_t high2_im_r[2];
  logic [LANE_W-1:COEF_FRAC] low3_re_r;  // bits below the result only give the carry
  logic [LANE_W-1:COEF_FRAC] low3_im_r;
  logic carry3_re_r;
  logic carry3_im_r;
  logic [LANE_W-1:COEF_FRAC] sum_low_re_r;  // bits below the result are dropped
  logic [LANE_W-1:COEF_FRAC] sum_low_im_r;
  high_t sum_high_re_r;
  high_t sum_high_im_r;

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 4; pair++) begin
      {carry1_re_r[pair], low1_re_r[pair]} <= {1'b0, low0_re_r[2*pair]} +
          {1'b0, low0_re_r[2*pair+1]};
      {carry1_im_r[pair], low1_im_r[pair]} <= {1'b0, low0_im_r[2*pair]} +
          {1'b0, low0_im_r[2*pair+1]};
      high1_re_r[pair] <= high0_re_r[2*pair] + high0_re_r[2*pair+1] + high_t'(carry1_re_r[pair]);
      high1_im_r[pair] <= high0_im_r[2*pair] + high0_im_r[2*pair+1] + high_t'(carry1_im_r[pair]);
    end
    for (int pair = 0; pair < 2; pair++) begin
      {carry2_re_r[pair], low2_re_r[pair]} <= {1'b0, low1_re_r[2*pair]} +
          {1'b0, low1_re_r[2*pair+1]};
      {carry2_im_r[pair], low2_im_r[pair]} <= {1'b0, low1_im_r[2*pair]} +
          {1'b0, low1_im_r[2*pair+1]};
      high2_re_r[pair] <= high1_re_r[2*pair] + high1_re_r[2*pair+1] + high_t'(carry2_re_r[pair]);
      high2_im_r[pair] <= high1_im_r[2*pair] + high1_im_r[2*pair+1] + high_t'(carry2_im_r[pair]);
    end
    {carry3_re_r, low3_re_r} <= (LANE_W + 1 - COEF_FRAC)'(({1'b0, low2_re_r[0]} + {1'b0, low2_re_r[1]}) >> COEF_FRAC);
    {carry3_im_r, low3_im_r} <= (LANE_W + 1 - COEF_FRAC)'(({1'b0, low2_im_r[0]} + {1'b0, low2_im_r[1]}) >> COEF_FRAC);
    sum_high_re_r <= high2_re_r[0] + high2_re_r[1] + high_t'(carry3_re_r);
    sum_high_im_r <= high2_im_r[0] + high2_im_r[1] + high_t'(carry3_im_r);
    sum_low_re_r <= low3_re_r;
    sum_low_im_r <= low3_im_r;
  end

  // Shift and saturation of the rounded sum
  function automatic sample_t shift_sat16(high_t high, logic [LANE_W-COEF_FRAC-1:0] low);
    logic signed [TREE_W-COEF_FRAC-1:0] shifted;
    shifted = $signed({high, low});
    if (shifted > 32767) begin
      return 16'sd32767;
    end else if (shifted < -32767) begin
      return -16'sd32767;
    end
    return sample_t'(shifted);
  endfunction

  // COMMON PHASE
  // Each factor of the phase loads two multipliers from two registers. The
  // second copy is taken one stage behind the first, so synthesis cannot join
  // them. The factors are steady through a pass.
  sample_t h_re_r;
  sample_t h_im_r;
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;
  logic signed [TRIG_W-1:0] cos_late_r;
  logic signed [TRIG_W-1:0] sin_late_r;
  logic [3:0] g_valid_unused;
  logic signed [31:0] g_rc_r;
  logic signed [31:0] g_is_r;
  logic signed [31:0] g_rs_r;
  logic signed [31:0] g_ic_r;
  logic signed [47:0] g_re_r;
  logic signed [47:0] g_im_r;
  logic [4:0] out_shift_r;
  logic signed [47:0] round_half_r;

  always_ff @(posedge i_clk) begin
    cos_r <= i_cos;
    sin_r <= i_sin;
    cos_late_r <= cos_r;
    sin_late_r <= sin_r;
  end

  always_ff @(posedge i_clk) begin
    h_re_r <= shift_sat16(sum_high_re_r, sum_low_re_r);
    h_im_r <= shift_sat16(sum_high_im_r, sum_low_im_r);
    g_re_r <= 48'(g_rc_r) - 48'(g_is_r) + round_half_r;
    g_im_r <= 48'(g_rs_r) + 48'(g_ic_r) + round_half_r;
  end

  cup_mul_split #(
      .A_W      (SAMPLE_W),
      .B_W      (TRIG_W),
      .PRODUCT_W(32)
  ) u_g_rc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (h_re_r),
      .i_b      (cos_r),
      .i_addend ('0),
      .o_valid  (g_valid_unused[0]),
      .o_product(g_rc_r)
  );

  cup_mul_split #(
      .A_W      (SAMPLE_W),
      .B_W      (TRIG_W),
      .PRODUCT_W(32)
  ) u_g_is (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (h_im_r),
      .i_b      (sin_r),
      .i_addend ('0),
      .o_valid  (g_valid_unused[1]),
      .o_product(g_is_r)
  );

  cup_mul_split #(
      .A_W      (SAMPLE_W),
      .B_W      (TRIG_W),
      .PRODUCT_W(32)
  ) u_g_rs (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (h_re_r),
      .i_b      (sin_late_r),
      .i_addend ('0),
      .o_valid  (g_valid_unused[2]),
      .o_product(g_rs_r)
  );

  cup_mul_split #(
      .A_W      (SAMPLE_W),
      .B_W      (TRIG_W),
      .PRODUCT_W(32)
  ) u_g_ic (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (h_im_r),
      .i_b      (cos_late_r),
      .i_addend ('0),
      .o_valid  (g_valid_unused[3]),
      .o_product(g_ic_r)
  );

  // COMB-FORMAT COPY
  localparam int unsigned COMB_DELAY = 4;
  cplx16_t comb_h_r[COMB_DELAY];

  always_ff @(posedge i_clk) begin
    comb_h_r[0] <= '{q: h_im_r, i: h_re_r};
    for (int stage = 1; stage < COMB_DELAY; stage++) begin
      comb_h_r[stage] <= comb_h_r[stage-1];
    end
  end

  assign o_h_comb = comb_h_r[COMB_DELAY-1];

  // SCALE TO THE SYMBOL
  // The rounding half joins the sums above, so the last stage only shifts and
  // saturates. The result equals round_sat16 of the plain sum.
  function automatic sample_t shift_sat48(logic signed [47:0] value, logic [4:0] amount);
    logic signed [47:0] shifted;
    shifted = value >>> amount;
    if (shifted > 48'sd32767) begin
      return 16'sd32767;
    end else if (shifted < -48'sd32767) begin
      return -16'sd32767;
    end
    return sample_t'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    out_shift_r <= 5'(6'sd14 + 6'(COMB_FRAC) + 6'(i_diff));
    round_half_r <= (out_shift_r == '0) ? '0 : 48'sd1 <<< (out_shift_r - 5'd1);
    o_h.i <= shift_sat48(g_re_r, out_shift_r);
    o_h.q <= shift_sat48(g_im_r, out_shift_r);
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      a_pipe_r <= '{default: '0};
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_bin};
      a_pipe_r[0] <= a_r;
      for (int stage = 1; stage < STAGES; stage++) begin
        a_pipe_r[stage] <= a_pipe_r[stage-1];
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_a = a_pipe_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_window_in_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bin |-> (newest - start_clamped) <= 13'(SR_DEPTH - 1) && (newest - start_clamped) >= 13'(WIENER_TAPS - 1));
  a_position_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> 32'(position_r) < WIENER_POSITIONS);
`endif

endmodule
