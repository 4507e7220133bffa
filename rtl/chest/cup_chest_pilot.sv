// Pilot engine: common phase, noise, pilot power and timing sums of one symbol.
module cup_chest_pilot
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_start,
    input  job_t                               i_job,
    input  logic        [       BACKOFF_W-1:0] i_backoff,
    input  logic        [       FFT_EXP_W-1:0] i_comb_exp,
    input  logic                               i_comb_written,
    output logic                               o_bank_rd,
    output logic        [           BIN_W-1:0] o_bank_addr,
    input  cplx16_t                            i_bank_rdata,
    output logic                               o_comb_rd,
    output logic        [          COMB_W-1:0] o_comb_addr,
    input  logic        [                31:0] i_comb_rdata,
    output logic                               o_busy,
    output logic                               o_reading,
    output logic                               o_cfg_valid,
    output pass_cfg_t                          o_cfg,
    input  logic                               i_cfg_take,
    output disc_t                              o_disc,
    output logic signed [TIMING_WRAPPED_W-1:0] o_timing_wrapped  // with o_disc, Q9.8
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
  state_e                      state_r;
  job_t                        job_r;
  logic        [          1:0] phase_r;
  logic        [BACKOFF_W-1:0] backoff_r;
  logic signed [          4:0] exp_diff_r;
  logic        [          8:0] pilot_count_r;
  logic        [          8:0] pilot_total_r;
  logic        [ ACTIVE_W-1:0] active_r;
  logic        [   COMB_W-1:0] entry_r;
  logic        [    BIN_W-1:0] bank_addr_r;
  logic                        reading_r;
  logic                        first_pilot_r;
  logic                        comb_live_r;

  logic        [ ACTIVE_W-1:0] active_next;
  logic                        last_read;
  logic                        sums_done;
  logic                        rot_valid;

  assign active_next = active_r + ACTIVE_W'(PILOT_SPACING);
  assign last_read   = reading_r && (pilot_count_r == pilot_total_r - 9'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      reading_r   <= 1'b0;
      comb_live_r <= 1'b0;
    end else begin
      if (state_r == ST_IDLE && i_start) begin
        comb_live_r <= i_comb_written;
      end
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r   <= i_job.preamble ? ST_HOLD : ST_READ;
            reading_r <= !i_job.preamble;
          end
        end
        ST_READ: begin
          if (last_read) begin
            reading_r <= 1'b0;
          end
          if (sums_done) begin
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
    if (!i_rst_n) begin
      job_r <= '0;
      phase_r <= '0;
      pilot_total_r <= '0;
      pilot_count_r <= '0;
      first_pilot_r <= 1'b0;
    end else if (state_r == ST_IDLE && i_start) begin
      job_r <= i_job;
      phase_r <= pilot_phase(i_job.tag.symbol);
      backoff_r <= i_backoff;
      exp_diff_r <= exp_diff(i_job.exponent, i_comb_exp);
      pilot_total_r <= (pilot_phase(i_job.tag.symbol) == 2'd3) ? 9'(NP_MAX - 1) : 9'(NP_MAX);
      pilot_count_r <= '0;
      active_r <= ACTIVE_W'(PILOT_SHIFT) * ACTIVE_W'(pilot_phase(i_job.tag.symbol));
      entry_r <= COMB_W'(pilot_phase(i_job.tag.symbol));
      bank_addr_r <= bin_of_active(
          ACTIVE_W'(PILOT_SHIFT) * ACTIVE_W'(pilot_phase(i_job.tag.symbol))
      );
      first_pilot_r <= 1'b1;
    end else if (reading_r) begin
      pilot_count_r <= pilot_count_r + 9'd1;
      active_r <= active_next;
      entry_r <= entry_r + COMB_W'(PILOT_PHASES);
      bank_addr_r <= bin_of_active(active_next);
      first_pilot_r <= 1'b0;
    end
  end

  assign o_bank_rd   = reading_r;
  assign o_bank_addr = bank_addr_r;
  assign o_comb_rd   = reading_r;
  assign o_comb_addr = entry_r;
  assign o_reading   = reading_r;

  // READ STAGE
  logic read_valid_r;
  logic read_last_r;
  logic read_negative_r;
  logic read_pair_r;

  // Pairs 12 bins apart must lie on one side of DC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      read_last_r <= 1'b0;
      read_negative_r <= 1'b0;
      read_pair_r <= 1'b0;
    end else begin
      read_valid_r <= reading_r;
      read_last_r <= last_read;
      read_negative_r <= (entry_r < COMB_W'(COMB_ENTRIES)) && PILOT_NEG[entry_r];
      read_pair_r <= !first_pilot_r && !((active_r >= ACTIVE_W'(ACTIVE_HALF)) &&
          (active_r < ACTIVE_W'(ACTIVE_HALF + PILOT_SPACING)));
    end
  end

  // SCALE COMB TO THE SYMBOL
  logic scale_valid_r;
  logic scale_last_r;
  logic scale_negative_r;
  logic scale_pair_negative_r;
  logic scale_pair_r;
  logic previous_negative_r;
  cplx16_t pilot_r;
  cplx16_t previous_pilot_r;
  logic signed [CSHIFT_W-1:0] comb_re_r;
  logic signed [CSHIFT_W-1:0] comb_im_r;

  // C * 2^-diff, rounded, keeping the comb fraction bits
  // The shift amounts and the rounding half come from the job's exponent
  // difference a cycle ahead, before the first comb value arrives.
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned WIDE_SHIFT_W = SAMPLE_W + EXP_DIFF_MAX + 1;

  logic [ SHIFT_W-1:0] comb_left_r;
  logic [ SHIFT_W-1:0] comb_right_r;
  logic [SAMPLE_W-1:0] comb_half_r;

  always_ff @(posedge i_clk) begin
    comb_left_r  <= exp_diff_r < 0 ? SHIFT_W'(-exp_diff_r) : '0;
    comb_right_r <= exp_diff_r > 0 ? SHIFT_W'(exp_diff_r) : '0;
    comb_half_r  <= exp_diff_r > 0 ? SAMPLE_W'(1) << (exp_diff_r - 5'sd1) : '0;
  end

  function automatic logic signed [CSHIFT_W-1:0] comb_to_symbol(
      sample_t value, logic [SHIFT_W-1:0] left, logic [SHIFT_W-1:0] right,
      logic [SAMPLE_W-1:0] half);
    logic signed [WIDE_SHIFT_W-1:0] wide;
    if (right == '0) begin
      wide = WIDE_SHIFT_W'(value) <<< left;
    end else begin
      wide = (WIDE_SHIFT_W'(value) + WIDE_SHIFT_W'($signed({1'b0, half}))) >>> right;
    end
    if (wide > WIDE_SHIFT_W'(131071)) begin
      return CSHIFT_W'(131071);
    end else if (wide < -WIDE_SHIFT_W'(131071)) begin
      return -CSHIFT_W'(131071);
    end
    return CSHIFT_W'(wide);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r <= 1'b0;
      scale_last_r <= 1'b0;
      scale_negative_r <= 1'b0;
      scale_pair_negative_r <= 1'b0;
      scale_pair_r <= 1'b0;
      previous_negative_r <= 1'b0;
    end else begin
      scale_valid_r <= read_valid_r;
      scale_last_r  <= read_last_r;
      if (read_valid_r) begin
        scale_negative_r <= read_negative_r;
        scale_pair_negative_r <= read_negative_r ^ previous_negative_r;
        scale_pair_r <= read_pair_r;
        previous_negative_r <= read_negative_r;
      end
    end
  end

  // A symbol ahead of the first preamble after reset reads a comb that was never
  // written, so it takes zero there to keep its sums and results known.
  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      pilot_r <= i_bank_rdata;
      previous_pilot_r <= pilot_r;
      comb_re_r <= comb_live_r ? comb_to_symbol(
          sample_t'(i_comb_rdata[15:0]), comb_left_r, comb_right_r, comb_half_r
      ) : '0;
      comb_im_r <= comb_live_r ? comb_to_symbol(
          sample_t'(i_comb_rdata[31:16]), comb_left_r, comb_right_r, comb_half_r
      ) : '0;
    end
  end

  // SUMS
  logic sums_valid;
  logic signed [ACC_W-1:0] corr_re_sum;
  logic signed [ACC_W-1:0] corr_im_sum;
  logic signed [ACC_W-1:0] pilot_energy;
  logic signed [ACC_W-1:0] comb_energy;
  logic signed [ACC_W-1:0] slope_re_sum;
  logic signed [ACC_W-1:0] slope_im_sum;

  cup_chest_sums u_sums (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (state_r == ST_IDLE),
      .i_valid         (scale_valid_r),
      .i_last          (scale_last_r),
      .i_negative      (scale_negative_r),
      .i_pair          (scale_pair_r),
      .i_pair_negative (scale_pair_negative_r),
      .i_pilot         (pilot_r),
      .i_previous_pilot(previous_pilot_r),
      .i_comb_re       (comb_re_r),
      .i_comb_im       (comb_im_r),
      .o_valid         (sums_valid),
      .o_corr_re       (corr_re_sum),
      .o_corr_im       (corr_im_sum),
      .o_pilot_energy  (pilot_energy),
      .o_comb_energy   (comb_energy),
      .o_slope_re      (slope_re_sum),
      .o_slope_im      (slope_im_sum)
  );

  assign sums_done = sums_valid;

  // ANGLES
  logic corr_norm_valid;
  logic signed [MAG_W-3:0] corr_norm_re;
  logic signed [MAG_W-3:0] corr_norm_im;
  logic signed [6:0] corr_shift;
  logic slope_norm_valid;
  logic signed [23:0] slope_norm_re;
  logic signed [23:0] slope_norm_im;
  logic signed [6:0] slope_shift_unused;

  cup_chest_norm #(
      .IN_W (ACC_W),
      .OUT_W(MAG_W - 2),
      .SH_W (7)
  ) u_norm_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sums_valid),
      .i_re   (corr_re_sum),
      .i_im   (corr_im_sum),
      .o_valid(corr_norm_valid),
      .o_re   (corr_norm_re),
      .o_im   (corr_norm_im),
      .o_shift(corr_shift)
  );

  cup_chest_norm #(
      .IN_W (ACC_W),
      .OUT_W(24),
      .SH_W (7)
  ) u_norm_s (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sums_valid),
      .i_re   (slope_re_sum),
      .i_im   (slope_im_sum),
      .o_valid(slope_norm_valid),
      .o_re   (slope_norm_re),
      .o_im   (slope_norm_im),
      .o_shift(slope_shift_unused)
  );

  logic phi_valid;
  logic signed [MAG_W-1:0] corr_mag;
  logic signed [MAG_W-1:0] corr_y_unused;
  logic signed [ANGLE_W-1:0] phi;
  logic signed [7:0] mag_shift_r;  // normalization shift of |R| plus 7

  always_ff @(posedge i_clk) begin
    if (corr_norm_valid) begin
      mag_shift_r <= 8'(corr_shift) + 8'sd7;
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
      .i_valid(corr_norm_valid),
      .i_x    (corr_norm_re),
      .i_y    (corr_norm_im),
      .i_z    ('0),
      .o_valid(phi_valid),
      .o_x    (corr_mag),
      .o_y    (corr_y_unused),
      .o_z    (phi)
  );

  logic theta_valid;
  logic signed [25:0] slope_x_unused;
  logic signed [25:0] slope_y_unused;
  logic signed [ANGLE_W-1:0] theta;

  cup_chest_cordic #(
      .DATA_W   (24),
      .VECTORING(1'b1)
  ) u_cordic_theta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(slope_norm_valid),
      .i_x    (slope_norm_re),
      .i_y    (slope_norm_im),
      .i_z    ('0),
      .o_valid(theta_valid),
      .o_x    (slope_x_unused),
      .o_y    (slope_y_unused),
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
  cup_add #(
      .WIDTH   (WIDE_W),
      .SUBTRACT(1'b0)
  ) u_add_nine (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sums_valid),
      .i_a    (WIDE_W'(pilot_energy) <<< 5),
      .i_b    (WIDE_W'(pilot_energy) <<< 2),
      .o_valid(nine_valid),
      .o_sum  (nine_sum)
  );

  cup_add #(
      .WIDTH   (WIDE_W),
      .SUBTRACT(1'b0)
  ) u_add_energy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(nine_valid),
      .i_a    (nine_sum),
      .i_b    (WIDE_W'(comb_energy)),
      .o_valid(energy_valid_unused),
      .o_sum  (energy_sum)
  );

  // 24 * |R| in 2^(-2 * COMB_FRAC) is 1.5 * |R| * 2^7, and MAG_SCALE also takes out the gain
  // The product of the two low halves only reaches bits below the result, so it is left out.
  // The two middle products are added in halves: only the carry of the low halves is kept.
  logic [3:0] mag_valid_r;
  logic [MAG_W-2:0] mag_unsigned;
  logic [MAG_W-2:0] product_top_r;
  logic [MAG_W-2:0] product_middle_r;
  logic [31:0] product_low_r;
  logic [MAG_W-2:0] product_top_2_r;
  logic [MAG_W-17:0] middle_high_r;
  logic middle_carry_r;
  logic [MAG_W-1:0] mag_r;
  logic signed [WIDE_W-1:0] mag_term_r;

  assign mag_unsigned = corr_mag[MAG_W-2:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= '0;
    end else begin
      mag_valid_r <= {mag_valid_r[2:0], phi_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    product_top_r <= mag_unsigned[MAG_W-2:16] * MAG_SCALE[31:16];
    product_middle_r <= mag_unsigned[MAG_W-2:16] * MAG_SCALE[15:0];
    product_low_r <= mag_unsigned[15:0] * MAG_SCALE[31:16];
    product_top_2_r <= product_top_r;
    middle_high_r <= (MAG_W - 16)'(product_middle_r[MAG_W-2:16]) + (MAG_W - 16)'(product_low_r[31:16]);
    middle_carry_r <= 1'(({1'b0, product_middle_r[15:0]} + {1'b0, product_low_r[15:0]}) >> 16);
    mag_r <= MAG_W'(product_top_2_r) + MAG_W'(middle_high_r) + MAG_W'(middle_carry_r);
    if (mag_shift_r >= 0) begin
      mag_term_r <= $signed(WIDE_W'(mag_r) << mag_shift_r);
    end else begin
      mag_term_r <= $signed(WIDE_W'(mag_r) >> (-mag_shift_r));
    end
  end

  logic numerator_valid;
  logic signed [WIDE_W-1:0] numerator;

  cup_add #(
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
  logic power_valid;
  logic [NVAR_W-1:0] power_value;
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
  ) u_scale_power (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sums_valid),
      .i_value(WIDE_W'(pilot_energy)),
      .i_k    (phase_r == 2'd3 ? PPOW_K_SHORT : PPOW_K_FULL),
      .o_valid(power_valid),
      .o_value(power_value)
  );

  // TIMING DISCRIMINATOR
  // tau in Q8.8 is -theta / 12 with theta in 2^-20 cycles
  logic theta_valid_r;
  logic signed [33:0] tau_product_r;
  logic signed [15:0] timing_r;
  logic signed [25:0] timing_wide;
  logic signed [25:0] timing_bias_r;  // 1 - B in Q8.8

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_valid_r <= 1'b0;
    end else begin
      theta_valid_r <= theta_valid;
    end
  end

  // -x - B is computed as ~x + (1 - B), one add
  assign timing_wide = 26'(~(tau_product_r >>> 16)) + timing_bias_r;

  always_ff @(posedge i_clk) begin
    timing_bias_r <= 26'sd1 - 26'($signed({1'b0, backoff_r, 8'd0}));
    tau_product_r <= 34'(theta >>> 4) * 34'($signed({1'b0, TAU_SCALE}));
    if (theta_valid_r) begin
      if (timing_wide > 26'sd32767) begin
        timing_r <= 16'sd32767;
      end else if (timing_wide < -26'sd32768) begin
        timing_r <= -16'sd32768;
      end else begin
        timing_r <= 16'(timing_wide);
      end
    end
  end

  // WRAPPED DISCRIMINATOR
  // The timing loop takes tau - B modulo 4096/12 samples, which the saturated
  // timing loses once B passes 128 samples.
  logic                               wrap_valid_unused;
  logic signed [TIMING_WRAPPED_W-1:0] timing_wrapped;

  cup_chest_wrap #(
      .IN_W(26)
  ) u_wrap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(theta_valid_r),
      .i_value(timing_wide),
      .o_valid(wrap_valid_unused),
      .o_value(timing_wrapped)
  );

  // RESULTS
  logic [NVAR_W-1:0] nvar_r;
  logic [NVAR_W-1:0] power_r;
  logic signed [15:0] cpe_r;
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;
  logic signed [ANGLE_W-1:0] phi_round;

  assign phi_round = phi + ANGLE_W'(128);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      nvar_r  <= '0;
      power_r <= '0;
      cpe_r   <= '0;
      cos_r   <= 16'sd16384;
      sin_r   <= '0;
    end else begin
      if (nvar_valid) begin
        nvar_r <= nvar_value;
      end
      if (power_valid) begin
        power_r <= power_value;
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

  // A partial preamble raises no set, because it is never measured
  assign hold_enter = (state_r == ST_SOLVE && rot_valid) ||
      (state_r == ST_IDLE && i_start && i_job.preamble && !i_job.partial);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_disc.valid <= 1'b0;
      o_disc.preamble <= 1'b0;
      o_disc.tag <= '0;
    end else begin
      o_disc.valid <= hold_enter;
      if (hold_enter) begin
        o_disc.preamble <= (state_r == ST_IDLE) ? 1'b1 : 1'b0;
        o_disc.tag <= (state_r == ST_IDLE) ? i_job.tag : job_r.tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_enter) begin
      o_disc.cpe <= (state_r == ST_IDLE) ? '0 : cpe_r;
      o_disc.timing <= (state_r == ST_IDLE) ? '0 : timing_r;
      o_timing_wrapped <= (state_r == ST_IDLE) ? '0 : timing_wrapped;
      o_disc.nvar <= (state_r == ST_IDLE) ? '0 : nvar_r;
      o_disc.pilot_power <= (state_r == ST_IDLE) ? '0 : power_r;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rot_valid |-> !numerator_valid && !nvar_valid && !theta_valid_r && !$past(
      theta_valid_r
  ));
  a_mag_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phi_valid |-> !corr_mag[MAG_W-1]);
  a_comb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r && comb_live_r |-> !$isunknown(
      i_comb_rdata
  ));
`endif

endmodule
