// Frequency and timing tracking loops with gears and lock detection.
module cup_loops
  import cup_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Of the tag only the frame is used, of the timings only the wrapped one,
    // and the result's frame not at all
    /* verilator lint_off UNUSEDSIGNAL */
    input  disc_t        i_disc,
    input  mode_e        i_mode,
    input  acq_result_t  i_acq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_sw_reset,
    input  logic         i_commit,       // first sample of a newer frame
    input  loop_cfg_t    i_cfg,
    input  prof_result_t i_prof,
    output loop_corr_t   o_corr,
    output logic         o_acq_applied,
    output logic         o_lol,
    output loop_status_t o_status,
    output tl_state_t    o_tl
);

  localparam int unsigned STATE_W = 64;
  localparam int unsigned FCW_FRAC_W = STATE_W - PHASE_W;  // below the FCW LSB
  localparam int unsigned SPEED_FRAC_W = 8;  // below the delay LSB
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned ERROR_W = 18;

  // The shift bases fix the normalized gains, chosen so that the register
  // defaults give the same loop shape at every gear.
  localparam logic [SHIFT_W-1:0] FL_PROP_BASE = 6'd37;
  localparam logic [SHIFT_W-1:0] FL_INT_BASE = 6'd36;
  localparam logic [SHIFT_W-1:0] FL_RATE_BASE = 6'd34;
  localparam logic [SHIFT_W-1:0] TL_PROP_BASE = 6'd32;
  localparam logic [SHIFT_W-1:0] TL_INT_BASE = 6'd39;

  typedef logic signed [STATE_W-1:0] state_t;

  function automatic state_t scale(logic signed [ERROR_W-1:0] value, logic [SHIFT_W-1:0] shift);
    return state_t'(value) <<< shift;
  endfunction

  // REQUESTS
  logic        track;
  logic        data_disc;
  logic        freq_run;
  logic        timing_run;
  logic        update_accept;
  logic        acq_accept;
  logic        hold_enter;
  logic        step_accept;
  logic        steer_start;  // acquisition, or the preamble after the first step
  logic        aligned_r;  // b known, so the timing loop steers
  mode_e       mode_r;
  logic  [1:0] freq_gear;
  logic  [1:0] timing_gear;

  assign track = (i_mode == MODE_TRACK);
  assign data_disc = i_disc.valid && !i_disc.preamble;
  assign freq_run = !i_cfg.freq_hold;
  assign timing_run = !i_cfg.timing_hold;
  assign update_accept = data_disc && track && (freq_run || timing_run) && !i_sw_reset;
  assign acq_accept = i_acq.valid && i_acq.ok && !i_sw_reset;
  assign hold_enter = (i_mode == MODE_HOLDOVER) && (mode_r != MODE_HOLDOVER) && !i_sw_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_DISABLED;
    end else begin
      mode_r <= i_mode;
    end
  end

  // PENDING JOBS
  logic               update_pend_r;
  logic signed [15:0] update_cpe_r;
  logic               update_freq_r;
  logic               update_timing_en_r;  // the record steers the timing loop
  logic               update_take_r;  // the record counts towards b
  fl_gear_t           update_fl_gear_r;
  tl_gear_t           update_tl_gear_r;
  logic               acq_pend_r;
  fcw_t               acq_cfo_r;
  delay_t             acq_delay_r;
  logic               hold_pend_r;
  logic               step_pend_r;  // first step waits for a frame commit
  logic               step_go_r;  // parts of the first step left to run
  logic               step_armed_r;  // first step made, steering from the next preamble
  logic signed [31:0] step_left_r;  // Q16.16 samples
  logic signed [31:0] step_part_r;  // Q16.16 samples, at most one
  logic               busy_r;
  logic               snr_valid;
  logic               lol_pass;
  logic               update_checked_r;
  logic               update_pass;
  logic               update_drop;
  logic               start_update;
  logic               start_acq;
  logic               start_hold;
  logic               start_step;
  logic               job_step_r;
  logic               commit;
  logic               offset_load;
  logic signed [31:0] path_error;

  // A record waits for its pilot SNR test. One below the loss-of-lock
  // threshold is noise and is dropped, so a fade or a blockage leaves the
  // corrections as they were while the loss of lock is being counted.
  assign update_pass  = update_pend_r && snr_valid && lol_pass;
  assign update_drop  = update_pend_r && snr_valid && !lol_pass;
  assign start_update = !busy_r && update_pend_r && update_checked_r;
  assign start_hold   = !busy_r && !update_pend_r && hold_pend_r;
  assign start_acq    = !busy_r && !update_pend_r && !hold_pend_r && acq_pend_r;
  assign start_step   = !busy_r && !update_pend_r && !hold_pend_r && !acq_pend_r && step_go_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sw_reset) begin
      update_pend_r    <= 1'b0;
      update_checked_r <= 1'b0;
      acq_pend_r       <= 1'b0;
      hold_pend_r      <= 1'b0;
      busy_r           <= 1'b0;
    end else begin
      if (update_accept) begin
        update_pend_r <= 1'b1;
      end else if (start_update || update_drop) begin
        update_pend_r <= 1'b0;
      end
      if (start_update) begin
        update_checked_r <= 1'b0;
      end else if (update_pass) begin
        update_checked_r <= 1'b1;
      end
      if (acq_accept) begin
        acq_pend_r <= 1'b1;
      end else if (start_acq) begin
        acq_pend_r <= 1'b0;
      end
      if (hold_enter) begin
        hold_pend_r <= 1'b1;
      end else if (start_hold) begin
        hold_pend_r <= 1'b0;
      end
      if (start_update || start_acq || start_hold || start_step) begin
        busy_r <= 1'b1;
      end else if (commit) begin
        busy_r <= 1'b0;
      end
    end
  end

  // FIRST STEP
  // Without acquisition the timing loop waits for the first profile result.
  // Its step lands after the next frame commit, ahead of the preamble's
  // window, in parts of at most one sample, because the resampler re-anchors
  // on a lag beyond two samples. Steering starts with the next preamble
  // record, since the last records of the frame before arrive after the step.
  localparam logic signed [31:0] STEP_ONE = 32'sd65536;

  assign step_accept = i_commit && step_pend_r && track && !acq_accept && !i_sw_reset;
  assign steer_start = acq_accept || (step_armed_r && i_disc.valid && i_disc.preamble);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sw_reset) begin
      aligned_r    <= 1'b0;
      step_armed_r <= 1'b0;
      step_pend_r  <= 1'b0;
      step_go_r    <= 1'b0;
      step_left_r  <= '0;
      step_part_r  <= '0;
    end else begin
      if (steer_start) begin
        aligned_r    <= 1'b1;
        step_armed_r <= 1'b0;
      end else if (step_accept) begin
        step_armed_r <= 1'b1;
      end

      if (acq_accept) begin
        step_pend_r <= 1'b0;
      end else if (offset_load && !aligned_r && !step_pend_r && !step_go_r && timing_run) begin
        step_pend_r <= 1'b1;
        step_left_r <= path_error;
      end else if (i_commit) begin
        step_pend_r <= 1'b0;
      end

      if (acq_accept || (start_step && (step_left_r == step_part_r))) begin
        step_go_r <= 1'b0;
      end else if (step_accept) begin
        step_go_r <= 1'b1;
      end

      // the part follows the rest a cycle later, and jobs start eight apart
      if (start_step) begin
        step_left_r <= step_left_r - step_part_r;
      end
      if (step_left_r > STEP_ONE) begin
        step_part_r <= STEP_ONE;
      end else if (step_left_r < -STEP_ONE) begin
        step_part_r <= -STEP_ONE;
      end else begin
        step_part_r <= step_left_r;
      end
    end
  end

  // Reset the record fields, because the lock compares read them on every
  // SNR result, also with both loops held before any record was taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_cpe_r       <= '0;
      update_freq_r      <= 1'b0;
      update_timing_en_r <= 1'b0;
      update_take_r      <= 1'b0;
      update_fl_gear_r   <= '0;
      update_tl_gear_r   <= '0;
      acq_cfo_r          <= '0;
      acq_delay_r        <= '0;
    end else begin
      if (update_accept) begin
        update_cpe_r       <= i_disc.cpe;
        update_freq_r      <= freq_run;
        update_timing_en_r <= timing_run && aligned_r;
        update_take_r      <= timing_run;
        update_fl_gear_r   <= i_cfg.fl_gear[freq_gear];
        update_tl_gear_r   <= i_cfg.tl_gear[timing_gear];
      end
      if (acq_accept) begin
        acq_cfo_r   <= i_acq.cfo;
        acq_delay_r <= i_acq.timing;
      end
    end
  end

  // TIMING ERROR AND OFFSET
  logic signed [ERROR_W-1:0] timing_error;
  logic        [       15:0] timing_error_mag;
  logic signed [       31:0] timing_offset;
  logic        [       15:0] cpe_mag_r;

  cup_loops_offset #(
      .ERROR_W(ERROR_W)
  ) u_offset (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_sw_reset),
      .i_accept    (update_accept),
      .i_timing    (i_disc.timing_wrapped),
      .i_frame     (i_disc.tag.frame),
      .i_take      (update_pass && update_take_r),
      .i_acq_load  (acq_accept),
      .i_acq_offset(i_acq.offset[DELAY_FRAC_W+15:DELAY_FRAC_W-16]),
      .i_prof      (i_prof),
      .o_error     (timing_error),
      .o_error_mag (timing_error_mag),
      .o_offset    (timing_offset),
      .o_load      (offset_load),
      .o_path_error(path_error)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpe_mag_r <= '0;
    end else begin
      cpe_mag_r <= update_cpe_r[15] ? -update_cpe_r : update_cpe_r;
    end
  end

  // GEARS
  logic track_clear;
  logic timing_near;

  assign track_clear = i_sw_reset || !track;
  assign timing_near = (timing_error_mag <= i_cfg.tl_lock_threshold);

  cup_loops_gear u_freq_gear (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (track_clear),
      .i_step  (update_pass && update_freq_r),
      .i_length(i_cfg.gear_len),
      .o_gear  (freq_gear)
  );

  // A timing update counts towards the schedule only with its error inside
  // the lock threshold. The schedule therefore waits for a pull-in, and a
  // narrower gear never takes over an integrator that still carries one.
  cup_loops_gear u_timing_gear (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (track_clear),
      .i_step  (update_pass && update_timing_en_r && timing_near),
      .i_length(i_cfg.gear_len),
      .o_gear  (timing_gear)
  );

  // LOOP STATES
  state_t       rate_r;  // 2^-64 cycles per sample, per symbol
  state_t       freq_r;  // 2^-64 cycles per sample, integral path only
  state_t       fcw_r;  // 2^-64 cycles per sample, loop output
  state_t       speed_r;  // 2^-48 samples per symbol
  delay_t       delay_r;

  // JOB TERMS
  logic         job_acq_r;
  logic         job_hold_r;
  logic         job_freq_r;
  logic         job_timing_r;
  logic   [6:0] stage_r;  // cycles since the terms were registered
  state_t       freq_prop_r;
  state_t       freq_int_r;
  state_t       freq_rate_r;
  state_t       timing_prop_r;
  state_t       timing_int_r;

  assign commit = stage_r[6];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sw_reset) begin
      stage_r      <= '0;
      job_acq_r    <= 1'b0;
      job_hold_r   <= 1'b0;
      job_freq_r   <= 1'b0;
      job_timing_r <= 1'b0;
      job_step_r   <= 1'b0;
    end else begin
      stage_r <= {stage_r[5:0], start_update || start_acq || start_hold || start_step};
      if (start_update || start_acq || start_hold || start_step) begin
        job_acq_r    <= start_acq;
        job_hold_r   <= start_hold;
        job_freq_r   <= start_acq || start_hold || (start_update && update_freq_r);
        job_timing_r <= start_acq || start_step || (start_update && update_timing_en_r);
        job_step_r   <= start_step;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_acq) begin
      freq_prop_r   <= '0;
      freq_int_r    <= {acq_cfo_r, FCW_FRAC_W'(0)};
      freq_rate_r   <= '0;
      timing_prop_r <= acq_delay_r;
      timing_int_r  <= '0;
    end else if (start_step) begin
      freq_prop_r   <= '0;
      freq_int_r    <= '0;
      freq_rate_r   <= '0;
      timing_prop_r <= delay_t'(step_part_r) <<< (DELAY_FRAC_W - 16);
      timing_int_r  <= '0;
    end else if (start_hold) begin
      freq_prop_r   <= '0;
      freq_int_r    <= '0;
      freq_rate_r   <= '0;
      timing_prop_r <= '0;
      timing_int_r  <= '0;
    end else if (start_update) begin
      freq_prop_r   <= scale(ERROR_W'(update_cpe_r), FL_PROP_BASE - SHIFT_W'(update_fl_gear_r.k1));
      freq_int_r    <= scale(ERROR_W'(update_cpe_r), FL_INT_BASE - SHIFT_W'(update_fl_gear_r.k2));
      freq_rate_r   <= scale(ERROR_W'(update_cpe_r), FL_RATE_BASE - SHIFT_W'(update_fl_gear_r.k3));
      timing_prop_r <= scale(timing_error, TL_PROP_BASE - SHIFT_W'(update_tl_gear_r.k1));
      timing_int_r  <= scale(timing_error, TL_INT_BASE - SHIFT_W'(update_tl_gear_r.k2));
    end
  end

  // FIRST ADDS
  // An acquisition result adds to the output word, which folds the last
  // proportional term into the integral path. The holdover job adds nothing
  // to the frequency integrator, so its output drops that term.
  // The adders' own valid pipes are left open because the job stages time them.
  logic [6:0] add_valid_unused;
  state_t rate_sum;
  state_t freq_sum;
  state_t speed_sum;
  state_t delay_sum;

  cup_add #(
      .WIDTH(STATE_W),
      .LOW_W(32)
  ) u_add_rate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_a    (rate_r),
      .i_b    (freq_rate_r),
      .o_valid(add_valid_unused[0]),
      .o_sum  (rate_sum)
  );

  cup_add #(
      .WIDTH(STATE_W),
      .LOW_W(32)
  ) u_add_freq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_a    (job_acq_r ? fcw_r : freq_r),
      .i_b    (freq_int_r),
      .o_valid(add_valid_unused[1]),
      .o_sum  (freq_sum)
  );

  cup_add #(
      .WIDTH(STATE_W),
      .LOW_W(32)
  ) u_add_speed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_a    (speed_r),
      .i_b    (timing_int_r),
      .o_valid(add_valid_unused[2]),
      .o_sum  (speed_sum)
  );

  cup_add #(
      .WIDTH(STATE_W),
      .LOW_W(32)
  ) u_add_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_a    (delay_r),
      .i_b    (timing_prop_r),
      .o_valid(add_valid_unused[3]),
      .o_sum  (delay_sum)
  );

  // SECOND ADDS
  state_t freq_total;
  state_t speed_step;
  state_t delay_total;

  cup_add #(
      .WIDTH(STATE_W),
      .LOW_W(32)
  ) u_add_freq_rate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_a    (freq_sum),
      .i_b    ((job_acq_r || job_hold_r) ? '0 : rate_sum),
      .o_valid(add_valid_unused[4]),
      .o_sum  (freq_total)
  );

  assign speed_step = speed_sum >>> SPEED_FRAC_W;

  cup_add #(
      .WIDTH(STATE_W),
      .LOW_W(32)
  ) u_add_delay_speed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_a    (delay_sum),
      .i_b    ((job_acq_r || job_step_r) ? '0 : speed_step),
      .o_valid(add_valid_unused[5]),
      .o_sum  (delay_total)
  );

  // OUTPUT ADD
  state_t fcw_total;

  cup_add #(
      .WIDTH(STATE_W),
      .LOW_W(32)
  ) u_add_fcw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_a    (freq_total),
      .i_b    (freq_prop_r),
      .o_valid(add_valid_unused[6]),
      .o_sum  (fcw_total)
  );

  // COMMIT
  // A switch reset clears the states without an update pulse. The derotator
  // and the resampler clear their copies on the switch's own sample, and a
  // pulse here would clear them early, on samples of the old link.
  logic   update_r;
  logic   acq_applied_r;
  logic   tl_update_r;
  delay_t tl_rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r      <= 1'b0;
      acq_applied_r <= 1'b0;
      tl_update_r   <= 1'b0;
    end else begin
      update_r      <= commit && !i_sw_reset;
      acq_applied_r <= commit && job_acq_r && !i_sw_reset;
      tl_update_r   <= commit && job_timing_r && !job_acq_r && !job_step_r && !i_sw_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sw_reset) begin
      tl_rate_r <= '0;
    end else if (commit && job_timing_r && !job_acq_r && !job_step_r) begin
      tl_rate_r <= speed_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sw_reset) begin
      rate_r  <= '0;
      freq_r  <= '0;
      fcw_r   <= '0;
      speed_r <= '0;
      delay_r <= '0;
    end else begin
      if (commit && job_freq_r) begin
        rate_r <= rate_sum;
        freq_r <= freq_total;
        fcw_r  <= fcw_total;
      end
      if (commit && job_timing_r) begin
        speed_r <= speed_sum;
        delay_r <= delay_total;
      end
    end
  end

  assign o_corr.update = update_r;
  assign o_corr.fcw    = fcw_r[STATE_W-1:FCW_FRAC_W];
  assign o_corr.delay  = delay_r;
  assign o_acq_applied = acq_applied_r;
  assign o_tl.update   = tl_update_r;
  assign o_tl.rate     = tl_rate_r;

  // LOCK DETECTION
  logic   lock_pass;
  logic   snr_lol;
  logic   freq_locked;
  logic   freq_lol;
  logic   timing_locked;
  logic   timing_lol;
  logic   detect_clear;
  logic   outside;
  logic   lol_any;
  // The pilot-SNR detector only qualifies records and reports loss of lock
  /* verilator lint_off UNUSEDSIGNAL */
  logic   snr_locked;
  /* verilator lint_on UNUSEDSIGNAL */
  count_t lost_count_r;

  cup_loops_snr u_snr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_sw_reset),
      .i_valid         (data_disc && track && !i_sw_reset),
      .i_power         (i_disc.pilot_power),
      .i_nvar          (i_disc.nvar),
      .i_lock_threshold(i_cfg.lock_threshold),
      .i_lol_threshold (i_cfg.lol_threshold),
      .o_valid         (snr_valid),
      .o_lock_pass     (lock_pass),
      .o_lol_pass      (lol_pass)
  );

  // Any loss of lock clears all three detectors, so one event counts once.
  assign detect_clear = track_clear || lol_any;
  assign outside      = i_prof.valid && i_prof.outside && track && !i_sw_reset;

  cup_loops_lock u_snr_lock (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (detect_clear),
      .i_valid     (snr_valid),
      .i_lock_pass (lock_pass),
      .i_lol_pass  (lol_pass),
      .i_lose      (1'b0),
      .i_lock_count(i_cfg.lock_count),
      .i_lol_count (i_cfg.lol_count),
      .o_locked    (snr_locked),
      .o_lol       (snr_lol)
  );

  cup_loops_lock u_freq_lock (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (detect_clear),
      .i_valid     (update_pass && update_freq_r),
      .i_lock_pass (cpe_mag_r <= i_cfg.fl_lock_threshold),
      .i_lol_pass  (cpe_mag_r <= i_cfg.fl_lol_threshold),
      .i_lose      (1'b0),
      .i_lock_count(i_cfg.fl_lock_count),
      .i_lol_count (i_cfg.fl_lol_count),
      .o_locked    (freq_locked),
      .o_lol       (freq_lol)
  );

  cup_loops_lock u_timing_lock (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (detect_clear),
      .i_valid     (update_pass && update_timing_en_r),
      .i_lock_pass (timing_near),
      .i_lol_pass  (timing_error_mag <= i_cfg.tl_lol_threshold),
      .i_lose      (outside),
      .i_lock_count(i_cfg.tl_lock_count),
      .i_lol_count (i_cfg.tl_lol_count),
      .o_locked    (timing_locked),
      .o_lol       (timing_lol)
  );

  assign lol_any = snr_lol || freq_lol || timing_lol;
  assign o_lol   = lol_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_count_r <= '0;
    end else if (lol_any && (lost_count_r != '1)) begin
      lost_count_r <= lost_count_r + 1'b1;
    end
  end

  // STATUS
  assign o_status.freq_locked     = freq_locked && freq_run;
  assign o_status.timing_locked   = timing_locked && timing_run;
  assign o_status.freq_gear       = freq_gear;
  assign o_status.timing_gear     = timing_gear;
  assign o_status.freq_corr       = o_corr.fcw;
  assign o_status.delay_corr      = o_corr.delay;
  assign o_status.timing_offset   = delay_t'(timing_offset) <<< 24;
  assign o_status.lock_lost_count = lost_count_r;

`ifndef SYNTHESIS
  // Jobs accepted and not yet presented, for the source check
  logic [2:0] open_jobs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sw_reset) begin
      open_jobs_r <= '0;
    end else begin
      open_jobs_r <= open_jobs_r + 3'(update_accept) + 3'(acq_accept) + 3'(hold_enter) +
          3'(start_step) - 3'(commit) - 3'(update_drop);
    end
  end

  a_update_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_corr.update && !$past(
      i_sw_reset
  ) |-> $past(
      open_jobs_r
  ) != 3'd0)
  else $error("correction update without a discriminator, acquisition or reset");

  a_update_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update_accept |-> (i_mode == MODE_TRACK) && i_disc.valid && !i_disc.preamble)
  else $error("loop update accepted outside TRACK");

  a_corr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_sw_reset
  ) && !o_corr.update |-> $stable(
      o_corr.fcw
  ) && $stable(
      o_corr.delay
  ))
  else $error("correction changed without an update pulse");

  a_reset_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sw_reset |=> !o_corr.update && (o_corr.fcw == '0) && (o_corr.delay == '0) && !o_acq_applied)
  else $error("switch reset did not clear the corrections quietly");

  a_acq_with_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_applied |-> o_corr.update)
  else $error("acquisition applied without an update pulse");

  a_update_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_accept |-> !update_pend_r)
  else $error("discriminator arrived while the previous one was still pending");

  a_hold_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_enter |-> !hold_pend_r)
  else $error("holdover entered again before its job ran");

  a_tl_with_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tl.update |-> o_corr.update)
  else $error("timing-loop state pulse without a correction update");

  a_acq_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acq_accept |-> !acq_pend_r)
  else $error("acquisition result arrived while the previous one was still pending");

  a_step_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_step |-> (step_part_r <= STEP_ONE) && (step_part_r >= -STEP_ONE))
  else $error("first step part above one sample");

  a_step_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_pend_r || step_armed_r) |-> !aligned_r)
  else $error("first step pending while the timing loop already steers");

  a_steer_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit && job_timing_r && !job_acq_r && !job_step_r |-> aligned_r)
  else $error("timing loop steered before b was known");

  a_lol_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lol |-> track)
  else $error("loss of lock outside TRACK");
`endif

endmodule
