// One-tap MMSE equalizer and max-log demapper, one bin per cycle.
module cup_eq
  import cup_pkg::*;
  import cup_eq_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  seleq_t                         i_eq,
    input  frame_cfg_tab_t [RX_CHAINS-1:0] i_frame_cfg,
    output llrbin_t                        o_llr,
    output obs_t                           o_obs
);

  localparam int unsigned SCALE_LAT = 11;
  localparam int unsigned RECIP_LAT = 7;
  localparam int unsigned UN_DELAY = RECIP_LAT + 1;  // un from its last stage to the reciprocal
  localparam int unsigned MSB_W = $clog2(U_W);
  localparam int unsigned XPROD_W = NORM_W + MANT_W;
  localparam int unsigned XROUND_W = SAMPLE_W + 1;
  localparam int unsigned XMAX = (1 << (SAMPLE_W - 1)) - 1;

  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic             cut;
    mod_e             modulation;
    logic [BIN_W-1:0] bin;
    sym_tag_t         tag;
    chain_t           chain;
  } info_t;

  // INPUT STAGE
  /* verilator lint_off UNUSEDSIGNAL */
  frame_cfg_t frame_cfg;  // modulation and LLR scale only
  /* verilator lint_on UNUSEDSIGNAL */
  eqin_t in_bin;
  logic data_bin;
  logic seen_data_r;
  logic seen_data_nxt;
  info_t info_nxt;
  info_t info_r0;
  cplx16_t y_r0;
  cplx16_t y_copy_r0;
  cplx16_t h_r0;
  cplx16_t h_copy_r0;
  cplx16_t h_square_r0;
  logic [NVAR_W-1:0] nvar_r0;
  logic [LLR_SCALE_W-1:0] llr_scale_r0;

  assign in_bin = i_eq.eq;

  // The single-chain build has one table whatever the chain field says
  if (RX_CHAINS > 1) begin : g_chain_table
    assign frame_cfg = i_frame_cfg[i_eq.chain][in_bin.tag.frame_gen];
  end else begin : g_one_table
    assign frame_cfg = i_frame_cfg[0][in_bin.tag.frame_gen];
  end
  assign data_bin = in_bin.valid && !in_bin.pilot;

  always_comb begin
    seen_data_nxt = seen_data_r;
    if (in_bin.valid) begin
      seen_data_nxt = in_bin.first ? !in_bin.pilot : (seen_data_r || !in_bin.pilot);
    end
  end

  // The last active bin of a symbol is never a pilot, so it marks the last data
  // bin. A cut ends the open symbol ahead of the bin of its own cycle.
  always_comb begin
    info_nxt.valid      = data_bin && in_bin.demap;
    info_nxt.first      = info_nxt.valid && (in_bin.first || !seen_data_r);
    info_nxt.last       = info_nxt.valid && in_bin.last;
    info_nxt.cut        = i_eq.cut;
    info_nxt.modulation = frame_cfg.modulation;
    info_nxt.bin        = in_bin.bin;
    info_nxt.tag        = in_bin.tag;
    info_nxt.chain      = i_eq.chain;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_data_r <= 1'b0;
      info_r0     <= '0;
    end else begin
      seen_data_r <= seen_data_nxt;
      info_r0     <= info_nxt;
    end
  end

  // Every operand register loads at most two products, because one that loads
  // four is too slow before layout buffers it. The copies take other values in
  // idle cycles, so that synthesis keeps them apart.
  always_ff @(posedge i_clk) begin
    y_r0         <= in_bin.y;
    y_copy_r0    <= in_bin.valid ? in_bin.y : '0;
    h_r0         <= in_bin.h;
    h_copy_r0    <= in_bin.valid ? in_bin.h : '0;
    h_square_r0  <= in_bin.valid ? in_bin.h : '1;
    nvar_r0      <= in_bin.nvar;
    llr_scale_r0 <= frame_cfg.llr_scale;
  end

  // PRODUCTS
  // conj(h) y takes h_i y_i, h_q y_q, h_i y_q and h_q y_i, and |h|^2 the two squares
  localparam int unsigned PRODUCTS = 6;

  sample_t factor_h[PRODUCTS];
  sample_t factor_other[PRODUCTS];
  logic signed [PROD_W-1:0] product_r2[PRODUCTS];
  logic [PRODUCTS-1:0] product_valid_unused;

  assign factor_h = '{h_r0.i, h_r0.q, h_copy_r0.i, h_copy_r0.q, h_square_r0.i, h_square_r0.q};
  assign factor_other = '{y_r0.i, y_r0.q, y_copy_r0.q, y_copy_r0.i, h_square_r0.i, h_square_r0.q};

  for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
    cup_mul_split #(
        .A_W      (SAMPLE_W),
        .B_W      (SAMPLE_W),
        .PRODUCT_W(PROD_W)
    ) u_mul (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (1'b1),
        .i_a      (factor_h[index]),
        .i_b      (factor_other[index]),
        .i_addend ('0),
        .o_valid  (product_valid_unused[index]),
        .o_product(product_r2[index])
    );
  end

  // CONJ(H) * Y AND |H|^2
  logic signed [U_W-1:0] u_i_r3;
  logic signed [U_W-1:0] u_q_r3;
  logic [POW_W-1:0] power_r3;

  always_ff @(posedge i_clk) begin
    u_i_r3   <= U_W'(product_r2[0]) + U_W'(product_r2[1]);
    u_q_r3   <= U_W'(product_r2[2]) - U_W'(product_r2[3]);
    power_r3 <= product_r2[4] + product_r2[5];
  end

  // NORMALIZATION SHIFT
  // A signed shift puts the largest of |u| and P just below 2^17, so small
  // channels keep the same relative precision as large ones.
  logic [U_W-1:0] span;
  logic [MSB_W-1:0] span_msb;
  logic signed [SHIFT_W-1:0] shift;
  logic signed [SHIFT_W-1:0] shift_r4;
  logic signed [U_W-1:0] u_i_r4;
  logic signed [U_W-1:0] u_q_r4;
  logic [POW_W-1:0] power_r4;

  assign span = (u_i_r3 ^ {U_W{u_i_r3[U_W-1]}}) | (u_q_r3 ^ {U_W{u_q_r3[U_W-1]}}) | U_W'(power_r3);

  always_comb begin
    span_msb = '0;
    for (int i = 0; i < U_W; i++) begin
      if (span[i]) begin
        span_msb = MSB_W'(i);
      end
    end
    shift = $signed(span_msb) - $signed(SHIFT_W'(NORM_W - 2));
  end

  always_ff @(posedge i_clk) begin
    shift_r4 <= shift;
    u_i_r4   <= u_i_r3;
    u_q_r4   <= u_q_r3;
    power_r4 <= power_r3;
  end

  // NORMALIZE
  logic signed [NORM_W-1:0] un_i_r5;
  logic signed [NORM_W-1:0] un_q_r5;
  logic [NORM_W-2:0] pn_r5;
  logic [DEN_W-1:0] nvar_shifted_r5;
  logic [NVAR_W-1:0] nvar_d4;
  mod_e modulation_r[6];

  logic [SHIFT_W-2:0] shift_left;
  logic [SHIFT_W-2:0] shift_right;

  assign shift_left  = shift_r4 < 0 ? (SHIFT_W - 1)'(-shift_r4) : '0;
  assign shift_right = shift_r4 < 0 ? '0 : (SHIFT_W - 1)'(shift_r4);

  always_ff @(posedge i_clk) begin
    un_i_r5         <= NORM_W'((u_i_r4 <<< shift_left) >>> shift_right);
    un_q_r5         <= NORM_W'((u_q_r4 <<< shift_left) >>> shift_right);
    pn_r5           <= (NORM_W - 1)'((power_r4 << shift_left) >> shift_right);
    nvar_shifted_r5 <= (DEN_W'(nvar_d4) << shift_left) >> shift_right;
  end

  // AMPLITUDE AND DENOMINATOR
  // The denominator's add is split at DEN_LOW_W bits, and the upper bits take
  // the carry one stage later.
  localparam int unsigned AMP_HALF_W = AMP_W / 2;
  localparam int unsigned WP_PRODUCT_W = NORM_W + AMP_W - 1;
  localparam int unsigned DEN_LOW_W = NORM_W - 1 + NVAR_FRAC_W;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [WP_PRODUCT_W-1:0] wp_product_r7;  // low bits below Q.4
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AMP_W-1:0] amp_r5;
  logic [WP_W-1:0] wp_r7;
  logic wp_valid_unused;
  logic signed [UF_W-1:0] uf_i_r6;
  logic signed [UF_W-1:0] uf_q_r6;
  logic signed [UF_W-1:0] uf_i_r7;
  logic signed [UF_W-1:0] uf_q_r7;
  logic [DEN_LOW_W:0] den_low_r6;
  logic [DEN_W-DEN_LOW_W-1:0] den_high_r6;
  logic [DEN_W-1:0] denominator_r7;
  logic signed [NORM_W-1:0] un_i_r6;
  logic signed [NORM_W-1:0] un_q_r6;

  always_ff @(posedge i_clk) begin
    amp_r5 <= amplitude(modulation_r[3]);
  end

  cup_mul_split #(
      .A_W      (NORM_W - 1),
      .B_W      (AMP_W),
      .LOW_W    (AMP_HALF_W),
      .A_SIGNED (1'b0),
      .B_SIGNED (1'b0),
      .PRODUCT_W(WP_PRODUCT_W)
  ) u_wp (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (pn_r5),
      .i_b      (amp_r5),
      .i_addend ('0),
      .o_valid  (wp_valid_unused),
      .o_product(wp_product_r7)
  );

  assign wp_r7 = wp_product_r7[AMP_W-GUARD_W+:WP_W];

  always_ff @(posedge i_clk) begin
    uf_i_r6 <= UF_W'(un_i_r5) <<< GUARD_W;
    uf_q_r6 <= UF_W'(un_q_r5) <<< GUARD_W;
    den_low_r6  <= (DEN_LOW_W + 1)'({pn_r5, NVAR_FRAC_W'(0)}) +
        (DEN_LOW_W + 1)'(nvar_shifted_r5[DEN_LOW_W-1:0]);
    den_high_r6 <= nvar_shifted_r5[DEN_W-1:DEN_LOW_W];
    un_i_r6 <= un_i_r5;
    un_q_r6 <= un_q_r5;
  end

  always_ff @(posedge i_clk) begin
    uf_i_r7 <= uf_i_r6;
    uf_q_r7 <= uf_q_r6;
    denominator_r7 <= {
      den_high_r6 + (DEN_W - DEN_LOW_W)'(den_low_r6[DEN_LOW_W]), den_low_r6[DEN_LOW_W-1:0]
    };
  end

  // DATA DELAYS
  logic [3:0][NVAR_W-1:0] nvar_r;
  logic [LLR_SCALE_W-1:0] llr_scale_r1;
  logic [SCALE_LAT-4:0][SHIFT_W-1:0] shift_r;
  logic [UN_DELAY-1:0][NORM_W-1:0] un_i_r;
  logic [UN_DELAY-1:0][NORM_W-1:0] un_q_r;

  always_ff @(posedge i_clk) begin
    nvar_r[0]       <= nvar_r0;
    llr_scale_r1    <= llr_scale_r0;
    modulation_r[0] <= info_r0.modulation;
    shift_r[0]      <= shift_r4;
    un_i_r[0]       <= un_i_r6;
    un_q_r[0]       <= un_q_r6;
    for (int i = 1; i < 4; i++) begin
      nvar_r[i] <= nvar_r[i-1];
    end
    for (int i = 1; i < 6; i++) begin
      modulation_r[i] <= modulation_r[i-1];
    end
    for (int i = 1; i < SCALE_LAT - 3; i++) begin
      shift_r[i] <= shift_r[i-1];
    end
    for (int i = 1; i < UN_DELAY; i++) begin
      un_i_r[i] <= un_i_r[i-1];
      un_q_r[i] <= un_q_r[i-1];
    end
  end

  assign nvar_d4 = nvar_r[3];

  // LLR SCALE
  logic [DIM_BITS-1:0][SCALE_W:0] scale_i;
  logic [DIM_BITS-1:0][SCALE_W:0] scale_q;
  logic signed [NEXP_W+1:0] scale_exponent;
  logic [4:0][SR_W-1:0] final_shift_r;

  cup_eq_scale u_scale (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_nvar      (nvar_r[0]),
      .i_llr_scale (llr_scale_r1),
      .i_modulation(modulation_r[0]),
      .o_scale_i   (scale_i),
      .o_scale_q   (scale_q),
      .o_exponent  (scale_exponent)
  );

  // Final shift = SR_BASE + nvar exponent - scale exponent - normalization shift
  always_ff @(posedge i_clk) begin
    final_shift_r[0] <= SR_W'((SR_W + 1)'(SR_BASE) + (SR_W + 1)'(scale_exponent) -
                             (SR_W + 1)'($signed(
        shift_r[SCALE_LAT-4]
    )));
    final_shift_r[1] <= final_shift_r[0];
    final_shift_r[2] <= final_shift_r[1];
    final_shift_r[3] <= final_shift_r[2];
    final_shift_r[4] <= final_shift_r[3];
  end

  // DEMAPPER
  logic [DIM_BITS-1:0][LLR_W-1:0] llr_i;
  logic [DIM_BITS-1:0][LLR_W-1:0] llr_q;
  mod_e modulation_d7;

  always_ff @(posedge i_clk) begin
    modulation_d7 <= modulation_r[5];
  end

  cup_eq_llr_dim #(
      .NEGATED(1'b0)
  ) u_llr_i (
      .i_clk       (i_clk),
      .i_uf        (uf_i_r7),
      .i_wp        (wp_r7),
      .i_modulation(modulation_d7),
      .i_scale     (scale_i),
      .i_shift     (final_shift_r[4]),
      .o_llr       (llr_i)
  );

  cup_eq_llr_dim #(
      .NEGATED(1'b1)
  ) u_llr_q (
      .i_clk       (i_clk),
      .i_uf        (uf_q_r7),
      .i_wp        (wp_r7),
      .i_modulation(modulation_d7),
      .i_scale     (scale_q),
      .i_shift     (final_shift_r[4]),
      .o_llr       (llr_q)
  );

  // MMSE RECIPROCAL
  logic [MANT_W-1:0] den_recip;
  logic [DEXP_W-1:0] den_exp;

  cup_eq_recip #(
      .IN_W (DEN_W),
      .EXP_W(DEXP_W)
  ) u_recip (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_value   (denominator_r7),
      .o_recip   (den_recip),
      .o_exponent(den_exp)
  );

  // EQUALIZED PRODUCT
  logic signed [NORM_W-1:0] un_i_d;
  logic signed [NORM_W-1:0] un_q_d;
  logic signed [XPROD_W-1:0] x_i_r16;
  logic signed [XPROD_W-1:0] x_q_r16;
  logic [1:0] x_valid_unused;
  logic [DEXP_W-1:0] den_exp_r15;
  logic [DEXP_W-1:0] den_exp_r16;

  assign un_i_d = un_i_r[UN_DELAY-1];
  assign un_q_d = un_q_r[UN_DELAY-1];

  cup_mul_split #(
      .A_W      (NORM_W),
      .B_W      (MANT_W),
      .B_SIGNED (1'b0),
      .PRODUCT_W(XPROD_W)
  ) u_x_i (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (un_i_d),
      .i_b      (den_recip),
      .i_addend ('0),
      .o_valid  (x_valid_unused[0]),
      .o_product(x_i_r16)
  );

  cup_mul_split #(
      .A_W      (NORM_W),
      .B_W      (MANT_W),
      .B_SIGNED (1'b0),
      .PRODUCT_W(XPROD_W)
  ) u_x_q (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (1'b1),
      .i_a      (un_q_d),
      .i_b      (den_recip),
      .i_addend ('0),
      .o_valid  (x_valid_unused[1]),
      .o_product(x_q_r16)
  );

  always_ff @(posedge i_clk) begin
    den_exp_r15 <= den_exp;
    den_exp_r16 <= den_exp_r15;
  end

  // EQUALIZED MAGNITUDE
  logic [XPROD_W-1:0] x_i_mag_r17;
  logic [XPROD_W-1:0] x_q_mag_r17;
  logic x_i_neg_r17;
  logic x_q_neg_r17;
  logic [DEXP_W-1:0] den_exp_r17;

  always_ff @(posedge i_clk) begin
    x_i_neg_r17 <= x_i_r16 < 0;
    x_q_neg_r17 <= x_q_r16 < 0;
    x_i_mag_r17 <= x_i_r16 < 0 ? -x_i_r16 : x_i_r16;
    x_q_mag_r17 <= x_q_r16 < 0 ? -x_q_r16 : x_q_r16;
    den_exp_r17 <= den_exp_r16;
  end

  // EQUALIZED SHIFT
  // x in Q3.12 is u * recip * 2^(3 - exponent). One extra bit is kept for rounding.
  logic [XPROD_W+3:0] x_i_doubled;
  logic [XPROD_W+3:0] x_q_doubled;
  logic [XROUND_W-1:0] x_i_halves_r18;
  logic [XROUND_W-1:0] x_q_halves_r18;
  logic x_i_neg_r18;
  logic x_q_neg_r18;

  assign x_i_doubled = {x_i_mag_r17, 4'b0} >> den_exp_r17;
  assign x_q_doubled = {x_q_mag_r17, 4'b0} >> den_exp_r17;

  always_ff @(posedge i_clk) begin
    x_i_halves_r18 <= x_i_doubled > (XPROD_W + 4)'(2 * XMAX) ? XROUND_W'(2 * XMAX) :
        XROUND_W'(x_i_doubled);
    x_q_halves_r18 <= x_q_doubled > (XPROD_W + 4)'(2 * XMAX) ? XROUND_W'(2 * XMAX) :
        XROUND_W'(x_q_doubled);
    x_i_neg_r18 <= x_i_neg_r17;
    x_q_neg_r18 <= x_q_neg_r17;
  end

  // EQUALIZED ROUND
  logic [SAMPLE_W-1:0] x_i_rounded;
  logic [SAMPLE_W-1:0] x_q_rounded;
  cplx16_t x_r19;

  assign x_i_rounded = SAMPLE_W'((x_i_halves_r18 + XROUND_W'(1)) >> 1);
  assign x_q_rounded = SAMPLE_W'((x_q_halves_r18 + XROUND_W'(1)) >> 1);

  always_ff @(posedge i_clk) begin
    x_r19.i <= x_i_neg_r18 ? -sample_t'(x_i_rounded) : sample_t'(x_i_rounded);
    x_r19.q <= x_q_neg_r18 ? -sample_t'(x_q_rounded) : sample_t'(x_q_rounded);
  end

  // BIN INFORMATION
  info_t info_out;

  cup_eq_delay #(
      .WIDTH($bits(info_t)),
      .DEPTH(LATENCY - 1)
  ) u_info_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (info_r0),
      .o_data (info_out)
  );

  // OUTPUTS
  always_comb begin
    o_llr.valid      = info_out.valid;
    o_llr.first      = info_out.first;
    o_llr.last       = info_out.last;
    o_llr.cut        = info_out.cut;
    o_llr.modulation = info_out.modulation;
    o_llr.tag        = info_out.tag;
    o_llr.chain      = info_out.chain;
    for (int j = 0; j < DIM_BITS; j++) begin
      o_llr.llr[2*j]   = llr_i[j];
      o_llr.llr[2*j+1] = llr_q[j];
    end
    o_obs.valid = info_out.valid;
    o_obs.data  = x_r19;
    o_obs.bin   = info_out.bin;
    o_obs.tag   = info_out.tag;
    o_obs.chain = info_out.chain;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_last_is_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_bin.valid && in_bin.last |-> !in_bin.pilot)
  else $error("cup_eq: last active bin flagged as pilot");

  a_nvar_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_bin.valid && !in_bin.first && info_r0.valid |-> in_bin.nvar == nvar_r0 || !in_bin.demap)
  else $error("cup_eq: nvar changed inside a symbol");

  a_chain_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_bin.valid |-> 32'(i_eq.chain) < RX_CHAINS)
  else $error("cup_eq: bin of a chain that the build does not have");

  for (genvar j = 0; j < LLRS_PER_BEAT; j++) begin : g_llr_range
    a_llr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_llr.valid |-> o_llr.llr[j] != LLR_W'(1 << (LLR_W - 1)))
    else $error("cup_eq: LLR %0d out of range", j);
  end

  a_first_last_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_llr.first || o_llr.last) |-> o_llr.valid)
  else $error("cup_eq: first or last without a bin");
`endif

endmodule
