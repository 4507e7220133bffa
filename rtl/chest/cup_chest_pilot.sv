// Pilot engine: common phase, noise, pilot power and timing sums of one symbol.
module cup_chest_pilot
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  job_t                      i_job,
    input  logic      [BACKOFF_W-1:0] i_backoff,
    input  logic      [FFT_EXP_W-1:0] i_comb_exp,
    output logic                      o_bank_rd,
    output logic      [    BIN_W-1:0] o_bank_addr,
    input  cplx16_t                   i_bank_rdata,
    output logic                      o_comb_rd,
    output logic      [   COMB_W-1:0] o_comb_addr,
    input  logic      [         31:0] i_comb_rdata,
    output logic                      o_busy,
    output logic                      o_reading,
    output logic                      o_cfg_valid,
    output pass_cfg_t                 o_cfg,
    input  logic                      i_cfg_take,
    output disc_t                     o_disc
);

  localparam int unsigned NP_MAX = 267;
  localparam logic signed [TRIG_W-1:0] INV_GAIN = 16'sd9949;  // 2^14 / CORDIC gain
  localparam logic [31:0] MAG_SCALE = 32'd3912197244;  // 1.5 * 2^32 / CORDIC gain
  localparam logic [15:0] NVAR_K_FULL = 16'd55854;  // 2^28 / (18 * 267)
  localparam logic [15:0] NVAR_K_SHORT = 16'd56064;  // 2^28 / (18 * 266)
  localparam int unsigned NVAR_SHIFT = 20 + 2 * COMB_FRAC;
  localparam logic [15:0] PPOW_K_FULL = 16'd35345;  // 144 * 2^16 / 267
  localparam logic [15:0] PPOW_K_SHORT = 16'd35478;  // 144 * 2^16 / 266
  localparam logic [12:0] TAU_SCALE = 13'd5461;  // 2^16 / 12

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_SOLVE,
    ST_HOLD
  } state_e;

  // JOB
  state_e state_r;
  job_t job_r;
  logic [1:0] phase_r;
  logic [BACKOFF_W-1:0] backoff_r;
  logic signed [4:0] diff_r;
  logic [8:0] count_r;
  logic [8:0] pilots_r;
  logic [ACTIVE_W-1:0] a_r;
  logic [COMB_W-1:0] c_r;
  logic [BIN_W-1:0] addr_r;
  logic read_r;
  logic first_r;

  logic [ACTIVE_W-1:0] a_next;
  logic last_read;
  logic acc_done;
  logic rot_valid;

  assign a_next = a_r + ACTIVE_W'(PILOT_SPACING);
  assign last_read = read_r && (count_r == pilots_r - 9'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      read_r  <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= i_job.preamble ? ST_HOLD : ST_READ;
            read_r  <= !i_job.preamble;
          end
        end
        ST_READ: begin
          if (last_read) begin
            read_r <= 1'b0;
          end
          if (acc_done) begin
            state_r <= ST_SOLVE;
          end
        end
        ST_SOLVE: begin
          if (rot_valid) begin
            state_r <= ST_HOLD;
          end
        end
        ST_HOLD: begin
          if (i_cfg_take) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      job_r <= i_job;
      phase_r <= pilot_phase(i_job.tag.symbol);
      backoff_r <= i_backoff;
      diff_r <= exp_diff(i_job.exponent, i_comb_exp);
      pilots_r <= (pilot_phase(i_job.tag.symbol) == 2'd3) ? 9'(NP_MAX - 1) : 9'(NP_MAX);
      count_r <= '0;
      a_r <= ACTIVE_W'(PILOT_SHIFT) * ACTIVE_W'(pilot_phase(i_job.tag.symbol));
      c_r <= COMB_W'(pilot_phase(i_job.tag.symbol));
      addr_r <= bin_of_active(ACTIVE_W'(PILOT_SHIFT) * ACTIVE_W'(pilot_phase(i_job.tag.symbol)));
      first_r <= 1'b1;
    end else if (read_r) begin
      count_r <= count_r + 9'd1;
      a_r <= a_next;
      c_r <= c_r + COMB_W'(PILOT_PHASES);
      addr_r <= bin_of_active(a_next);
      first_r <= 1'b0;
    end
  end

  assign o_bank_rd   = read_r;
  assign o_bank_addr = addr_r;
  assign o_comb_rd   = read_r;
  assign o_comb_addr = c_r;
  assign o_reading   = read_r;

  // READ STAGE
  logic v1_r;
  logic last1_r;
  logic neg1_r;
  logic pair1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
      last1_r <= 1'b0;
    end else begin
      v1_r <= read_r;
      last1_r <= last_read;
    end
  end

  // Pairs 12 bins apart must lie on one side of DC
  always_ff @(posedge i_clk) begin
    neg1_r <= (c_r < COMB_W'(COMB_ENTRIES)) && PILOT_NEG[c_r];
    pair1_r <= !first_r && !((a_r >= ACTIVE_W'(ACTIVE_HALF)) && (a_r < ACTIVE_W'(ACTIVE_HALF + PILOT_SPACING)));
  end

  // SCALE COMB TO THE SYMBOL
  logic v2_r;
  logic last2_r;
  logic neg2_r;
  logic pair_neg2_r;
  logic pair2_r;
  cplx16_t y2_r;
  cplx16_t yprev2_r;
  logic signed [CSHIFT_W-1:0] cre2_r;
  logic signed [CSHIFT_W-1:0] cim2_r;
  logic prev_neg_r;

  // C * 2^-diff, rounded, keeping the comb fraction bits
  function automatic logic signed [CSHIFT_W-1:0] comb_to_symbol(sample_t value,
                                                                logic signed [4:0] diff);
    logic signed [ 5:0] left;
    logic signed [31:0] wide;
    left = -6'(diff);
    if (left >= 0) begin
      wide = 32'(value) <<< left;
    end else begin
      wide = (32'(value) + (32'sd1 <<< (-left - 1))) >>> (-left);
    end
    if (wide > 32'sd131071) begin
      return CSHIFT_W'(131071);
    end else if (wide < -32'sd131071) begin
      return -CSHIFT_W'(131071);
    end
    return CSHIFT_W'(wide);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v2_r <= 1'b0;
      last2_r <= 1'b0;
    end else begin
      v2_r <= v1_r;
      last2_r <= last1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (v1_r) begin
      y2_r <= i_bank_rdata;
      yprev2_r <= y2_r;
      cre2_r <= comb_to_symbol(sample_t'(i_comb_rdata[15:0]), diff_r);
      cim2_r <= comb_to_symbol(sample_t'(i_comb_rdata[31:16]), diff_r);
      neg2_r <= neg1_r;
      pair_neg2_r <= neg1_r ^ prev_neg_r;
      pair2_r <= pair1_r;
      prev_neg_r <= neg1_r;
    end
  end

  // PRODUCTS
  logic v3_r;
  logic last3_r;
  logic neg3_r;
  logic pair_neg3_r;
  logic pair3_r;
  logic signed [35:0] yc_rr_r;
  logic signed [35:0] yc_ii_r;
  logic signed [35:0] yc_ir_r;
  logic signed [35:0] yc_ri_r;
  logic signed [31:0] yy_rr_r;
  logic signed [31:0] yy_ii_r;
  logic signed [37:0] cc_rr_r;
  logic signed [37:0] cc_ii_r;
  logic signed [31:0] yp_rr_r;
  logic signed [31:0] yp_ii_r;
  logic signed [31:0] yp_ir_r;
  logic signed [31:0] yp_ri_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_r <= 1'b0;
      last3_r <= 1'b0;
    end else begin
      v3_r <= v2_r;
      last3_r <= last2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    yc_rr_r <= y2_r.i * cre2_r;
    yc_ii_r <= y2_r.q * cim2_r;
    yc_ir_r <= y2_r.q * cre2_r;
    yc_ri_r <= y2_r.i * cim2_r;
    yy_rr_r <= y2_r.i * y2_r.i;
    yy_ii_r <= y2_r.q * y2_r.q;
    cc_rr_r <= cre2_r * cre2_r;
    cc_ii_r <= cim2_r * cim2_r;
    yp_rr_r <= y2_r.i * yprev2_r.i;
    yp_ii_r <= y2_r.q * yprev2_r.q;
    yp_ir_r <= y2_r.q * yprev2_r.i;
    yp_ri_r <= y2_r.i * yprev2_r.q;
    neg3_r <= neg2_r;
    pair_neg3_r <= pair_neg2_r;
    pair3_r <= pair2_r;
  end

  // TERMS
  logic v4_r;
  logic last4_r;
  logic signed [ACC_W-1:0] r_re4_r;
  logic signed [ACC_W-1:0] r_im4_r;
  logic signed [ACC_W-1:0] yy4_r;
  logic signed [ACC_W-1:0] cc4_r;
  logic signed [ACC_W-1:0] s_re4_r;
  logic signed [ACC_W-1:0] s_im4_r;

  logic signed [ACC_W-1:0] r_re_term;
  logic signed [ACC_W-1:0] r_im_term;
  logic signed [ACC_W-1:0] s_re_term;
  logic signed [ACC_W-1:0] s_im_term;

  assign r_re_term = ACC_W'(yc_rr_r) + ACC_W'(yc_ii_r);
  assign r_im_term = ACC_W'(yc_ir_r) - ACC_W'(yc_ri_r);
  assign s_re_term = ACC_W'(yp_rr_r) + ACC_W'(yp_ii_r);
  assign s_im_term = ACC_W'(yp_ir_r) - ACC_W'(yp_ri_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v4_r <= 1'b0;
      last4_r <= 1'b0;
    end else begin
      v4_r <= v3_r;
      last4_r <= last3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r_re4_r <= neg3_r ? -r_re_term : r_re_term;
    r_im4_r <= neg3_r ? -r_im_term : r_im_term;
    yy4_r   <= ACC_W'(yy_rr_r) + ACC_W'(yy_ii_r);
    cc4_r   <= ACC_W'(cc_rr_r) + ACC_W'(cc_ii_r);
    if (!pair3_r) begin
      s_re4_r <= '0;
      s_im4_r <= '0;
    end else begin
      s_re4_r <= pair_neg3_r ? -s_re_term : s_re_term;
      s_im4_r <= pair_neg3_r ? -s_im_term : s_im_term;
    end
  end

  // SUMS
  logic signed [ACC_W-1:0] r_re_r;
  logic signed [ACC_W-1:0] r_im_r;
  logic signed [ACC_W-1:0] yy_r;
  logic signed [ACC_W-1:0] cc_r;
  logic signed [ACC_W-1:0] s_re_r;
  logic signed [ACC_W-1:0] s_im_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      r_re_r <= '0;
      r_im_r <= '0;
      yy_r   <= '0;
      cc_r   <= '0;
      s_re_r <= '0;
      s_im_r <= '0;
    end else if (v4_r) begin
      r_re_r <= r_re_r + r_re4_r;
      r_im_r <= r_im_r + r_im4_r;
      yy_r   <= yy_r + yy4_r;
      cc_r   <= cc_r + cc4_r;
      s_re_r <= s_re_r + s_re4_r;
      s_im_r <= s_im_r + s_im4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= v4_r && last4_r;
    end
  end

  assign acc_done = done_r;

  // ANGLES
  logic r_norm_valid;
  logic signed [MAG_W-3:0] r_norm_re;
  logic signed [MAG_W-3:0] r_norm_im;
  logic signed [6:0] r_shift;
  logic s_norm_valid;
  logic signed [23:0] s_norm_re;
  logic signed [23:0] s_norm_im;
  logic signed [6:0] s_shift_unused;

  cup_chest_norm #(
      .IN_W (ACC_W),
      .OUT_W(MAG_W - 2),
      .SH_W (7)
  ) u_norm_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_r),
      .i_re   (r_re_r),
      .i_im   (r_im_r),
      .o_valid(r_norm_valid),
      .o_re   (r_norm_re),
      .o_im   (r_norm_im),
      .o_shift(r_shift)
  );

  cup_chest_norm #(
      .IN_W (ACC_W),
      .OUT_W(24),
      .SH_W (7)
  ) u_norm_s (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_r),
      .i_re   (s_re_r),
      .i_im   (s_im_r),
      .o_valid(s_norm_valid),
      .o_re   (s_norm_re),
      .o_im   (s_norm_im),
      .o_shift(s_shift_unused)
  );

  logic phi_valid;
  logic signed [MAG_W-1:0] r_mag;
  logic signed [MAG_W-1:0] r_y_unused;
  logic signed [ANGLE_W-1:0] phi;
  logic signed [6:0] r_shift_hold_r;

  always_ff @(posedge i_clk) begin
    if (r_norm_valid) begin
      r_shift_hold_r <= r_shift;
    end
  end

  // The magnitude needs 32-bit mantissas, because at high SNR the noise numerator
  // is a few 1e-5 of the correlation term and inherits its relative error.
  cup_chest_cordic #(
      .DATA_W   (MAG_W - 2),
      .VECTORING(1'b1)
  ) u_cordic_phi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_norm_valid),
      .i_x    (r_norm_re),
      .i_y    (r_norm_im),
      .i_z    ('0),
      .o_valid(phi_valid),
      .o_x    (r_mag),
      .o_y    (r_y_unused),
      .o_z    (phi)
  );

  logic theta_valid;
  logic signed [25:0] s_x_unused;
  logic signed [25:0] s_y_unused;
  logic signed [ANGLE_W-1:0] theta;

  cup_chest_cordic #(
      .DATA_W   (24),
      .VECTORING(1'b1)
  ) u_cordic_theta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s_norm_valid),
      .i_x    (s_norm_re),
      .i_y    (s_norm_im),
      .i_z    ('0),
      .o_valid(theta_valid),
      .o_x    (s_x_unused),
      .o_y    (s_y_unused),
      .o_z    (theta)
  );

  // COS AND SIN
  logic signed [25:0] cos_wide;
  logic signed [25:0] sin_wide;
  logic signed [ANGLE_W-1:0] rot_z_unused;

  // Eight guard bits keep the truncation of 22 micro-rotations below the output LSB
  cup_chest_cordic #(
      .DATA_W   (24),
      .VECTORING(1'b0)
  ) u_cordic_rot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(phi_valid),
      .i_x    ({INV_GAIN[15:0], 8'd0}),
      .i_y    ('0),
      .i_z    (phi),
      .o_valid(rot_valid),
      .o_x    (cos_wide),
      .o_y    (sin_wide),
      .o_z    (rot_z_unused)
  );

  // NOISE NUMERATOR
  // nvar * 18 * |P| = 9 * sum|Y|^2 + 16 * sum|C|^2 - 24 * |R|, with R and C in symbol units.
  // C and R carry the comb fraction bits, so the terms are aligned to 2^(-2 * COMB_FRAC).
  logic nine_valid;
  logic energy_valid_unused;
  logic signed [WIDE_W-1:0] nine_sum;
  logic signed [WIDE_W-1:0] energy_sum;

  // 36 * sum|Y|^2 + sum|C|^2, times 16 below
  cup_chest_add #(
      .WIDTH   (WIDE_W),
      .SUBTRACT(1'b0)
  ) u_add_nine (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_r),
      .i_a    (WIDE_W'(yy_r) <<< 5),
      .i_b    (WIDE_W'(yy_r) <<< 2),
      .o_valid(nine_valid),
      .o_sum  (nine_sum)
  );

  cup_chest_add #(
      .WIDTH   (WIDE_W),
      .SUBTRACT(1'b0)
  ) u_add_energy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(nine_valid),
      .i_a    (nine_sum),
      .i_b    (WIDE_W'(cc_r)),
      .o_valid(energy_valid_unused),
      .o_sum  (energy_sum)
  );

  // 24 * |R| in 2^(-2 * COMB_FRAC) is 1.5 * |R| * 2^7, and MAG_SCALE also takes out the gain
  // The product of the two low halves only reaches bits below the result, so it is left out.
  logic [3:0] mag_valid_r;
  logic [MAG_W-2:0] mag_unsigned;
  logic [MAG_W-2:0] part_hh_r;
  logic [MAG_W-2:0] part_hl_r;
  logic [31:0] part_lh_r;
  logic [MAG_W-2:0] part_hh2_r;
  logic [MAG_W-17:0] cross_r;
  logic [MAG_W-1:0] mag_r;
  logic signed [7:0] mag_shift;
  logic signed [WIDE_W-1:0] mag_term_r;

  assign mag_unsigned = r_mag[MAG_W-2:0];
  assign mag_shift = 8'($signed(r_shift_hold_r)) + 8'sd7;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= '0;
    end else begin
      mag_valid_r <= {mag_valid_r[2:0], phi_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    part_hh_r  <= mag_unsigned[MAG_W-2:16] * MAG_SCALE[31:16];
    part_hl_r  <= mag_unsigned[MAG_W-2:16] * MAG_SCALE[15:0];
    part_lh_r  <= mag_unsigned[15:0] * MAG_SCALE[31:16];
    part_hh2_r <= part_hh_r;
    cross_r    <= (MAG_W - 16)'((MAG_W'(part_hl_r) + MAG_W'(part_lh_r)) >> 16);
    mag_r      <= MAG_W'(part_hh2_r) + MAG_W'(cross_r);
    if (mag_shift >= 0) begin
      mag_term_r <= $signed(WIDE_W'(mag_r) << mag_shift);
    end else begin
      mag_term_r <= $signed(WIDE_W'(mag_r) >> (-mag_shift));
    end
  end

  logic numerator_valid;
  logic signed [WIDE_W-1:0] numerator;

  cup_chest_add #(
      .WIDTH   (WIDE_W),
      .SUBTRACT(1'b1)
  ) u_add_numerator (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mag_valid_r[3]),
      .i_a    (energy_sum <<< 4),
      .i_b    (mag_term_r),
      .o_valid(numerator_valid),
      .o_sum  (numerator)
  );

  logic nvar_valid;
  logic [NVAR_W-1:0] nvar_value;
  logic ppow_valid;
  logic [NVAR_W-1:0] ppow_value;
  logic [WIDE_W-1:0] numerator_clip;

  assign numerator_clip = numerator[WIDE_W-1] ? '0 : numerator;

  cup_chest_fscale #(
      .IN_W   (WIDE_W),
      .OUT_W  (NVAR_W),
      .K_SHIFT(NVAR_SHIFT)
  ) u_scale_nvar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(numerator_valid),
      .i_value(numerator_clip),
      .i_k    (phase_r == 2'd3 ? NVAR_K_SHORT : NVAR_K_FULL),
      .o_valid(nvar_valid),
      .o_value(nvar_value)
  );

  cup_chest_fscale #(
      .IN_W   (WIDE_W),
      .OUT_W  (NVAR_W),
      .K_SHIFT(16)
  ) u_scale_ppow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_r),
      .i_value(WIDE_W'(yy_r)),
      .i_k    (phase_r == 2'd3 ? PPOW_K_SHORT : PPOW_K_FULL),
      .o_valid(ppow_valid),
      .o_value(ppow_value)
  );

  // TIMING DISCRIMINATOR
  // tau in Q8.8 is -theta / 12 with theta in 2^-20 cycles
  logic theta_d_r;
  logic signed [33:0] tau_prod_r;
  logic signed [15:0] timing_r;
  logic signed [25:0] timing_wide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_d_r <= 1'b0;
    end else begin
      theta_d_r <= theta_valid;
    end
  end

  assign timing_wide = 26'(-(tau_prod_r >>> 16)) - 26'($signed({1'b0, backoff_r, 8'd0}));

  always_ff @(posedge i_clk) begin
    tau_prod_r <= 34'(theta >>> 4) * 34'($signed({1'b0, TAU_SCALE}));
    if (theta_d_r) begin
      if (timing_wide > 26'sd32767) begin
        timing_r <= 16'sd32767;
      end else if (timing_wide < -26'sd32768) begin
        timing_r <= -16'sd32768;
      end else begin
        timing_r <= 16'(timing_wide);
      end
    end
  end

  // RESULTS
  logic [NVAR_W-1:0] nvar_r;
  logic [NVAR_W-1:0] ppow_r;
  logic signed [15:0] cpe_r;
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;
  logic signed [ANGLE_W-1:0] phi_round;

  assign phi_round = phi + ANGLE_W'(128);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      nvar_r <= '0;
      ppow_r <= '0;
      cpe_r  <= '0;
      cos_r  <= 16'sd16384;
      sin_r  <= '0;
    end else begin
      if (nvar_valid) begin
        nvar_r <= nvar_value;
      end
      if (ppow_valid) begin
        ppow_r <= ppow_value;
      end
      if (phi_valid) begin
        cpe_r <= 16'(phi_round >>> 8);
      end
      if (rot_valid) begin
        cos_r <= round_sat16(48'(cos_wide), 5'd8);
        sin_r <= round_sat16(48'(sin_wide), 5'd8);
      end
    end
  end

  // OUTPUTS
  logic hold_enter;

  assign hold_enter = (state_r == ST_SOLVE && rot_valid) || (state_r == ST_IDLE && i_start && i_job.preamble);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_disc.valid <= 1'b0;
    end else begin
      o_disc.valid <= hold_enter;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_enter) begin
      o_disc.preamble <= (state_r == ST_IDLE) ? 1'b1 : 1'b0;
      o_disc.tag <= (state_r == ST_IDLE) ? i_job.tag : job_r.tag;
      o_disc.cpe <= (state_r == ST_IDLE) ? '0 : cpe_r;
      o_disc.timing <= (state_r == ST_IDLE) ? '0 : timing_r;
      o_disc.nvar <= (state_r == ST_IDLE) ? '0 : nvar_r;
      o_disc.pilot_power <= (state_r == ST_IDLE) ? '0 : ppow_r;
    end
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_cfg_valid = state_r == ST_HOLD;
  assign o_cfg.job = job_r;
  assign o_cfg.phase = phase_r;
  assign o_cfg.cos_phi = cos_r;
  assign o_cfg.sin_phi = sin_r;
  assign o_cfg.nvar = nvar_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_take |-> o_cfg_valid);
  a_results_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rot_valid |-> !numerator_valid && !nvar_valid && !theta_d_r);
  a_mag_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phi_valid |-> !r_mag[MAG_W-1]);
`endif

endmodule
