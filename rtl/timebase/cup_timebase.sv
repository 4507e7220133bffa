// Sample-time counter disciplined to the PPS input by a PI loop.
module cup_timebase
  import cup_pkg::*;
  import cup_timebase_pkg::*;
#(
    parameter int unsigned PPS_PERIOD = 400_000_000,  // cycles per nominal second
    parameter int unsigned ACQ_WINDOW = 50_000,       // cycles, frequency capture range
    parameter int unsigned KP_SHIFT   = 24,
    parameter int unsigned KI_SHIFT   = 30,
    parameter int unsigned FREQ_SHIFT = 20,
    parameter int unsigned FAST_EDGES = 48            // edges in the fast gear after acquisition
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_pps,
    input  tstamp_t            i_epoch,
    input  logic               i_epoch_load,
    input  logic        [15:0] i_kp,
    input  logic        [15:0] i_ki,
    input  logic        [15:0] i_pps_window,
    input  logic        [ 3:0] i_good_edges,
    output tstamp_t            o_t,
    output tb_status_t         o_status,
    output logic               o_ev_pps_missing,
    output logic               o_ev_pps_outlier,
    output logic signed [31:0] o_ev_outlier_error,  // zero for an edge dropped unevaluated
    output logic               o_ev_epoch_loaded,
    output logic               o_load_ahead,        // T takes o_load_t in the cycle after this
    output tstamp_t            o_load_t,
    output tstamp_t            o_load_epoch         // epoch of the pending or last load
);

  localparam int unsigned HALF_W = 32;
  localparam int unsigned INT_W = 48;  // integrator, 2^-56 units
  localparam int unsigned INT_LO_W = 24;
  localparam int unsigned RATE_W = 32;  // rate offset, 2^-40 units
  localparam int unsigned LOAD_DELAY = 3;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam tstamp_t PERIOD_Q = tstamp_t'(PPS_PERIOD) << T_FRAC_W;
  localparam longint unsigned FREQ_GAIN_FULL =
      ((64'd1 << (24 + FREQ_SHIFT)) + 64'(PPS_PERIOD / 2)) / 64'(PPS_PERIOD);
  localparam logic [15:0] FREQ_GAIN = 16'(FREQ_GAIN_FULL);
  localparam logic [15:0] ACQ_WINDOW_W = 16'(ACQ_WINDOW);

  // Scale a product to the integrator's 2^-56 units or to 2^-40 units
  localparam int I_SHIFT = int'(KI_SHIFT) - 16;
  localparam int F_SHIFT = int'(FREQ_SHIFT) - 16;
  localparam int P_SHIFT = int'(KP_SHIFT);
  localparam int GEAR_P = 2;  // fast gear: Kp * 4 and Ki * 16
  localparam int GEAR_I = 4;
  localparam int unsigned GEAR_W = $clog2(FAST_EDGES + 2);

  function automatic logic signed [INT_W-1:0] scale(logic signed [INT_W-1:0] value, int amount);
    if (amount >= 0) begin
      return value >>> amount;
    end
    return value <<< (-amount);
  endfunction

  function automatic logic signed [RATE_W-1:0] saturate_rate(logic signed [RATE_W+1:0] value);
    if (value > $signed({3'b000, {(RATE_W - 1) {1'b1}}})) begin
      return {1'b0, {(RATE_W - 1) {1'b1}}};
    end
    if (value < $signed({2'b11, 1'b1, {(RATE_W - 1) {1'b0}}})) begin
      return {1'b1, {(RATE_W - 1) {1'b0}}};
    end
    return value[RATE_W-1:0];
  endfunction

  function automatic count_t count_add(count_t value, logic [1:0] amount);
    logic [CNT_W:0] sum;
    sum = {1'b0, value} + {{(CNT_W - 1) {1'b0}}, amount};
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // PPS EDGE
  // The synchronizer and the edge register delay the edge by two cycles. The
  // edge is stamped with o_t of the cycle whose closing clock edge first
  // sampled i_pps high, which is the T two cycles back. Both leave reset
  // high, so a pulse that is still high when i_rst_n ends is no edge.
  logic    pps_sync;
  logic    pps_prev_r;
  logic    rise;
  tstamp_t t_d1_r;
  tstamp_t t_d2_r;

  cup_sync #(
      .RESET_VALUE(1'b1)
  ) u_pps_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pps),
      .o_sync (pps_sync)
  );

  assign rise = pps_sync && !pps_prev_r;

  // EPOCH LOAD
  tb_state_e                  state_r;
  logic                       load_pending_r;
  tstamp_t                    epoch_r;
  logic      [LOAD_DELAY-1:0] load_pipe_r;
  logic                       load_now;
  logic      [           1:0] command_pipe_r;
  logic                       command;  // i_epoch_load in step with the synchronized edge
  logic                       load_flight;
  logic                       load_deferred_r;  // command met a load in flight
  logic                       load_take;
  logic                       drop_edge;
  logic                       follow_pending_r;  // the pending load is a follow-on load
  logic                       follow_take;
  logic                       follow_drop;
  tstamp_t                    follow_epoch;

  // EDGES OF THE OLD TIME LINE
  // T reads a loaded epoch from the eighth cycle after the load edge's, so
  // an edge detected in the seven cycles after the load edge carries a stamp
  // of the time line that the load leaves
  localparam int unsigned OLD_LINE_CYCLES = 7;

  logic [OLD_LINE_CYCLES-1:0] load_age_r;
  logic                       old_line;

  assign old_line = load_age_r != '0;

  // A dropped edge never takes the load, which then waits for the next edge
  assign load_now = rise && !drop_edge && load_pending_r && (state_r != TB_FREE);

  // A command is delayed by the two synchronizer cycles, so that one sampled
  // with the first high sample of i_pps comes after that edge. The epoch
  // register is frozen from the load edge until the counter takes it, and a
  // command in those cycles is deferred to the first cycle after them. Both
  // read i_epoch late, which the register file holds from a command until
  // the next one.
  assign command = command_pipe_r[1];
  assign load_flight = load_now || (load_pipe_r != '0);
  assign load_take = (command || load_deferred_r) && !load_flight;

  // TIME COUNTER
  logic signed [RATE_W-1:0] rate_r;

  cup_timebase_counter u_counter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rate_offset(rate_r),
      .i_load       (load_pipe_r[LOAD_DELAY-1]),
      .i_load_value (epoch_r),
      .o_t          (o_t)
  );

  // LOAD PREVIEW
  // T reads epoch + 8 * increment in the third cycle after the counter's
  // load. The switch table compares its entries with that value ahead of
  // time, so the value is formed here from the same rate word, in two
  // 32-bit steps, and offered for the three cycles before T takes it.
  localparam int unsigned LOW_W = 24;
  localparam int unsigned STEP_SHIFT = 3;  // the counter loads 8 increments
  localparam int unsigned INC_W = HALF_W - STEP_SHIFT;
  localparam logic [INC_W-1:0] ONE_CHUNK = INC_W'(32'h0001_0000);

  logic [ INC_W-1:0] preview_increment;
  logic [HALF_W-1:0] preview_step;
  logic [HALF_W-1:0] preview_step_r;
  logic [  HALF_W:0] preview_low_r;
  logic [HALF_W-1:0] preview_high_r;
  logic [       2:0] ahead_r;

  assign preview_increment = ONE_CHUNK + {{(INC_W - 8) {rate_r[RATE_W-1]}}, rate_r[RATE_W-1:LOW_W]};
  assign preview_step = {preview_increment, rate_r[LOW_W-1:LOW_W-STEP_SHIFT]};

  always_ff @(posedge i_clk) begin
    preview_step_r <= preview_step;
    if (load_pipe_r[0]) begin
      preview_low_r <= {1'b0, epoch_r[HALF_W-1:0]} + {1'b0, preview_step_r};
    end
    if (load_pipe_r[1]) begin
      preview_high_r <= epoch_r[T_W-1:HALF_W] + HALF_W'(preview_low_r[HALF_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= {ahead_r[1:0], load_pipe_r[LOAD_DELAY-2]};
    end
  end

  assign o_load_ahead = |ahead_r;
  assign o_load_epoch = epoch_r;
  assign o_load_t = {preview_high_r, preview_low_r[HALF_W-1:0]};

  // MISSING EDGE COMPARE
  // T against the deadline in two 32-bit steps, so late_r lags T by two cycles
  tstamp_t              deadline_r;
  logic                 deadline_armed_r;
  logic                 late_borrow_r;
  logic    [HALF_W-1:0] late_t_high_r;
  logic    [HALF_W-1:0] late_deadline_high_r;
  logic    [  HALF_W:0] late_low;
  logic    [  HALF_W:0] late_high;
  logic                 late_r;

  assign late_low = {1'b0, o_t[HALF_W-1:0]} - {1'b0, deadline_r[HALF_W-1:0]};
  assign late_high = {1'b0, late_t_high_r} - {1'b0, late_deadline_high_r} -
      {{HALF_W{1'b0}}, late_borrow_r};

  // EVENT SEQUENCER
  tb_step_e       step_r;
  logic           start_held;
  logic           start_rise;
  logic           start_missing;
  logic           hold_edge;
  logic           held_valid_r;
  tstamp_t        held_stamp_r;
  tstamp_t        held_base_r;
  logic           held_load_r;
  logic           ev_missing_r;
  logic           ev_load_r;
  tstamp_t        ev_stamp_r;
  tstamp_t        ev_base_r;
  logic     [1:0] settle_r;

  assign start_held = (step_r == STEP_IDLE) && held_valid_r;
  assign start_rise = (step_r == STEP_IDLE) && !held_valid_r && rise;
  assign start_missing = (step_r == STEP_IDLE) && !held_valid_r && !rise &&
      deadline_armed_r && late_r;
  // An edge that arrives as the waiting one starts takes its place. An edge
  // that finds another one still waiting is dropped, and so is one stamped
  // before T reads a loaded epoch.
  assign drop_edge = rise && ((held_valid_r && !start_held) || old_line);
  assign hold_edge = rise && !drop_edge && ((step_r != STEP_IDLE) || held_valid_r);

  // EDGE ERROR
  tstamp_t                  expected_r;
  logic        [HALF_W-1:0] diff_low_r;
  logic                     diff_borrow_r;
  logic        [HALF_W-1:0] diff_high_r;
  logic        [  HALF_W:0] diff_low;
  logic        [HALF_W-1:0] diff_high;
  logic        [HALF_W-1:0] window_q;
  logic        [  HALF_W:0] window_neg;
  logic                     in_window;
  logic signed [HALF_W-1:0] error_clip;

  assign diff_low = {1'b0, ev_stamp_r[HALF_W-1:0]} - {1'b0, expected_r[HALF_W-1:0]};
  assign diff_high = ev_stamp_r[T_W-1:HALF_W] - expected_r[T_W-1:HALF_W] -
      {{(HALF_W - 1) {1'b0}}, diff_borrow_r};

  assign window_q = {(state_r == TB_ACQ) ? ACQ_WINDOW_W : i_pps_window, 16'b0};
  assign window_neg = {1'b1, {HALF_W{1'b0}}} - {1'b0, window_q};
  assign in_window = ((diff_high_r == '0) && (diff_low_r <= window_q)) ||
      ((diff_high_r == '1) && ({1'b0, diff_low_r} >= window_neg));

  always_comb begin
    if (diff_high_r == {HALF_W{diff_low_r[HALF_W-1]}}) begin
      error_clip = diff_low_r;
    end else if (diff_high_r[HALF_W-1]) begin
      error_clip = {1'b1, {(HALF_W - 1) {1'b0}}};
    end else begin
      error_clip = {1'b0, {(HALF_W - 1) {1'b1}}};
    end
  end

  // DECISION
  logic            act_ref;
  logic            act_advance;
  logic            act_freq;
  logic            act_pi;
  logic            act_follow;
  logic            is_outlier;
  logic            is_good;
  logic            is_missing;
  tb_state_e       state_nxt;
  logic            act_ref_r;
  logic            act_advance_r;
  logic            act_freq_r;
  logic            act_pi_r;
  logic            act_follow_r;
  logic      [3:0] good_goal;
  logic      [3:0] good_count_r;
  logic      [3:0] good_count_nxt;
  logic            holdover_r;
  logic            holdover_nxt;
  logic            missing_r;
  logic            missing_nxt;

  assign good_goal = (i_good_edges == '0) ? 4'd1 : i_good_edges;

  always_comb begin
    act_ref     = 1'b0;
    act_advance = 1'b0;
    act_freq    = 1'b0;
    act_pi      = 1'b0;
    act_follow  = 1'b0;
    is_outlier  = 1'b0;
    is_good     = 1'b0;
    is_missing  = 1'b0;
    state_nxt   = state_r;
    if (ev_missing_r) begin
      is_missing = (state_r != TB_FREE);
      case (state_r)
        TB_ACQ:  state_nxt = TB_FREE;
        TB_LOCK: begin
          state_nxt   = TB_HOLD;
          act_advance = 1'b1;
        end
        TB_HOLD: act_advance = 1'b1;
        default: ;
      endcase
    end else begin
      case (state_r)
        TB_FREE: begin
          act_ref   = 1'b1;
          state_nxt = TB_ACQ;
        end
        // A load edge outside the capture range is still accepted, as the
        // new reference without a frequency step, and arms a follow-on load
        // of the epoch plus one period for the frequency edge
        TB_ACQ: begin
          act_ref    = 1'b1;
          act_freq   = in_window;
          act_follow = ev_load_r && !in_window;
          is_good    = ev_load_r || in_window;
          is_outlier = !ev_load_r && !in_window;
          state_nxt  = in_window ? TB_LOCK : TB_ACQ;
        end
        TB_LOCK: begin
          act_ref     = ev_load_r;
          act_pi      = !ev_load_r && in_window;
          act_advance = !ev_load_r && in_window;
          is_good     = ev_load_r || in_window;
          is_outlier  = !ev_load_r && !in_window;
        end
        default: begin
          act_ref     = ev_load_r;
          act_advance = !ev_load_r && in_window;
          is_good     = ev_load_r || in_window;
          is_outlier  = !ev_load_r && !in_window;
        end
      endcase
    end
  end

  // Holdover ends after the programmed number of good edges in a row
  always_comb begin
    good_count_nxt = good_count_r;
    holdover_nxt   = holdover_r;
    missing_nxt    = missing_r;
    if (is_missing) begin
      good_count_nxt = '0;
      missing_nxt    = 1'b1;
      holdover_nxt   = (state_r == TB_LOCK) || (state_r == TB_HOLD);
    end else if (is_outlier) begin
      good_count_nxt = '0;
    end else if (is_good) begin
      missing_nxt = 1'b0;
      if (state_r == TB_HOLD) begin
        if (good_count_r + 4'd1 >= good_goal) begin
          good_count_nxt = '0;
          holdover_nxt   = 1'b0;
        end else begin
          good_count_nxt = good_count_r + 4'd1;
        end
      end
    end
  end

  // LOOP ARITHMETIC
  logic signed [HALF_W-1:0] error_r;
  logic signed [ INT_W-1:0] product_p;
  logic signed [ INT_W-1:0] product_i;
  logic        [      15:0] gain_i;

  assign gain_i = act_freq_r ? FREQ_GAIN : i_ki;

  cup_timebase_mul u_mul_p (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_a    (error_r),
      .i_b    (i_kp),
      .o_p    (product_p)
  );

  cup_timebase_mul u_mul_i (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_a    (error_r),
      .i_b    (gain_i),
      .o_p    (product_i)
  );

  logic                       gear_fast_r;
  logic        [  GEAR_W-1:0] gear_count_r;
  logic signed [   INT_W-1:0] int_r;
  logic signed [   INT_W-1:0] int_base;
  logic signed [   INT_W-1:0] int_step;
  logic        [  INT_LO_W:0] int_low;
  logic        [INT_LO_W-1:0] int_low_r;
  logic                       int_carry_r;
  logic        [INT_LO_W-1:0] int_high;
  logic signed [   INT_W-1:0] int_new_r;
  logic signed [    RATE_W:0] prop_clip;
  logic signed [  RATE_W+1:0] rate_sum;
  logic signed [  RATE_W-1:0] rate_new_r;

  assign int_base = act_freq_r ? {rate_r, 16'b0} : int_r;
  always_comb begin
    if (act_freq_r) begin
      int_step = scale(product_i, F_SHIFT);
    end else if (gear_fast_r) begin
      int_step = scale(product_i, I_SHIFT - GEAR_I);
    end else begin
      int_step = scale(product_i, I_SHIFT);
    end
  end

  assign int_low = {1'b0, int_base[INT_LO_W-1:0]} + {1'b0, ~int_step[INT_LO_W-1:0]} + 1'b1;
  assign int_high = int_base[INT_W-1:INT_LO_W] + ~int_step[INT_W-1:INT_LO_W] +
      {{(INT_LO_W - 1) {1'b0}}, int_carry_r};

  // The proportional term is clipped to 33 bits before the subtraction
  always_comb begin
    logic signed [INT_W-1:0] prop_full;
    prop_full = gear_fast_r ? scale(product_p, P_SHIFT - GEAR_P) : scale(product_p, P_SHIFT);
    if (prop_full > $signed({{(INT_W - RATE_W) {1'b0}}, {RATE_W{1'b1}}})) begin
      prop_clip = {1'b0, {RATE_W{1'b1}}};
    end else if (prop_full < -$signed({{(INT_W - RATE_W) {1'b0}}, {RATE_W{1'b1}}})) begin
      prop_clip = -$signed({1'b0, {RATE_W{1'b1}}});
    end else begin
      prop_clip = prop_full[RATE_W:0];
    end
  end

  assign rate_sum = {{2{int_new_r[INT_W-1]}}, int_new_r[INT_W-1:INT_W-RATE_W]} -
      {prop_clip[RATE_W], prop_clip};

  // EXPECTED EDGE AND DEADLINE
  tstamp_t              exp_base;
  logic    [  HALF_W:0] exp_low;
  logic    [HALF_W-1:0] exp_low_r;
  logic                 exp_carry_r;
  logic    [HALF_W-1:0] exp_high;
  logic    [HALF_W-1:0] deadline_window;
  logic    [  HALF_W:0] dl_low;
  logic    [HALF_W-1:0] dl_low_r;
  logic                 dl_carry_r;
  logic    [HALF_W-1:0] dl_high;

  assign exp_base = act_ref_r ? ev_base_r : expected_r;
  assign exp_low = {1'b0, exp_base[HALF_W-1:0]} + {1'b0, PERIOD_Q[HALF_W-1:0]};
  assign exp_high = exp_base[T_W-1:HALF_W] + PERIOD_Q[T_W-1:HALF_W] +
      {{(HALF_W - 1) {1'b0}}, exp_carry_r};

  // FOLLOW-ON LOAD
  // The frequency edge after a load edge in ACQ takes the epoch plus one
  // period through the normal load path, so the drift of that second stays
  // out of T. A host load that is pending, arriving or in flight wins, also
  // one that an edge waiting in the holding register has taken. A waiting
  // edge without a load is judged first and leaves the follow-on load to
  // the next edge.
  assign follow_epoch = {exp_high, exp_low_r};
  assign follow_take = (step_r == STEP_MUL_B) && act_follow_r && !load_pending_r &&
      !i_epoch_load && (command_pipe_r == '0) && !load_deferred_r && (load_pipe_r == '0) &&
      !(held_valid_r && held_load_r);
  assign follow_drop = (step_r == STEP_CLASSIFY) && ev_missing_r && (state_r == TB_ACQ) &&
      follow_pending_r;

  assign deadline_window = {(state_r == TB_ACQ) ? ACQ_WINDOW_W : i_pps_window, 16'b0};
  assign dl_low = {1'b0, expected_r[HALF_W-1:0]} + {1'b0, deadline_window};
  assign dl_high = expected_r[T_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, dl_carry_r};

  // STATUS COUNTERS
  count_t                   pps_count_r;
  count_t                   outlier_count_r;
  count_t                   missing_count_r;
  logic signed [HALF_W-1:0] last_error_r;
  logic                     ev_missing_out_r;
  logic                     ev_outlier_out_r;
  logic signed [HALF_W-1:0] ev_outlier_error_r;
  logic                     ev_loaded_out_r;
  logic        [       1:0] outlier_add;

  assign outlier_add = {1'b0, drop_edge} + {1'b0, (step_r == STEP_CLASSIFY) && is_outlier};

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_prev_r       <= 1'b1;
      t_d1_r           <= '0;
      t_d2_r           <= '0;
      load_pending_r   <= 1'b0;
      command_pipe_r   <= '0;
      load_deferred_r  <= 1'b0;
      follow_pending_r <= 1'b0;
      epoch_r          <= '0;
      load_pipe_r      <= '0;
      load_age_r       <= '0;
    end else begin
      pps_prev_r      <= pps_sync;
      load_age_r      <= {load_age_r[OLD_LINE_CYCLES-2:0], load_now};
      t_d1_r          <= o_t;
      t_d2_r          <= t_d1_r;
      load_pipe_r     <= {load_pipe_r[LOAD_DELAY-2:0], load_now};
      command_pipe_r  <= {command_pipe_r[0], i_epoch_load};
      load_deferred_r <= load_flight && (command || load_deferred_r);
      if (load_take) begin
        load_pending_r   <= 1'b1;
        follow_pending_r <= 1'b0;
        epoch_r          <= i_epoch;
      end else if (load_now) begin
        load_pending_r   <= 1'b0;
        follow_pending_r <= 1'b0;
      end else if (follow_take) begin
        load_pending_r   <= 1'b1;
        follow_pending_r <= 1'b1;
        epoch_r          <= follow_epoch;
      end else if (follow_drop) begin
        // the time line is lost once ACQ falls back to FREE
        load_pending_r   <= 1'b0;
        follow_pending_r <= 1'b0;
      end
    end
  end

  // missing edge compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_borrow_r        <= 1'b0;
      late_t_high_r        <= '0;
      late_deadline_high_r <= '0;
      late_r               <= 1'b0;
    end else begin
      late_borrow_r        <= late_low[HALF_W];
      late_t_high_r        <= o_t[T_W-1:HALF_W];
      late_deadline_high_r <= deadline_r[T_W-1:HALF_W];
      late_r               <= !late_high[HALF_W-1];
    end
  end

  // sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r       <= STEP_IDLE;
      settle_r     <= '0;
      held_valid_r <= 1'b0;
      held_stamp_r <= '0;
      held_base_r  <= '0;
      held_load_r  <= 1'b0;
      ev_missing_r <= 1'b0;
      ev_load_r    <= 1'b0;
      ev_stamp_r   <= '0;
      ev_base_r    <= '0;
    end else begin
      // one edge waits while another is in the sequencer
      if (hold_edge) begin
        held_valid_r <= 1'b1;
        held_stamp_r <= t_d2_r;
        held_base_r  <= load_now ? epoch_r : t_d2_r;
        held_load_r  <= load_now;
      end else if (start_held) begin
        held_valid_r <= 1'b0;
      end

      case (step_r)
        STEP_IDLE: begin
          if (start_held) begin
            step_r       <= STEP_DIFF_LO;
            ev_missing_r <= 1'b0;
            ev_load_r    <= held_load_r;
            ev_stamp_r   <= held_stamp_r;
            ev_base_r    <= held_base_r;
          end else if (start_rise) begin
            step_r       <= STEP_DIFF_LO;
            ev_missing_r <= 1'b0;
            ev_load_r    <= load_now;
            ev_stamp_r   <= t_d2_r;
            ev_base_r    <= load_now ? epoch_r : t_d2_r;
          end else if (start_missing) begin
            step_r       <= STEP_DIFF_LO;
            ev_missing_r <= 1'b1;
            ev_load_r    <= 1'b0;
          end
        end
        STEP_DIFF_LO:  step_r <= STEP_DIFF_HI;
        STEP_DIFF_HI:  step_r <= STEP_CLASSIFY;
        STEP_CLASSIFY: step_r <= STEP_MUL_A;
        STEP_MUL_A:    step_r <= STEP_MUL_B;
        STEP_MUL_B:    step_r <= STEP_INT_LO;
        STEP_INT_LO:   step_r <= STEP_INT_HI;
        STEP_INT_HI:   step_r <= STEP_RATE;
        STEP_RATE:     step_r <= STEP_APPLY;
        STEP_APPLY: begin
          step_r   <= STEP_SETTLE;
          settle_r <= 2'(SETTLE_CYCLES - 1);
        end
        STEP_SETTLE: begin
          if (settle_r == '0) begin
            step_r <= STEP_IDLE;
          end else begin
            settle_r <= settle_r - 2'd1;
          end
        end
        default:       step_r <= STEP_IDLE;
      endcase
    end
  end

  // edge error and decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_low_r    <= '0;
      diff_borrow_r <= 1'b0;
      diff_high_r   <= '0;
      error_r       <= '0;
      act_ref_r     <= 1'b0;
      act_advance_r <= 1'b0;
      act_freq_r    <= 1'b0;
      act_pi_r      <= 1'b0;
      act_follow_r  <= 1'b0;
      state_r       <= TB_FREE;
      good_count_r  <= '0;
      holdover_r    <= 1'b0;
      missing_r     <= 1'b0;
      last_error_r  <= '0;
      gear_fast_r   <= 1'b0;
      gear_count_r  <= '0;
    end else begin
      if (step_r == STEP_DIFF_LO) begin
        diff_low_r    <= diff_low[HALF_W-1:0];
        diff_borrow_r <= diff_low[HALF_W];
      end
      if (step_r == STEP_DIFF_HI) begin
        diff_high_r <= diff_high;
      end
      if (step_r == STEP_CLASSIFY) begin
        error_r       <= error_clip;
        act_ref_r     <= act_ref;
        act_advance_r <= act_advance;
        act_freq_r    <= act_freq;
        act_pi_r      <= act_pi;
        act_follow_r  <= act_follow;
        state_r       <= state_nxt;
        good_count_r  <= good_count_nxt;
        holdover_r    <= holdover_nxt;
        missing_r     <= missing_nxt;
        if (!ev_missing_r && (state_r != TB_FREE)) begin
          last_error_r <= error_clip;
        end
        // fast gear for the first edges after the frequency step
        // The gear set here already serves this edge's update.
        if (act_freq) begin
          gear_fast_r  <= 1'b1;
          gear_count_r <= '0;
        end else if (act_pi && gear_fast_r) begin
          gear_count_r <= gear_count_r + 1'b1;
          gear_fast_r  <= gear_count_r < GEAR_W'(FAST_EDGES);
        end
        // the holdover exit is a state change of its own
        if ((state_r == TB_HOLD) && is_good && !holdover_nxt) begin
          state_r <= TB_LOCK;
        end
      end
    end
  end

  // expected edge, deadline and loop state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r       <= '0;
      exp_low_r        <= '0;
      exp_carry_r      <= 1'b0;
      deadline_r       <= '0;
      deadline_armed_r <= 1'b0;
      dl_low_r         <= '0;
      dl_carry_r       <= 1'b0;
      int_r            <= '0;
      int_low_r        <= '0;
      int_carry_r      <= 1'b0;
      int_new_r        <= '0;
      rate_new_r       <= '0;
      rate_r           <= '0;
    end else begin
      if (step_r == STEP_CLASSIFY) begin
        deadline_armed_r <= 1'b0;
      end
      if (step_r == STEP_MUL_A) begin
        exp_low_r   <= exp_low[HALF_W-1:0];
        exp_carry_r <= exp_low[HALF_W];
      end
      if ((step_r == STEP_MUL_B) && (act_ref_r || act_advance_r)) begin
        expected_r <= {exp_high, exp_low_r};
      end
      if (step_r == STEP_INT_LO) begin
        dl_low_r    <= dl_low[HALF_W-1:0];
        dl_carry_r  <= dl_low[HALF_W];
        int_low_r   <= int_low[INT_LO_W-1:0];
        int_carry_r <= int_low[INT_LO_W];
      end
      if (step_r == STEP_INT_HI) begin
        deadline_r       <= {dl_high, dl_low_r};
        deadline_armed_r <= (state_r != TB_FREE);
        int_new_r        <= {int_high, int_low_r};
      end
      if (step_r == STEP_RATE) begin
        if (act_pi_r) begin
          int_r      <= int_new_r;
          rate_new_r <= saturate_rate(rate_sum);
        end else if (act_freq_r) begin
          int_r      <= int_new_r;
          rate_new_r <= int_new_r[INT_W-1:INT_W-RATE_W];
        end else begin
          rate_new_r <= rate_r;
        end
      end
      if (step_r == STEP_APPLY) begin
        rate_r <= rate_new_r;
      end
    end
  end

  // counters and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_count_r        <= '0;
      outlier_count_r    <= '0;
      missing_count_r    <= '0;
      ev_missing_out_r   <= 1'b0;
      ev_outlier_out_r   <= 1'b0;
      ev_outlier_error_r <= '0;
      ev_loaded_out_r    <= 1'b0;
    end else begin
      pps_count_r <= count_add(
          pps_count_r, {1'b0, (step_r == STEP_CLASSIFY) && !ev_missing_r && !is_outlier}
      );
      outlier_count_r <= count_add(outlier_count_r, outlier_add);
      missing_count_r <= count_add(
          missing_count_r, {1'b0, (step_r == STEP_CLASSIFY) && is_missing}
      );
      ev_missing_out_r <= (step_r == STEP_CLASSIFY) && is_missing;
      ev_outlier_out_r <= outlier_add != '0;
      ev_outlier_error_r <= ((step_r == STEP_CLASSIFY) && is_outlier) ? error_clip : '0;
      ev_loaded_out_r <= load_pipe_r[LOAD_DELAY-1];
    end
  end

  // OUTPUTS
  always_comb begin
    o_status               = '0;
    o_status.locked        = (state_r == TB_LOCK);
    o_status.pps_missing   = missing_r;
    o_status.holdover      = holdover_r;
    o_status.pps_count     = pps_count_r;
    o_status.outlier_count = outlier_count_r;
    o_status.missing_count = missing_count_r;
    o_status.last_error    = last_error_r;
    o_status.rate_offset   = rate_r;
  end

  assign o_ev_pps_missing   = ev_missing_out_r;
  assign o_ev_pps_outlier   = ev_outlier_out_r;
  assign o_ev_outlier_error = ev_outlier_error_r;
  assign o_ev_epoch_loaded  = ev_loaded_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (FREQ_GAIN_FULL < 64'd65536)
    else $error("FREQ_SHIFT too large for PPS_PERIOD");
    assert (ACQ_WINDOW < 65536)
    else $error("ACQ_WINDOW must fit 16 bits");
  end

  a_hold_only_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid_r |-> (step_r != STEP_IDLE) || start_held);

  a_holdover_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holdover_r |-> (state_r == TB_HOLD));

  a_preview_rate_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_pipe_r[0] || load_pipe_r[1] |-> $stable(
      rate_r
  ))
  else $error("rate word changed while a load was in flight");

  a_preview_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_r[2] |=> (o_t == $past(o_load_t)))
  else $error("T did not take the previewed load value");

  // Every detected edge is evaluated now, waits or is dropped as an outlier
  a_edge_kept_or_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rise |-> start_rise || hold_edge || drop_edge)
  else $error("PPS edge neither taken nor counted");

  a_outlier_error_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ev_outlier_error != '0 |-> o_ev_pps_outlier && (o_ev_outlier_error == last_error_r))
  else $error("outlier data without an evaluated outlier");

  // The register file holds i_epoch from a command until the next one
  a_epoch_held_for_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (command_pipe_r != '0) |-> $stable(
      i_epoch
  ))
  else $error("i_epoch changed before its command was taken");

  a_epoch_held_while_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_deferred_r && !i_epoch_load |-> $stable(
      i_epoch
  ))
  else $error("i_epoch changed under a deferred load without a command");

  a_epoch_frozen_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (load_pipe_r != '0) |-> $stable(epoch_r))
  else $error("epoch register changed while a load was in flight");

  a_command_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take |=> load_pending_r && !follow_pending_r && (epoch_r == $past(
      i_epoch
  )))
  else $error("command not taken");

  a_follow_only_in_acq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      follow_pending_r |-> load_pending_r && (state_r == TB_ACQ))
  else $error("follow-on load pending outside ACQ");

  // A load edge is evaluated or waits, so the edges of its old time line
  // always find the sequencer busy
  a_old_line_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      old_line |-> (step_r != STEP_IDLE) || held_valid_r);

  // Old stamps end with the last cycle before T reads the epoch. The past
  // values count only outside reset, because a short reset leaves the
  // power-up state of ahead_r in them.
  a_old_line_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      ahead_r[2] && i_rst_n, 2
  ) && $past(
      i_rst_n
  ) |-> old_line ##1 !old_line);

  a_missing_needs_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_missing |-> state_r != TB_FREE);
`endif

endmodule
