// Preamble acquisition: autocorrelation plateau, CFO, CIR peak checks, first path and slope offset.
module cup_acq
  import cup_pkg::*;
  import cup_acq_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  eslot_t         i_eslot,
    input  tstamp_t        i_preamble_t,
    input  logic           i_preamble_valid,
    input  fbin_t          i_bin,
    input  finv_t          i_finv,
    input  frame_cfg_tab_t i_frame_cfg,
    input  mode_e          i_mode,
    input  logic           i_abort,
    input  acq_cfg_t       i_cfg,
    output acq_result_t    o_result,
    output acq_status_t    o_status,
    output cplx16_t        o_plateau_p    // best plateau point, for the CFO shift of the product
);

  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned POST_W = 6;
  localparam logic [POST_W-1:0] POST_ANGLE_P = POST_W'(CORDIC_STAGES + 2);
  localparam logic [POST_W-1:0] POST_ANGLE_S = POST_W'(CORDIC_STAGES + 4);
  localparam logic [POST_W-1:0] POST_DIV_START = POST_W'(6);
  localparam logic [POST_W-1:0] POST_CYCLES = POST_W'(CORDIC_STAGES + 20);
  localparam logic [31:0] ARM_LEAD = 32'd512 << T_FRAC_W;
  localparam logic [31:0] FREEZE_LEAD = 32'd256 << T_FRAC_W;
  localparam logic [31:0] LATE_LEAD = 32'd0 - (32'd3072 << T_FRAC_W);  // low word of -3,072
  localparam logic [31:0] SPAN_T = AC_SPAN << T_FRAC_W;

  // Wrap of the offset, 4,096 / 12 samples in Q16.16, rounded
  localparam logic signed [31:0] PERIOD_Q16 = 32'sd22369621;
  localparam logic signed [31:0] HALF_Q16 = 32'sd11184810;

  typedef logic [15:0][31:0] turn_table_t;

  // k * 4,096 / 12 samples in Q16.16 for k = -8 .. 7, indexed by k mod 16
  function automatic turn_table_t turn_table();
    turn_table_t table_value;
    for (int turn = -8; turn < 8; turn++) begin
      table_value[turn&15] = turn * int'(PERIOD_Q16);
    end
    return table_value;
  endfunction

  localparam turn_table_t TURN_Q16 = turn_table();

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT,
    ST_ARMED,
    ST_GATE,
    ST_FINV,
    ST_CIR,
    ST_POST
  } state_e;

  state_e state_r;
  logic   mode_active;

  assign mode_active = (i_mode == MODE_ACQUIRE) || (i_mode == MODE_HOLDOVER);

  // CONFIGURATION
  logic [10:0] window_now;
  logic [10:0] window_r;
  logic [15:0] ac_threshold_r;
  logic [15:0] peak_threshold_r;
  logic [ 9:0] agree_tol_r;
  logic [15:0] fp_threshold_r;

  assign window_now = (i_cfg.window > 10'(WINDOW_MAX)) ? 11'(WINDOW_MAX) : {1'b0, i_cfg.window};

  // PREDICTION AND LEAD
  // The prediction follows the resampler until 256 samples before the
  // predicted preamble and is frozen from then on, because the resampler
  // moves it to the next frame once the preamble has started. The gate opens
  // thousands of samples later. The lead is taken against the T of every
  // slot, valid or not, so it never rests on the time of a stopped stream.
  // The first valid prediction after a wait without one comes from a fresh
  // re-anchor, which can be ready only after its preamble has started. It is
  // taken on any lead above -3,072 samples, where the widest gate still lies
  // ahead, and frozen once it has held for eight cycles, so that the
  // plateau's stages no longer judge candidates against the gate of an
  // invalid prediction.
  tstamp_t        t_now_r;
  tstamp_t        pred_r;
  logic           pred_valid_r;
  logic           pred_gap_r;  // waiting without a valid prediction
  logic           lead_valid_1_r;
  logic           lead_gap_1_r;
  logic           lead_valid_r;
  logic           lead_gap_r;
  logic           lead_fresh_r;  // a gap came before the next valid lead
  logic    [ 2:0] lead_age_r;  // cycles of valid lead, saturating
  logic    [31:0] lead_lo_r;
  logic    [31:0] lead_lo_d_r;
  logic           lead_borrow_r;
  logic    [31:0] lead_pred_hi_r;
  logic    [31:0] lead_t_hi_r;
  logic    [31:0] lead_hi_r;
  logic    [32:0] lead_lo;
  logic           lead_above_arm;
  logic           lead_above_late;
  logic           lead_at_freeze;
  logic           waiting;

  assign waiting = (state_r == ST_WAIT) || (state_r == ST_ARMED);

  assign lead_lo = {1'b0, pred_r[31:0]} - {1'b0, t_now_r[31:0]};

  // Reset the prediction and its lead, because the plateau gate compares
  // every sample against the prediction, also when acquisition is bypassed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_now_r        <= '0;
      pred_r         <= '0;
      pred_valid_r   <= 1'b0;
      pred_gap_r     <= 1'b0;
      lead_valid_1_r <= 1'b0;
      lead_gap_1_r   <= 1'b0;
      lead_valid_r   <= 1'b0;
      lead_gap_r     <= 1'b0;
      lead_fresh_r   <= 1'b0;
      lead_age_r     <= '0;
      lead_lo_r      <= '0;
      lead_borrow_r  <= 1'b0;
      lead_pred_hi_r <= '0;
      lead_t_hi_r    <= '0;
      lead_lo_d_r    <= '0;
      lead_hi_r      <= '0;
    end else begin
      t_now_r        <= i_eslot.slot.t;
      pred_valid_r   <= waiting && i_preamble_valid;
      pred_gap_r     <= waiting && !i_preamble_valid;
      lead_valid_1_r <= pred_valid_r;
      lead_gap_1_r   <= pred_gap_r;
      lead_valid_r   <= lead_valid_1_r;
      lead_gap_r     <= lead_gap_1_r;
      if (!waiting || lead_valid_r) begin
        lead_fresh_r <= 1'b0;
      end else if (lead_gap_r) begin
        lead_fresh_r <= 1'b1;
      end
      if (!lead_valid_r) begin
        lead_age_r <= '0;
      end else if (lead_age_r != '1) begin
        lead_age_r <= lead_age_r + 3'd1;
      end
      if (waiting) begin
        pred_r <= i_preamble_t;
      end
      lead_lo_r      <= lead_lo[31:0];
      lead_borrow_r  <= lead_lo[32];
      lead_pred_hi_r <= pred_r[63:32];
      lead_t_hi_r    <= t_now_r[63:32];
      lead_lo_d_r    <= lead_lo_r;
      lead_hi_r      <= lead_pred_hi_r - lead_t_hi_r - 32'(lead_borrow_r);
    end
  end

  assign lead_above_arm = lead_valid_r && !lead_hi_r[31] &&
      (lead_hi_r != '0 || lead_lo_d_r > ARM_LEAD);
  assign lead_above_late = lead_valid_r &&
      (!lead_hi_r[31] || (lead_hi_r == '1 && lead_lo_d_r > LATE_LEAD));
  assign lead_at_freeze = lead_valid_r && lead_age_r == '1 &&
      (lead_hi_r[31] || (lead_hi_r == '0 && lead_lo_d_r <= FREEZE_LEAD));

  // Gate reference: prediction plus 4,095 samples
  tstamp_t        gate_t;
  logic    [31:0] gate_lo_r;
  logic           gate_carry_r;
  logic    [31:0] gate_hi_r;
  logic    [32:0] gate_lo;

  assign gate_lo = {1'b0, pred_r[31:0]} + {1'b0, SPAN_T};
  assign gate_t  = {gate_hi_r, gate_lo_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_lo_r    <= '0;
      gate_carry_r <= 1'b0;
      gate_hi_r    <= '0;
    end else begin
      gate_lo_r    <= gate_lo[31:0];
      gate_carry_r <= gate_lo[32];
      gate_hi_r    <= pred_r[63:32] + 32'(gate_carry_r);
    end
  end

  // AUTOCORRELATION
  logic                    corr_valid;
  logic                    corr_primed;
  logic signed [ACC_W-1:0] corr_p_re;
  logic signed [ACC_W-1:0] corr_p_im;
  logic signed [ACC_W-1:0] corr_energy;
  tstamp_t                 corr_t;

  cup_acq_corr u_corr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_eslot (i_eslot),
      .o_valid (corr_valid),
      .o_primed(corr_primed),
      .o_p_re  (corr_p_re),
      .o_p_im  (corr_p_im),
      .o_energy(corr_energy),
      .o_t     (corr_t)
  );

  logic               gate_clear;
  logic               plateau_done;
  logic               plateau_found;
  logic signed [15:0] best_re;
  logic signed [15:0] best_im;
  logic        [15:0] best_energy;
  logic        [31:0] best_mag2;
  logic signed [15:0] best_offset;

  assign gate_clear = (state_r == ST_ARMED) && mode_active && !i_abort && lead_at_freeze;

  cup_acq_plateau u_plateau (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (corr_valid),
      .i_primed     (corr_primed),
      .i_p_re       (corr_p_re),
      .i_p_im       (corr_p_im),
      .i_energy     (corr_energy),
      .i_t          (corr_t),
      .i_gate_t     (gate_t),
      .i_window     (window_r),
      .i_enable     (state_r == ST_GATE),
      .i_clear      (gate_clear),
      .o_done       (plateau_done),
      .o_found      (plateau_found),
      .o_best_re    (best_re),
      .o_best_im    (best_im),
      .o_best_energy(best_energy),
      .o_best_mag2  (best_mag2),
      .o_best_offset(best_offset)
  );

  // DISCRIMINATOR AND CIR
  logic               disc_done;
  logic signed [15:0] disc_re;
  logic signed [15:0] disc_im;

  cup_acq_disc u_disc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_finv  (i_finv),
      .i_enable(state_r == ST_FINV),
      .o_done  (disc_done),
      .o_s_re  (disc_re),
      .o_s_im  (disc_im)
  );

  logic                        cir_done;
  logic                        cir_found;
  logic        [  POWER_W-1:0] peak;
  logic        [  POWER_W-1:0] below;
  logic        [  POWER_W-1:0] above;
  logic signed [    LAG_W-1:0] peak_lag;
  logic        [  TOTAL_W-1:0] total;
  logic        [BACKOFF_W-1:0] backoff;
  logic        [  FRAME_W-1:0] frame;
  logic signed [    LAG_W-1:0] path_lag;
  logic        [  POWER_W-1:0] path_mid;
  logic        [  POWER_W-1:0] path_below;
  logic        [  POWER_W-1:0] path_above;

  cup_acq_cir u_cir (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bin         (i_bin),
      .i_frame_cfg   (i_frame_cfg),
      .i_window      (window_r),
      .i_fp_threshold(fp_threshold_r),
      .i_enable      (state_r == ST_CIR),
      .o_done        (cir_done),
      .o_found       (cir_found),
      .o_peak        (peak),
      .o_below       (below),
      .o_above       (above),
      .o_peak_lag    (peak_lag),
      .o_total       (total),
      .o_backoff     (backoff),
      .o_frame       (frame),
      .o_path_lag    (path_lag),
      .o_path_mid    (path_mid),
      .o_path_below  (path_below),
      .o_path_above  (path_above)
  );

  // ATTEMPT CONTROL
  logic [TIMEOUT_W-1:0] timeout_r;
  logic                 timed_out_r;
  logic [   POST_W-1:0] post_count_r;
  logic                 result_now;

  assign result_now = (state_r == ST_POST) && (post_count_r == POST_CYCLES) && mode_active && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      timeout_r    <= '0;
      timed_out_r  <= 1'b0;
      post_count_r <= '0;
    end else if (!mode_active) begin
      state_r <= ST_IDLE;
    end else if (i_abort) begin
      state_r <= ST_WAIT;
    end else begin
      timeout_r    <= timeout_r + TIMEOUT_W'(1);
      post_count_r <= post_count_r + POST_W'(1);
      case (state_r)
        ST_IDLE: state_r <= ST_WAIT;
        ST_WAIT: begin
          if (lead_above_arm || (lead_fresh_r && lead_above_late)) begin
            state_r <= ST_ARMED;
          end
        end
        ST_ARMED: begin
          if (!lead_valid_r) begin
            state_r <= ST_WAIT;
          end else if (lead_at_freeze) begin
            state_r <= ST_GATE;
          end
        end
        ST_GATE: begin
          timeout_r   <= '0;
          timed_out_r <= 1'b0;
          if (plateau_done) begin
            state_r <= ST_FINV;
          end
        end
        ST_FINV: begin
          if (disc_done) begin
            state_r <= ST_CIR;
          end else if (timeout_r == '1) begin
            timed_out_r <= 1'b1;
            state_r     <= ST_POST;
          end
          post_count_r <= '0;
        end
        ST_CIR: begin
          if (cir_done) begin
            state_r <= ST_POST;
          end else if (timeout_r == '1) begin
            timed_out_r <= 1'b1;
            state_r     <= ST_POST;
          end
          post_count_r <= '0;
        end
        default: begin
          if (post_count_r == POST_CYCLES) begin
            state_r <= ST_WAIT;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r         <= '0;
      ac_threshold_r   <= '0;
      peak_threshold_r <= '0;
      agree_tol_r      <= '0;
      fp_threshold_r   <= '0;
    end else if (gate_clear) begin
      window_r         <= window_now;
      ac_threshold_r   <= i_cfg.ac_threshold;
      peak_threshold_r <= i_cfg.peak_threshold;
      agree_tol_r      <= i_cfg.agree_tol;
      fp_threshold_r   <= i_cfg.fp_threshold;
    end
  end

  // POST: THRESHOLD AND AGREEMENT
  // Everything below settles from held inputs while post_count_r runs.
  logic        [15:0] energy2_r;
  logic        [31:0] ac_rhs_r;
  logic               ac_pass_r;
  logic signed [16:0] agree_low_r;
  logic signed [16:0] agree_high_r;
  logic               agree_r;

  always_ff @(posedge i_clk) begin
    energy2_r    <= 16'((32'(best_energy) * 32'(best_energy)) >> 16);
    ac_rhs_r     <= 32'(ac_threshold_r) * 32'(energy2_r);
    ac_pass_r    <= plateau_found && best_energy != '0 && ({best_mag2, 1'b0} >= {1'b0, ac_rhs_r});
    agree_low_r  <= 17'(best_offset) - 17'(PLATEAU_LEN) - 17'(agree_tol_r);
    agree_high_r <= 17'(best_offset) + 17'(agree_tol_r);
    agree_r      <= (17'(peak_lag) >= agree_low_r) && (17'(peak_lag) <= agree_high_r);
  end

  // POST: PEAK OVER MEAN
  // peak * 2045 * 256 >= thr * outside, with both sides as 16-bit mantissas
  // and exponents.
  localparam int unsigned OUT_LO_W = TOTAL_W / 2;
  logic        [                32:0] pair_r;
  logic        [                33:0] three_r;
  logic        [          OUT_LO_W:0] outside_lo_r;
  logic        [         TOTAL_W-1:0] outside_r;
  logic        [                 6:0] peak_lead_r;
  logic        [                 6:0] outside_lead_r;
  logic        [                15:0] peak_mant_r;
  logic        [                15:0] outside_mant_r;
  logic signed [                 8:0] scale_diff_r;
  logic        [                27:0] peak_side_r;
  logic        [                31:0] outside_side_r;
  logic signed [                 8:0] scale_diff2_r;
  logic                               peak_pass_r;
  logic        [                34:0] peak_side_up;
  logic        [                27:0] peak_side_down;
  logic        [                 4:0] down_shift;
  logic        [TOTAL_W-OUT_LO_W-1:0] three_hi;
  logic        [TOTAL_W-OUT_LO_W-1:0] borrow_hi;

  assign three_hi  = (TOTAL_W - OUT_LO_W)'(three_r[33:OUT_LO_W]);
  assign borrow_hi = (TOTAL_W - OUT_LO_W)'(outside_lo_r[OUT_LO_W]);

  always_ff @(posedge i_clk) begin
    pair_r <= 33'(below) + 33'(above);
    three_r <= 34'(peak) + 34'(pair_r);
    outside_lo_r <= {1'b0, total[OUT_LO_W-1:0]} - {1'b0, three_r[OUT_LO_W-1:0]};
    outside_r[OUT_LO_W-1:0] <= outside_lo_r[OUT_LO_W-1:0];
    outside_r[TOTAL_W-1:OUT_LO_W] <= total[TOTAL_W-1:OUT_LO_W] - three_hi - borrow_hi;
    peak_lead_r <= lead_one(64'(peak));
    outside_lead_r <= lead_one(64'(outside_r));
    peak_mant_r <= 16'({peak, 15'd0} >> peak_lead_r);
    outside_mant_r <= 16'({outside_r, 15'd0} >> outside_lead_r);
    scale_diff_r <= 9'(peak_lead_r) + 9'sd8 - 9'(outside_lead_r);
    peak_side_r <= peak_mant_r * 12'(OUTSIDE_LAGS);
    outside_side_r <= peak_threshold_r * outside_mant_r;
    scale_diff2_r <= scale_diff_r;
  end

  assign peak_side_up   = 35'(peak_side_r) << scale_diff2_r[2:0];
  assign down_shift     = (scale_diff2_r < -9'sd27) ? 5'd28 : 5'(-scale_diff2_r);
  assign peak_side_down = peak_side_r >> down_shift;

  always_ff @(posedge i_clk) begin
    if (peak_mant_r == '0) begin
      peak_pass_r <= 1'b0;
    end else if (scale_diff2_r > 9'sd7) begin
      peak_pass_r <= 1'b1;
    end else if (!scale_diff2_r[8]) begin
      peak_pass_r <= peak_side_up >= 35'(outside_side_r);
    end else begin
      peak_pass_r <= 32'(peak_side_down) >= outside_side_r;
    end
  end

  // POST: THREE-POINT INTERPOLATION
  // on the path tap and its neighbours
  logic        [ 6:0] path_lead_r;
  logic        [ 5:0] interp_shift;
  logic        [16:0] p_mid_r;
  logic        [17:0] p_below_r;
  logic        [17:0] p_above_r;
  logic signed [19:0] interp_num_r;
  logic        [18:0] side_sum_r;
  logic signed [20:0] interp_den_r;
  logic        [18:0] num_abs_r;
  logic               interp_clamp_r;
  logic               div_done;
  logic        [ 7:0] div_quo;
  logic        [ 7:0] quo_r;
  logic signed [ 8:0] fraction;
  logic        [32:0] below_shifted;
  logic        [32:0] above_shifted;

  assign interp_shift  = (path_lead_r > 7'd15) ? 6'(path_lead_r - 7'd15) : '0;
  assign below_shifted = 33'(path_below) >> interp_shift;
  assign above_shifted = 33'(path_above) >> interp_shift;

  always_ff @(posedge i_clk) begin
    path_lead_r    <= lead_one(64'(path_mid));
    p_mid_r        <= 17'(path_mid >> interp_shift);
    p_below_r      <= (below_shifted > 33'h1FFFF) ? 18'h1FFFF : 18'(below_shifted);
    p_above_r      <= (above_shifted > 33'h1FFFF) ? 18'h1FFFF : 18'(above_shifted);
    interp_num_r   <= 20'(p_above_r) - 20'(p_below_r);
    side_sum_r     <= 19'(p_below_r) + 19'(p_above_r);
    interp_den_r   <= 21'({p_mid_r, 2'b0}) - 21'({side_sum_r, 1'b0});
    num_abs_r      <= interp_num_r[19] ? 19'(-interp_num_r) : 19'(interp_num_r);
    interp_clamp_r <= interp_den_r <= $signed(21'(num_abs_r));
    if (div_done) begin
      quo_r <= div_quo;
    end
  end

  cup_acq_div #(
      .DEN_W(19),
      .QUO_W(8)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start((state_r == ST_POST) && (post_count_r == POST_DIV_START) && !interp_clamp_r),
      .i_num  (num_abs_r),
      .i_den  (19'(interp_den_r)),
      .o_done (div_done),
      .o_quo  (div_quo)
  );

  always_comb begin
    if (interp_clamp_r) begin
      fraction = (num_abs_r == '0) ? '0 : (interp_num_r[19] ? -9'sd128 : 9'sd128);
    end else begin
      fraction = interp_num_r[19] ? -9'(quo_r) : 9'(quo_r);
    end
  end

  // POST: ANGLES
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic signed [ANGLE_W-1:0] angle_p_r;
  logic signed [ANGLE_W-1:0] angle_s_r;
  logic                      cordic_first;

  assign cordic_first = (state_r == ST_POST) && (post_count_r == '0);

  cup_acq_cordic u_cordic (
      .i_clk  (i_clk),
      .i_re   (cordic_first ? best_re : disc_re),
      .i_im   (cordic_first ? best_im : disc_im),
      .o_angle(cordic_angle)
  );

  always_ff @(posedge i_clk) begin
    if (post_count_r == POST_ANGLE_P) begin
      angle_p_r <= cordic_angle;
    end
    if (post_count_r == POST_ANGLE_S) begin
      angle_s_r <= cordic_angle;
    end
  end

  // POST: TIMING AND OFFSET
  // The timing is the path tap's lag plus its fraction. The offset is the
  // preamble slope less B and the timing, wrapped by the slope's period. The
  // slope's own turn does not matter, so the angle is taken as it is.
  logic signed [20:0] timing_q8_r;
  logic signed [31:0] path_q16_r;
  logic signed [31:0] slope_q16_r;
  logic signed [31:0] offset_raw_r;
  logic signed [31:0] offset_raw_d_r;
  logic signed [33:0] offset_three_r;
  logic signed [ 3:0] offset_turn_r;
  logic signed [31:0] offset_near_r;
  logic signed [31:0] offset_keep_r;
  logic signed [31:0] offset_down_r;
  logic signed [31:0] offset_up_r;
  logic               offset_above_r;
  logic               offset_below_r;
  logic signed [31:0] offset_r;
  logic        [63:0] timing_r;
  fcw_t               cfo_r;
  logic signed [25:0] angle_p3_r;

  always_ff @(posedge i_clk) begin
    timing_q8_r <= (21'(path_lag) <<< 8) + 21'(fraction);
    timing_r <= 64'(timing_q8_r) <<< 32;
    path_q16_r <= -(32'(timing_q8_r) <<< 8) - (32'({1'b0, backoff}) <<< 16);
    slope_q16_r <= -(32'(angle_s_r) <<< 2);
    offset_raw_r <= slope_q16_r + path_q16_r;
    offset_raw_d_r <= offset_raw_r;
    offset_three_r <= (34'(offset_raw_r) <<< 1) + 34'(offset_raw_r);
    offset_turn_r <= 4'((offset_three_r + 34'sd33554432) >>> 26);
    offset_near_r <= offset_raw_d_r - TURN_Q16[unsigned'(offset_turn_r)];
    // The wrap takes two stages, so that its compares select no adder
    offset_keep_r <= offset_near_r;
    offset_down_r <= offset_near_r - PERIOD_Q16;
    offset_up_r <= offset_near_r + PERIOD_Q16;
    offset_above_r <= offset_near_r > HALF_Q16;
    offset_below_r <= offset_near_r < -HALF_Q16;
    if (offset_above_r) begin
      offset_r <= offset_down_r;
    end else if (offset_below_r) begin
      offset_r <= offset_up_r;
    end else begin
      offset_r <= offset_keep_r;
    end
    angle_p3_r <= (26'(angle_p_r) <<< 1) + 26'(angle_p_r);
    cfo_r <= fcw_t'(angle_p3_r) <<< 13;
  end

  // RESULT AND STATUS
  // An attempt that timed out has no inverse block to take the frame from,
  // so it reports the frame of the last forward preamble block.
  logic [FRAME_W-1:0] preamble_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preamble_frame_r <= '0;
    end else if (i_bin.valid && i_bin.first && !i_bin.inverse && i_bin.tag.symbol == '0) begin
      preamble_frame_r <= i_bin.tag.frame;
    end
  end

  logic ok;
  logic busy;
  logic result_valid_r;
  logic result_ok_r;
  fcw_t result_cfo_r;
  delay_t result_timing_r;
  delay_t result_offset_r;
  logic [FRAME_W-1:0] result_frame_r;
  logic last_ok_r;
  logic signed [31:0] status_cfo_r;
  logic signed [31:0] status_timing_r;
  count_t fail_count_r;
  count_t success_count_r;

  assign ok = ac_pass_r && agree_r && peak_pass_r && cir_found && !timed_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r  <= 1'b0;
      last_ok_r       <= 1'b0;
      status_cfo_r    <= '0;
      status_timing_r <= '0;
      fail_count_r    <= '0;
      success_count_r <= '0;
    end else begin
      result_valid_r <= result_now;
      if (result_now) begin
        last_ok_r       <= ok;
        status_cfo_r    <= 32'(cfo_r >>> 8);
        status_timing_r <= 32'(signed'(timing_r) >>> 24);
        if (ok && success_count_r != '1) begin
          success_count_r <= success_count_r + 32'd1;
        end
        if (!ok && fail_count_r != '1) begin
          fail_count_r <= fail_count_r + 32'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_ok_r    <= 1'b0;
      result_frame_r <= '0;
    end else if (result_now) begin
      result_ok_r    <= ok;
      result_frame_r <= timed_out_r ? preamble_frame_r : frame;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_now) begin
      result_cfo_r    <= cfo_r;
      result_timing_r <= timing_r;
      result_offset_r <= delay_t'(offset_r) <<< 24;
    end
  end

  assign o_result = '{
          valid: result_valid_r,
          ok: result_ok_r,
          cfo: result_cfo_r,
          timing: result_timing_r,
          offset: result_offset_r,
          frame: result_frame_r
      };

  // Without a plateau the estimator takes no CFO out
  assign o_plateau_p = plateau_found ? '{i: best_re, q: best_im} : '0;

  assign busy = (state_r == ST_GATE) || (state_r == ST_FINV) || (state_r == ST_CIR) ||
                (state_r == ST_POST);

  assign o_status = '{
          busy: busy,
          last_ok: last_ok_r,
          cfo: status_cfo_r,
          timing: status_timing_r,
          fail_count: fail_count_r,
          success_count: success_count_r
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_result_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid_r |=> !result_valid_r)
  else $error("cup_acq: result held for more than a cycle");

  a_no_result_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !result_valid_r)
  else $error("cup_acq: result after an abort");

  a_division_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_now |-> !u_div.busy_r)
  else $error("cup_acq: interpolation still dividing at the result");

  a_frozen_prediction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_GATE && $past(
      state_r == ST_GATE
  ) |-> $stable(
      pred_r
  ))
  else $error("cup_acq: prediction moved inside the gate");

  // An attempt starts with its whole gate ahead of the plateau's last stage
  a_gate_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_GATE && $past(
      state_r == ST_ARMED
  ) && u_plateau.s6_valid_r |-> !u_plateau.s6_in_gate_r && !u_plateau.s6_past_r)
  else $error("cup_acq: attempt armed after its gate began");
`endif

endmodule
