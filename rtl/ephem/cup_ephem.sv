// Ephemeris predictor: segment banks, exact switching and per-slot Doppler and delay.
module cup_ephem
  import cup_pkg::*;
#(
    parameter int unsigned BLOCK = 256  // slots between evaluations, power of two
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  slot_t    i_slot,
    input  tstamp_t  i_load_epoch,     // T that the next epoch load gives to its PPS edge
    input  eph_seg_t i_seg,
    input  logic     i_arm,
    input  logic     i_cancel,
    input  logic     i_sw_apply,
    input  logic     i_sw_load,
    input  eph_seg_t i_sw_seg,
    output eslot_t   o_eslot,
    output logic     o_stale,          // o_eslot not yet on the time line of its T
    output logic     o_active_valid,
    output logic     o_pending_armed,
    output logic     o_ev_rejected,
    output logic     o_ev_activated,
    output logic     o_ev_expired
);

  localparam int unsigned HALF_W = 32;
  localparam int unsigned ID_W = 8;
  localparam int unsigned BLOCK_W = $clog2(BLOCK);
  localparam int unsigned RAMP_LATENCY = 3;
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam tstamp_t BLOCK_Q = tstamp_t'(BLOCK) << T_FRAC_W;
  localparam int unsigned TAU_W = 48;  // T - start below 2^32 samples
  localparam logic [31:0] FCW_ROUND = 32'h0000_8000;
  // The first slot of a loaded epoch carries the epoch plus eight increments
  localparam tstamp_t LOAD_STEP_Q = tstamp_t'(8) << T_FRAC_W;
  localparam int unsigned NEAR_LSB = T_FRAC_W - 2;  // within a quarter sample
  localparam int unsigned QUARTER_W = 4;  // slot step in quarter samples
  // The resampler's break limits, so that a step its window continues
  // across is never marked
  localparam logic [QUARTER_W-1:0] STEP_MIN = 4'd2;  // 0.5 samples
  localparam logic [QUARTER_W-1:0] STEP_MAX = 4'd5;  // below 1.5 samples

  function automatic logic [HALF_W:0] sub_low(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b);
    return {1'b0, a} - {1'b0, b};
  endfunction

  function automatic tstamp_t sub_high(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b,
                                       logic [HALF_W:0] low);
    return {a - b - {{(HALF_W - 1) {1'b0}}, low[HALF_W]}, low[HALF_W-1:0]};
  endfunction

  // Only the bits from a quarter sample up decide
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic near(tstamp_t difference);
    return (difference[T_W-1:NEAR_LSB] == '0) || (difference[T_W-1:NEAR_LSB] == '1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BANKS
  eph_seg_t               active_r;
  eph_seg_t               pending_r;
  logic                   active_valid_r;
  logic                   pending_armed_r;
  logic                   pending_fresh_r;  // pending written last cycle
  logic                   active_fresh_r;
  logic                   expired_r;
  logic     [   ID_W-1:0] active_id_r;
  logic     [   ID_W-1:0] pending_id_r;
  logic     [   ID_W-1:0] next_id_r;

  // STAGE A: low halves of the time differences
  slot_t                  slot_a_r;
  logic                   arm_a_r;
  logic                   cancel_a_r;
  eph_seg_t               seg_a_r;
  logic                   sw_apply_a_r;
  logic                   sw_load_a_r;
  eph_seg_t               sw_seg_a_r;
  logic     [   HALF_W:0] lead_low_r;  // start - T of an arm
  logic     [   HALF_W:0] due_low_r;  // T - pending start
  logic     [   HALF_W:0] age_low_r;  // T - active start
  logic     [   HALF_W:0] point_low_r;  // T - point of the block result
  logic     [   HALF_W:0] epoch_low_r;  // T - point of the epoch result
  logic     [   HALF_W:0] step_low_r;  // T - T of the slot before
  logic     [BLOCK_W-1:0] block_count_r;

  // STAGE B: decisions
  tstamp_t                lead;
  tstamp_t                due;
  tstamp_t                age;
  logic                   arm_ok;
  logic                   sw_take;
  logic                   activate;
  logic                   arm_take;
  logic                   arm_reject;
  logic                   now_expired;
  logic                   boundary;
  tstamp_t                point_diff;
  tstamp_t                epoch_diff;
  logic                   point_near;
  logic                   epoch_near;
  logic                   t_jump;

  assign lead = sub_high(seg_a_r.start[T_W-1:HALF_W], slot_a_r.t[T_W-1:HALF_W], lead_low_r);
  assign due = sub_high(slot_a_r.t[T_W-1:HALF_W], pending_r.start[T_W-1:HALF_W], due_low_r);
  assign age = sub_high(slot_a_r.t[T_W-1:HALF_W], active_r.start[T_W-1:HALF_W], age_low_r);

  // The low-half term is constant while MIN_LEAD is a multiple of 65536
  /* verilator lint_off UNSIGNED */
  assign arm_ok = ($signed(
      lead[T_W-1:HALF_W]
  ) > $signed(
      LEAD_Q[T_W-1:HALF_W]
  )) || ((lead[T_W-1:HALF_W] == LEAD_Q[T_W-1:HALF_W]) && (lead[HALF_W-1:0] >= LEAD_Q[HALF_W-1:0]));
  /* verilator lint_on UNSIGNED */

  assign sw_take = sw_apply_a_r && sw_load_a_r;
  assign activate = !sw_take && pending_armed_r && !pending_fresh_r && !due[T_W-1];
  // A switch load discards the pending bank, so an arm in its cycle is
  // refused. The bank takes a new segment only when empty or firing.
  assign arm_take = arm_a_r && !cancel_a_r && arm_ok && !sw_take && (!pending_armed_r || activate);
  assign arm_reject = arm_a_r && !cancel_a_r && !arm_take;
  assign now_expired = active_valid_r && !active_fresh_r && !sw_take && !activate &&
      !age[T_W-1] && (age[T_W-1:TAU_W] != '0);
  assign boundary = (block_count_r == '0);

  // TIME LINE STEP
  // Slots come in every cycle, so a T step outside [0.5, 1.5) samples is a load
  slot_t slot_d_r[RAMP_LATENCY];  // slot path beside the ramps
  logic [QUARTER_W-1:0] step_quarters;
  logic [RAMP_LATENCY-1:0] stale_d_r;  // mark per ramp stage, the first of the last slot
  // Bits below a quarter sample do not decide
  /* verilator lint_off UNUSEDSIGNAL */
  tstamp_t t_step;
  /* verilator lint_on UNUSEDSIGNAL */

  assign t_step = sub_high(slot_a_r.t[T_W-1:HALF_W], slot_d_r[0].t[T_W-1:HALF_W], step_low_r);
  assign step_quarters = t_step[NEAR_LSB+:QUARTER_W];
  assign t_jump = (t_step[T_W-1:NEAR_LSB+QUARTER_W] != '0) || (step_quarters < STEP_MIN) ||
      (step_quarters > STEP_MAX);

  // EVALUATION POINTS
  tstamp_t result_point_r;
  tstamp_t epoch_point_r;

  assign point_diff = sub_high(slot_a_r.t[T_W-1:HALF_W], result_point_r[T_W-1:HALF_W], point_low_r);
  assign epoch_diff = sub_high(slot_a_r.t[T_W-1:HALF_W], epoch_point_r[T_W-1:HALF_W], epoch_low_r);
  assign point_near = near(point_diff);
  assign epoch_near = near(epoch_diff);

  // EVALUATION REQUEST
  // At a boundary the segment that will be active one block later is
  // evaluated at T + BLOCK, and its result is loaded at the next boundary if
  // that segment is active then and T is still on the same time line. After
  // the banks or the load epoch have moved, the segment for the first slot of
  // the next epoch load is evaluated at epoch + 8, so that a load is followed
  // from that slot on. After a move of the load epoch that evaluation starts
  // as soon as the evaluator is free, also between boundaries. It overwrites
  // the evaluator's outputs, so the block result waiting for the next
  // boundary is given up, and a boundary that finds it running starts no
  // block evaluation.
  typedef enum logic [2:0] {
    PREP_IDLE   = 3'd0,
    PREP_T_LOW  = 3'd1,
    PREP_T_HIGH = 3'd2,
    PREP_D_LOW  = 3'd3,
    PREP_D_HIGH = 3'd4,
    PREP_WAIT   = 3'd5,
    PREP_SELECT = 3'd6
  } prep_e;

  prep_e                prep_r;
  tstamp_t              prep_t_r;
  logic    [  HALF_W:0] prep_t_low_r;
  tstamp_t              t_next_r;
  logic    [  HALF_W:0] pend_low_r;
  logic    [  HALF_W:0] act_low_r;
  logic    [  ID_W-1:0] prep_active_id_r;
  logic    [  ID_W-1:0] prep_pending_id_r;
  logic                 prep_pending_armed_r;
  logic                 prep_active_valid_r;
  tstamp_t              pend_diff;
  tstamp_t              act_diff;
  tstamp_t              pend_diff_r;
  tstamp_t              act_diff_r;
  logic                 use_pending;
  tstamp_t              use_diff;
  logic                 eval_start;
  logic    [ TAU_W-1:0] eval_tau;
  logic                 eval_done;
  coef_t                eval_dop;
  coef_t                eval_dop_slope;
  coef_t                eval_del;
  coef_t                eval_del_slope;
  logic    [  ID_W-1:0] eval_id_r;
  logic                 eval_flat_r;  // before the start: value at tau = 0, no slope
  logic                 result_valid_r;
  logic                 banks_same;
  logic                 prep_epoch_r;  // this block evaluates the epoch
  logic                 prep_moved_r;  // the load epoch moved during the preparation
  tstamp_t              epoch_in_r;
  logic                 epoch_moved_low_r;
  logic                 epoch_moved_high_r;
  logic                 epoch_moved;
  logic                 epoch_current_r;
  logic                 epoch_ready_r;
  logic                 epoch_last_r;  // the last evaluation started was the epoch's
  logic                 epoch_due;
  logic                 epoch_early;  // epoch evaluation between boundaries
  logic                 epoch_fresh_r;  // the load epoch moved since its last evaluation
  logic    [HALF_W-1:0] prep_base_high;
  logic    [  ID_W-1:0] epoch_active_id_r;
  logic    [  ID_W-1:0] epoch_pending_id_r;
  logic                 epoch_pending_armed_r;
  logic                 epoch_active_valid_r;
  logic                 epoch_banks_moved;
  logic    [  ID_W-1:0] epoch_id_r;
  logic                 epoch_flat_r;
  coef_t                epoch_dop_r;
  coef_t                epoch_dop_slope_r;
  coef_t                epoch_del_r;
  coef_t                epoch_del_slope_r;

  assign pend_diff = sub_high(t_next_r[T_W-1:HALF_W], pending_r.start[T_W-1:HALF_W], pend_low_r);
  assign act_diff = sub_high(t_next_r[T_W-1:HALF_W], active_r.start[T_W-1:HALF_W], act_low_r);
  assign use_pending = prep_pending_armed_r && !pend_diff_r[T_W-1];
  assign use_diff = use_pending ? pend_diff_r : act_diff_r;
  assign banks_same = (prep_active_id_r == active_id_r) && (prep_pending_id_r == pending_id_r) &&
      (prep_pending_armed_r == pending_armed_r) && (prep_active_valid_r == active_valid_r);
  assign eval_start = (prep_r == PREP_SELECT) && banks_same && (use_pending || prep_active_valid_r);
  assign epoch_moved = epoch_moved_low_r || epoch_moved_high_r;
  assign prep_base_high = prep_epoch_r ? epoch_in_r[T_W-1:HALF_W] : prep_t_r[T_W-1:HALF_W];
  assign epoch_banks_moved = (epoch_active_id_r != active_id_r) ||
      (epoch_pending_id_r != pending_id_r) || (epoch_pending_armed_r != pending_armed_r) ||
      (epoch_active_valid_r != active_valid_r);

  always_comb begin
    if (use_diff[T_W-1]) begin
      eval_tau = '0;
    end else if (use_diff[T_W-1:TAU_W] != '0) begin
      eval_tau = '1;
    end else begin
      eval_tau = use_diff[TAU_W-1:0];
    end
  end

  cup_ephem_eval u_eval (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (eval_start),
      .i_tau          (eval_tau),
      .i_doppler      (use_pending ? pending_r.doppler : active_r.doppler),
      .i_delay        (use_pending ? pending_r.delay : active_r.delay),
      .o_done         (eval_done),
      .o_doppler      (eval_dop),
      .o_doppler_slope(eval_dop_slope),
      .o_delay        (eval_del),
      .o_delay_slope  (eval_del_slope)
  );

  // RAMP CONTROL
  logic             ramp_load;
  logic             ramp_hold;
  coef_t            dop_load_value;
  coef_t            dop_load_slope;
  coef_t            del_load_value;
  coef_t            del_load_slope;
  logic  [ID_W-1:0] id_after;
  logic             result_use;
  logic             epoch_use;
  logic             result_lost;  // the block result missed its segment or time line
  logic             stale;

  assign id_after = sw_take ? next_id_r : (activate ? pending_id_r : active_id_r);
  assign result_use = boundary && result_valid_r && (eval_id_r == id_after) && point_near &&
      !now_expired && !expired_r;
  assign result_lost = boundary && result_valid_r && !((eval_id_r == id_after) && point_near);
  assign epoch_due = !epoch_current_r && !epoch_last_r && !result_lost && !stale_d_r[0];
  assign epoch_early = !boundary && (prep_r == PREP_IDLE) && epoch_fresh_r && !epoch_last_r &&
      !epoch_moved && !stale_d_r[0];
  // The epoch result is exact at its own point whatever the load register
  // holds by then, so it is taken also after the register has moved on. The
  // time base arms its follow-on load a few cycles after a load edge, before
  // that load's first slot arrives here.
  assign epoch_use = epoch_ready_r && (epoch_id_r == id_after) && epoch_near && !now_expired &&
      !expired_r;

  always_comb begin
    ramp_load      = 1'b0;
    ramp_hold      = 1'b0;
    dop_load_value = '0;
    dop_load_slope = '0;
    del_load_value = '0;
    del_load_slope = '0;
    if (sw_take) begin
      ramp_load      = 1'b1;
      dop_load_value = sw_seg_a_r.doppler[0];
      dop_load_slope = sw_seg_a_r.doppler[1];
      del_load_value = sw_seg_a_r.delay[0];
      del_load_slope = sw_seg_a_r.delay[1];
    end else if (epoch_use) begin
      ramp_load      = 1'b1;
      dop_load_value = epoch_dop_r;
      dop_load_slope = epoch_flat_r ? '0 : epoch_dop_slope_r;
      del_load_value = epoch_del_r;
      del_load_slope = epoch_flat_r ? '0 : epoch_del_slope_r;
    end else if (activate) begin
      ramp_load      = 1'b1;
      dop_load_value = pending_r.doppler[0];
      dop_load_slope = pending_r.doppler[1];
      del_load_value = pending_r.delay[0];
      del_load_slope = pending_r.delay[1];
    end else if (now_expired || expired_r) begin
      ramp_hold = 1'b1;
    end else if (result_use) begin
      ramp_load      = 1'b1;
      dop_load_value = eval_dop;
      dop_load_slope = eval_flat_r ? '0 : eval_dop_slope;
      del_load_value = eval_del;
      del_load_slope = eval_flat_r ? '0 : eval_del_slope;
    end
  end

  // TIME LINE MARK
  // A load whose first slot takes no epoch result leaves the ramps on the old
  // time line until a result for the new one is loaded, and its slots are
  // marked until then. Without an active segment, and after expiry, the
  // output does not follow T, so nothing is marked.
  always_comb begin
    if (sw_take || epoch_use || !(active_valid_r || activate) || ramp_hold) begin
      stale = 1'b0;
    end else if (t_jump) begin
      stale = 1'b1;
    end else if (activate || result_use) begin
      stale = 1'b0;
    end else begin
      stale = stale_d_r[0];
    end
  end

  // Bits 15:0 of the Doppler ramp are below the FCW and only round it
  /* verilator lint_off UNUSEDSIGNAL */
  coef_t doppler_ramp;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t delay_ramp;

  cup_ephem_ramp #(
      .ROUND(FCW_ROUND)
  ) u_doppler_ramp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (ramp_load),
      .i_value(dop_load_value),
      .i_slope(dop_load_slope),
      .i_hold (ramp_hold),
      .o_value(doppler_ramp)
  );

  cup_ephem_ramp #(
      .ROUND(32'd0)
  ) u_delay_ramp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (ramp_load),
      .i_value(del_load_value),
      .i_slope(del_load_slope),
      .i_hold (ramp_hold),
      .o_value(delay_ramp)
  );

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_a_r      <= '0;
      arm_a_r       <= 1'b0;
      cancel_a_r    <= 1'b0;
      seg_a_r       <= '0;
      sw_apply_a_r  <= 1'b0;
      sw_load_a_r   <= 1'b0;
      sw_seg_a_r    <= '0;
      lead_low_r    <= '0;
      due_low_r     <= '0;
      age_low_r     <= '0;
      point_low_r   <= '0;
      epoch_low_r   <= '0;
      step_low_r    <= '0;
      block_count_r <= '0;
      for (int i = 0; i < RAMP_LATENCY; i++) begin
        slot_d_r[i]  <= '0;
        stale_d_r[i] <= 1'b0;
      end
    end else begin
      slot_a_r      <= i_slot;
      arm_a_r       <= i_arm;
      cancel_a_r    <= i_cancel;
      seg_a_r       <= i_seg;
      sw_apply_a_r  <= i_sw_apply;
      sw_load_a_r   <= i_sw_load;
      sw_seg_a_r    <= i_sw_seg;
      lead_low_r    <= sub_low(i_seg.start[HALF_W-1:0], i_slot.t[HALF_W-1:0]);
      due_low_r     <= sub_low(i_slot.t[HALF_W-1:0], pending_r.start[HALF_W-1:0]);
      age_low_r     <= sub_low(i_slot.t[HALF_W-1:0], active_r.start[HALF_W-1:0]);
      point_low_r   <= sub_low(i_slot.t[HALF_W-1:0], result_point_r[HALF_W-1:0]);
      epoch_low_r   <= sub_low(i_slot.t[HALF_W-1:0], epoch_point_r[HALF_W-1:0]);
      step_low_r    <= sub_low(i_slot.t[HALF_W-1:0], slot_a_r.t[HALF_W-1:0]);
      block_count_r <= block_count_r + 1'b1;
      slot_d_r[0]   <= slot_a_r;
      stale_d_r[0]  <= stale;
      for (int i = 1; i < RAMP_LATENCY; i++) begin
        slot_d_r[i]  <= slot_d_r[i-1];
        stale_d_r[i] <= stale_d_r[i-1];
      end
    end
  end

  // banks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r        <= '0;
      pending_r       <= '0;
      active_valid_r  <= 1'b0;
      pending_armed_r <= 1'b0;
      pending_fresh_r <= 1'b0;
      active_fresh_r  <= 1'b0;
      expired_r       <= 1'b0;
      active_id_r     <= '0;
      pending_id_r    <= '0;
      next_id_r       <= 8'd1;
      o_ev_rejected   <= 1'b0;
      o_ev_activated  <= 1'b0;
      o_ev_expired    <= 1'b0;
    end else begin
      pending_fresh_r <= arm_take;
      active_fresh_r  <= sw_take || activate;
      o_ev_rejected   <= arm_reject;
      o_ev_activated  <= activate;
      o_ev_expired    <= now_expired && !expired_r;
      if (now_expired) expired_r <= 1'b1;

      if (sw_take) begin
        active_r        <= sw_seg_a_r;
        active_valid_r  <= 1'b1;
        active_id_r     <= next_id_r;
        pending_armed_r <= 1'b0;
        expired_r       <= 1'b0;
      end else if (activate) begin
        active_r        <= pending_r;
        active_valid_r  <= 1'b1;
        active_id_r     <= pending_id_r;
        pending_armed_r <= 1'b0;
        expired_r       <= 1'b0;
      end

      if (cancel_a_r) begin
        pending_armed_r <= 1'b0;
      end else if (arm_take) begin
        pending_r       <= seg_a_r;
        pending_armed_r <= 1'b1;
        pending_id_r    <= next_id_r;
      end

      if (sw_take || arm_take) next_id_r <= next_id_r + 1'b1;
    end
  end

  // evaluation request and result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_r               <= PREP_IDLE;
      prep_t_r             <= '0;
      prep_t_low_r         <= '0;
      t_next_r             <= '0;
      pend_low_r           <= '0;
      act_low_r            <= '0;
      pend_diff_r          <= '0;
      act_diff_r           <= '0;
      prep_active_id_r     <= '0;
      prep_pending_id_r    <= '0;
      prep_pending_armed_r <= 1'b0;
      prep_active_valid_r  <= 1'b0;
      prep_epoch_r         <= 1'b0;
      prep_moved_r         <= 1'b0;
      eval_id_r            <= '0;
      eval_flat_r          <= 1'b0;
      result_valid_r       <= 1'b0;
      result_point_r       <= '0;
    end else begin
      if (boundary || epoch_early) result_valid_r <= 1'b0;
      if (eval_done && !prep_epoch_r) result_valid_r <= 1'b1;
      if (epoch_moved) prep_moved_r <= 1'b1;
      case (prep_r)
        PREP_IDLE: begin
          if (boundary) begin
            prep_r       <= PREP_T_LOW;
            prep_t_r     <= slot_a_r.t;
            prep_epoch_r <= epoch_due;
            prep_moved_r <= epoch_moved;
          end else if (epoch_early) begin
            prep_r       <= PREP_T_LOW;
            prep_epoch_r <= 1'b1;
            prep_moved_r <= 1'b0;
          end
        end
        PREP_T_LOW: begin
          prep_r <= PREP_T_HIGH;
          if (prep_epoch_r) begin
            prep_t_low_r <= {1'b0, epoch_in_r[HALF_W-1:0]} + {1'b0, LOAD_STEP_Q[HALF_W-1:0]};
          end else begin
            prep_t_low_r <= {1'b0, prep_t_r[HALF_W-1:0]} + {1'b0, BLOCK_Q[HALF_W-1:0]};
          end
        end
        // Both steps are below 2^16 samples, so their high halves are zero
        PREP_T_HIGH: begin
          prep_r <= PREP_D_LOW;
          t_next_r <= {
            prep_base_high + BLOCK_Q[T_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, prep_t_low_r[HALF_W]},
            prep_t_low_r[HALF_W-1:0]
          };
        end
        PREP_D_LOW: begin
          prep_r               <= PREP_D_HIGH;
          pend_low_r           <= sub_low(t_next_r[HALF_W-1:0], pending_r.start[HALF_W-1:0]);
          act_low_r            <= sub_low(t_next_r[HALF_W-1:0], active_r.start[HALF_W-1:0]);
          prep_active_id_r     <= active_id_r;
          prep_pending_id_r    <= pending_id_r;
          prep_pending_armed_r <= pending_armed_r;
          prep_active_valid_r  <= active_valid_r;
        end
        PREP_D_HIGH: begin
          prep_r      <= PREP_SELECT;
          pend_diff_r <= pend_diff;
          act_diff_r  <= act_diff;
        end
        PREP_SELECT: begin
          prep_r <= eval_start ? PREP_WAIT : PREP_IDLE;
          if (!prep_epoch_r) begin
            eval_id_r   <= use_pending ? prep_pending_id_r : prep_active_id_r;
            eval_flat_r <= use_diff[T_W-1];
            if (eval_start) result_point_r <= t_next_r;
          end
        end
        default: begin
          if (eval_done) prep_r <= PREP_IDLE;
        end
      endcase
    end
  end

  // epoch result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_in_r            <= '0;
      epoch_moved_low_r     <= 1'b0;
      epoch_moved_high_r    <= 1'b0;
      epoch_current_r       <= 1'b0;
      epoch_ready_r         <= 1'b0;
      epoch_last_r          <= 1'b0;
      epoch_fresh_r         <= 1'b0;
      epoch_active_id_r     <= '0;
      epoch_pending_id_r    <= '0;
      epoch_pending_armed_r <= 1'b0;
      epoch_active_valid_r  <= 1'b0;
      epoch_id_r            <= '0;
      epoch_flat_r          <= 1'b0;
      epoch_point_r         <= '0;
      epoch_dop_r           <= '0;
      epoch_dop_slope_r     <= '0;
      epoch_del_r           <= '0;
      epoch_del_slope_r     <= '0;
    end else begin
      epoch_in_r         <= i_load_epoch;
      epoch_moved_low_r  <= i_load_epoch[HALF_W-1:0] != epoch_in_r[HALF_W-1:0];
      epoch_moved_high_r <= i_load_epoch[T_W-1:HALF_W] != epoch_in_r[T_W-1:HALF_W];
      if (boundary && (prep_r == PREP_IDLE)) epoch_last_r <= epoch_due;
      if (epoch_early) epoch_last_r <= 1'b1;
      if (epoch_moved) begin
        epoch_fresh_r <= 1'b1;
      end else if (epoch_early || (boundary && (prep_r == PREP_IDLE) && epoch_due)) begin
        epoch_fresh_r <= 1'b0;
      end

      if ((prep_r == PREP_SELECT) && prep_epoch_r) begin
        epoch_current_r       <= banks_same && !prep_moved_r && !epoch_moved;
        epoch_ready_r         <= 1'b0;
        epoch_active_id_r     <= prep_active_id_r;
        epoch_pending_id_r    <= prep_pending_id_r;
        epoch_pending_armed_r <= prep_pending_armed_r;
        epoch_active_valid_r  <= prep_active_valid_r;
        epoch_id_r            <= use_pending ? prep_pending_id_r : prep_active_id_r;
        epoch_flat_r          <= use_diff[T_W-1];
        epoch_point_r         <= t_next_r;
      end else if (epoch_moved || epoch_banks_moved) begin
        epoch_current_r <= 1'b0;
      end

      if (eval_done && prep_epoch_r) begin
        epoch_ready_r     <= 1'b1;
        epoch_dop_r       <= eval_dop;
        epoch_dop_slope_r <= eval_dop_slope;
        epoch_del_r       <= eval_del;
        epoch_del_slope_r <= eval_del_slope;
      end
    end
  end

  // OUTPUT
  always_comb begin
    o_eslot       = '0;
    o_eslot.slot  = slot_d_r[RAMP_LATENCY-1];
    o_eslot.fcw   = doppler_ramp[63:16];
    o_eslot.delay = delay_ramp;
  end

  assign o_stale         = stale_d_r[RAMP_LATENCY-1];
  assign o_active_valid  = active_valid_r;
  assign o_pending_armed = pending_armed_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The evaluation of one block finishes before the next boundary
  a_eval_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      boundary |-> (prep_r == PREP_IDLE) || prep_epoch_r);

  // The quarter-sample window holds one slot of a time line. A load that sets
  // T back by about a sample puts the slot before it in the window too, and
  // the load slot takes the result again.
  a_epoch_used_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_use |=> !epoch_use || t_jump);

  a_one_bank_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sw_take && activate));

  a_no_output_before_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_valid_r && !$past(
      active_valid_r, RAMP_LATENCY + 1
  ) |-> (o_eslot.fcw == '0) && (o_eslot.delay == '0));
`endif

endmodule
