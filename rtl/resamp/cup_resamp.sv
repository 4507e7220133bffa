// Resampler that maps the slot stream onto the TX sample grid.
module cup_resamp
  import cup_pkg::*;
  import cup_resamp_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  eslot_t         i_eslot,
    input  logic           i_stale,              // i_eslot not yet on the time line of its T
    input  tstamp_t        i_tx_epoch,
    input  loop_corr_t     i_loop,
    input  logic           i_anchor,
    input  logic           i_sw_apply,
    input  frame_cfg_tab_t i_frame_cfg,
    output txs_t           o_txs,
    output logic           o_commit,
    output logic           o_commit_gen,
    output tstamp_t        o_commit_t,
    output tstamp_t        o_preamble_t,
    output logic           o_preamble_valid,
    output count_t         o_skip_count,
    output count_t         o_omit_count,
    output count_t         o_anchor_count,
    output count_t         o_window_error_count
);

  // CONSTANTS
  localparam int unsigned TAPS = 8;
  localparam int unsigned CENTER = 4;  // window position of the base sample
  localparam int unsigned WINDOW = TAPS + 1;
  localparam int unsigned FILL_W = 3;
  localparam int unsigned CLEAN_W = $clog2(WINDOW + 1);
  localparam int unsigned MU_W = T_FRAC_W;
  localparam int unsigned DELAY_SHIFT = DELAY_FRAC_W - T_FRAC_W;
  localparam int unsigned ALIGN = 4;  // input register to time-offset result
  localparam int unsigned OUT_DELAY = 14;  // decision to interpolated sample
  localparam int unsigned FRAME_START_STEP = FRAME_LEN >> T_FRAC_W;
  localparam int unsigned PROTECT = 32;  // first samples of a frame are never omitted
  // Last symbol 0 sample at which a re-anchor's first sample predicts its own frame
  localparam logic [SAMPLE_IDX_W-1:0] PREDICT_REACH = SAMPLE_IDX_W'(ACQ_WINDOW_MAX + ANCHOR_LEAD);

  typedef logic signed [INDEX_W-1:0] index_t;

  typedef enum logic {
    ST_WAIT = 1'b0,
    ST_RUN  = 1'b1
  } state_e;

  // TAG ARITHMETIC
  function automatic txtag_t advance(txtag_t tag, logic [1:0] count);
    txtag_t                  next;
    logic   [SAMPLE_IDX_W:0] sum;
    next = tag;
    sum  = {1'b0, tag.sample} + (SAMPLE_IDX_W + 1)'(count);
    if (sum >= (SAMPLE_IDX_W + 1)'(SYM_LEN)) begin
      next.sample = SAMPLE_IDX_W'(sum - (SAMPLE_IDX_W + 1)'(SYM_LEN));
      if (tag.symbol == SYMBOL_W'(SYMS_PER_FRAME - 1)) begin
        next.symbol = '0;
        next.frame  = tag.frame + 1'b1;
      end else begin
        next.symbol = tag.symbol + 1'b1;
      end
    end else begin
      next.sample = sum[SAMPLE_IDX_W-1:0];
    end
    return next;
  endfunction

  // INPUT REGISTERS
  logic    in_valid_r;
  logic    in_stale_r;
  logic    in_switch_r;  // base slot of a switch re-anchor
  logic    in_anchor_r;  // base slot of a requested re-anchor
  logic    switch_carry_r;
  logic    anchor_carry_r;
  logic    switch_pending_r;
  cplx16_t in_data_r;
  tstamp_t in_t_r;
  delay_t  in_delay_r;
  tstamp_t epoch_r;
  delay_t  loop_r;
  logic    switch_in;
  logic    anchor_in;

  assign switch_in = i_eslot.slot.sw || switch_carry_r;
  assign anchor_in = i_anchor || anchor_carry_r;

  always_ff @(posedge i_clk) begin
    in_data_r  <= i_eslot.slot.data;
    in_t_r     <= i_eslot.slot.t;
    in_delay_r <= i_eslot.delay;
  end

  // The epoch copy changes only on a slot that is no sample or on a switch slot,
  // so the slots still in flight ahead of a switch keep the old epoch. Between
  // a switch apply and its flagged slot an invalid slot must not load it either.
  logic epoch_load;
  logic epoch_changed_lo_r;
  logic epoch_changed_hi_r;
  logic epoch_changed;

  assign epoch_load = !i_rst_n || i_eslot.slot.sw || (!i_eslot.slot.valid && !switch_pending_r);

  always_ff @(posedge i_clk) begin
    if (epoch_load) begin
      epoch_r <= i_tx_epoch;
    end
  end

  // New epoch, compared in halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_changed_lo_r <= 1'b0;
      epoch_changed_hi_r <= 1'b0;
    end else begin
      epoch_changed_lo_r <= epoch_load && (i_tx_epoch[T_W/2-1:0] != epoch_r[T_W/2-1:0]);
      epoch_changed_hi_r <= epoch_load && (i_tx_epoch[T_W-1:T_W/2] != epoch_r[T_W-1:T_W/2]);
    end
  end

  assign epoch_changed = epoch_changed_lo_r || epoch_changed_hi_r;

  // SWITCH IN FLIGHT
  // From the apply until the flagged slot reaches this input, the slots ahead
  // of it belong to the old link.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_eslot.slot.sw) begin
      switch_pending_r <= 1'b0;
    end else if (i_sw_apply) begin
      switch_pending_r <= 1'b1;
    end
  end

  // A switch flag or an anchor request on an invalid slot moves to the next
  // valid one. The anchor marks the slot presented with the pulse, so the new
  // base already carries every loop correction delivered before the pulse.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r     <= 1'b0;
      in_stale_r     <= 1'b0;
      in_switch_r    <= 1'b0;
      in_anchor_r    <= 1'b0;
      switch_carry_r <= 1'b0;
      anchor_carry_r <= 1'b0;
    end else begin
      in_valid_r     <= i_eslot.slot.valid;
      in_stale_r     <= i_stale;
      in_switch_r    <= switch_in && i_eslot.slot.valid;
      in_anchor_r    <= anchor_in && i_eslot.slot.valid;
      switch_carry_r <= switch_in && !i_eslot.slot.valid;
      anchor_carry_r <= anchor_in && !i_eslot.slot.valid;
    end
  end

  // STREAM BREAK
  // A valid slot whose T is not 0.5 to 1.5 samples after the previous valid
  // slot's T follows lost samples, so the window restarts on it.
  logic step_break;

  cup_resamp_break u_break (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_t    (in_t_r),
      .o_break(step_break)
  );

  // LOOP CORRECTION
  // An update in the same cycle as a switch slot wins, because the loops reset
  // before the slot gets here. The cleared state that the loops present after
  // an apply is ignored until the flagged slot, which clears the copy itself.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_r <= '0;
    end else if (i_loop.update && !switch_pending_r) begin
      loop_r <= i_loop.delay;
    end else if (i_eslot.slot.sw) begin
      loop_r <= '0;
    end
  end

  // TX TIME OF EACH SLOT
  // u = T - epoch - delay - delay_loop in Q48.16, the delays truncated to 16 fraction bits.
  logic [T_W-1:0] elapsed;
  logic [T_W-1:0] delay_sum;
  logic [T_W-1:0] tx_time;
  logic [T_W-1:0] delay_q;
  logic [T_W-1:0] loop_q;

  assign delay_q = T_W'(in_delay_r >>> DELAY_SHIFT);
  assign loop_q  = T_W'(loop_r >>> DELAY_SHIFT);

  cup_resamp_add64 #(
      .SUBTRACT(1'b1)
  ) u_elapsed (
      .i_clk(i_clk),
      .i_a  (in_t_r),
      .i_b  (epoch_r),
      .o_sum(elapsed)
  );

  cup_resamp_add64 #(
      .SUBTRACT(1'b0)
  ) u_delay_sum (
      .i_clk(i_clk),
      .i_a  (delay_q),
      .i_b  (loop_q),
      .o_sum(delay_sum)
  );

  cup_resamp_add64 #(
      .SUBTRACT(1'b1)
  ) u_tx_time (
      .i_clk(i_clk),
      .i_a  (elapsed),
      .i_b  (delay_sum),
      .o_sum(tx_time)
  );

  // RECEIVE OFFSET OF EACH SLOT
  // E + delay + L, so that TX sample m of this slot is interpolated at T = offset + m.
  tstamp_t epoch_1_r;
  tstamp_t epoch_2_r;
  logic [T_W-1:0] rx_offset;

  always_ff @(posedge i_clk) begin
    epoch_1_r <= epoch_r;
    epoch_2_r <= epoch_1_r;
  end

  cup_resamp_add64 #(
      .SUBTRACT(1'b0)
  ) u_rx_offset (
      .i_clk(i_clk),
      .i_a  (epoch_2_r),
      .i_b  (delay_sum),
      .o_sum(rx_offset)
  );

  // SLOT ALIGNMENT
  logic    align_valid_r [1:ALIGN];
  logic    align_stale_r [1:ALIGN];
  logic    align_switch_r[1:ALIGN];
  logic    align_anchor_r[1:ALIGN];
  logic    align_break_r [3:ALIGN];  // stage 2 is in the detector
  cplx16_t align_data_r  [1:ALIGN];

  always_ff @(posedge i_clk) begin
    align_data_r[1] <= in_data_r;
    for (int stage = 2; stage <= ALIGN; stage++) begin
      align_data_r[stage] <= align_data_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= ALIGN; stage++) begin
        align_valid_r[stage]  <= 1'b0;
        align_stale_r[stage]  <= 1'b0;
        align_switch_r[stage] <= 1'b0;
        align_anchor_r[stage] <= 1'b0;
      end
      for (int stage = 3; stage <= ALIGN; stage++) begin
        align_break_r[stage] <= 1'b0;
      end
    end else begin
      align_valid_r[1]  <= in_valid_r;
      align_stale_r[1]  <= in_stale_r;
      align_switch_r[1] <= in_switch_r;
      align_anchor_r[1] <= in_anchor_r;
      for (int stage = 2; stage <= ALIGN; stage++) begin
        align_valid_r[stage]  <= align_valid_r[stage-1];
        align_stale_r[stage]  <= align_stale_r[stage-1];
        align_switch_r[stage] <= align_switch_r[stage-1];
        align_anchor_r[stage] <= align_anchor_r[stage-1];
      end
      align_break_r[3] <= step_break;
      for (int stage = 4; stage <= ALIGN; stage++) begin
        align_break_r[stage] <= align_break_r[stage-1];
      end
    end
  end

  // CEILING AND FRACTION
  // TX sample ceil(u) lies mu = ceil(u) - u after this slot.
  logic                  slot_valid_r;
  logic                  slot_stale_r;
  logic                  slot_switch_r;
  logic                  slot_anchor_r;
  logic                  slot_break_r;
  cplx16_t               slot_data_r;
  logic    [INDEX_W-1:0] slot_ceil_r;
  logic    [   MU_W-1:0] slot_mu_r;
  logic    [    T_W-1:0] slot_time_r;
  logic    [    T_W-1:0] slot_offset_r;

  always_ff @(posedge i_clk) begin
    slot_data_r <= align_data_r[ALIGN];
    slot_ceil_r <= tx_time[T_FRAC_W+:INDEX_W] + INDEX_W'(tx_time[T_FRAC_W-1:0] != '0);
    slot_mu_r <= -tx_time[T_FRAC_W-1:0];
    slot_time_r <= tx_time;
    slot_offset_r <= rx_offset;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r  <= 1'b0;
      slot_stale_r  <= 1'b0;
      slot_switch_r <= 1'b0;
      slot_anchor_r <= 1'b0;
      slot_break_r  <= 1'b0;
    end else begin
      slot_valid_r  <= align_valid_r[ALIGN];
      slot_stale_r  <= align_stale_r[ALIGN];
      slot_switch_r <= align_switch_r[ALIGN];
      slot_anchor_r <= align_anchor_r[ALIGN];
      slot_break_r  <= align_break_r[ALIGN];
    end
  end

  // SAMPLE WINDOW
  // Shifts on valid slots only; position 0 is the newest, CENTER the base sample.
  cplx16_t               window_r    [  WINDOW];
  logic    [INDEX_W-1:0] win_ceil_r  [CENTER+1];
  logic    [   MU_W-1:0] win_mu_r    [CENTER+1];
  logic    [    T_W-1:0] win_time_r  [CENTER+1];
  logic                  win_switch_r[CENTER+1];
  logic                  win_anchor_r[CENTER+1];
  logic    [    T_W-1:0] win_offset_r[CENTER+2];  // one more for base n - 1
  logic                  item_r;
  logic    [ FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int pos = 0; pos <= CENTER; pos++) begin
        win_switch_r[pos] <= 1'b0;
        win_anchor_r[pos] <= 1'b0;
      end
    end else if (slot_valid_r) begin
      win_switch_r[0] <= slot_switch_r;
      win_anchor_r[0] <= slot_anchor_r;
      for (int pos = 1; pos <= CENTER; pos++) begin
        win_switch_r[pos] <= win_switch_r[pos-1];
        win_anchor_r[pos] <= win_anchor_r[pos-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_valid_r) begin
      window_r[0] <= slot_data_r;
      win_ceil_r[0] <= slot_ceil_r;
      win_mu_r[0] <= slot_mu_r;
      win_time_r[0] <= slot_time_r;
      win_offset_r[0] <= slot_offset_r;
      for (int pos = 1; pos <= CENTER + 1; pos++) begin
        win_offset_r[pos] <= win_offset_r[pos-1];
      end
      for (int pos = 1; pos < WINDOW; pos++) begin
        window_r[pos] <= window_r[pos-1];
      end
      for (int pos = 1; pos <= CENTER; pos++) begin
        win_ceil_r[pos] <= win_ceil_r[pos-1];
        win_mu_r[pos]   <= win_mu_r[pos-1];
        win_time_r[pos] <= win_time_r[pos-1];
      end
    end
  end

  // The first CENTER slots after a reset or a break fill the window and have no decision
  logic restart;

  assign restart = slot_valid_r && slot_break_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_r <= 1'b0;
      fill_r <= '0;
    end else begin
      item_r <= slot_valid_r && !slot_break_r && fill_r == FILL_W'(CENTER);
      if (restart) begin
        fill_r <= FILL_W'(1);
      end else if (slot_valid_r && fill_r != FILL_W'(CENTER)) begin
        fill_r <= fill_r + 1'b1;
      end
    end
  end

  // MARKED SLOTS
  // Valid unmarked slots since the last marked one. A slot whose delay and
  // FCW do not yet follow its time line must not be the base of a re-anchor,
  // so a re-anchor waits until the whole window is unmarked.
  logic [CLEAN_W-1:0] clean_slots_r;
  logic               window_stale;

  assign window_stale = clean_slots_r != CLEAN_W'(WINDOW);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_slots_r <= CLEAN_W'(WINDOW);
    end else if (slot_valid_r) begin
      if (slot_stale_r) begin
        clean_slots_r <= '0;
      end else if (window_stale) begin
        clean_slots_r <= clean_slots_r + 1'b1;
      end
    end
  end

  // WINDOW LIMITS PER FRAME GENERATION
  logic [SAMPLE_IDX_W-1:0] win_start_r[2];
  logic [SAMPLE_IDX_W-1:0] win_end_r[2];

  logic [SAMPLE_IDX_W-1:0] win_start_nxt[2];
  logic [SAMPLE_IDX_W-1:0] win_end_nxt[2];

  always_comb begin
    for (int gen = 0; gen < 2; gen++) begin
      win_start_nxt[gen] = SAMPLE_IDX_W'(CP_LEN) - SAMPLE_IDX_W'(i_frame_cfg[gen].backoff);
      win_end_nxt[gen]   = SAMPLE_IDX_W'(SYM_LEN) - SAMPLE_IDX_W'(i_frame_cfg[gen].backoff);
    end
  end

  always_ff @(posedge i_clk) begin
    win_start_r <= win_start_nxt;
    win_end_r   <= win_end_nxt;
  end

  function automatic logic in_window(
      txtag_t tag, logic [SAMPLE_IDX_W-1:0] start_0, logic [SAMPLE_IDX_W-1:0] end_0,
      logic [SAMPLE_IDX_W-1:0] start_1, logic [SAMPLE_IDX_W-1:0] end_1);
    logic [SAMPLE_IDX_W-1:0] start;
    logic [SAMPLE_IDX_W-1:0] stop;
    start = tag.frame[0] ? start_1 : start_0;
    stop  = tag.frame[0] ? end_1 : end_0;
    // The backoff of a new frame is committed with its first sample, later than
    // this decision, so its first samples count as window samples.
    return (tag.sample >= start && tag.sample < stop) ||
        (tag.symbol == '0 && tag.sample < SAMPLE_IDX_W'(PROTECT));
  endfunction

  // DECISION STATE
  state_e               state_r;
  logic                 anchor_req_r;
  logic                 tags_ready_r;
  logic                 disc_pending_r;
  logic   [INDEX_W-1:0] next_index_r;  // low bits of the next TX index m
  txtag_t               tag_r;
  logic   [       31:0] frame_start_r;  // next frame start, 2^16 samples
  count_t               skip_count_r;
  count_t               omit_count_r;
  count_t               anchor_count_r;
  count_t               window_error_count_r;

  // DECISION
  index_t               lag;
  index_t               lag_r;
  index_t               lag_nxt;
  index_t               lag_step                                         [4];
  index_t               lag_anchor;
  logic   [INDEX_W-1:0] index_step                                       [4];
  logic   [INDEX_W-1:0] ceil_next;
  txtag_t               tag_plus                                         [4];
  logic                 window_flag                                      [2];
  logic                 window_flag_r                                    [2];
  logic                 flag_step                                        [5];
  logic                 flag_loaded                                      [2];
  txtag_t               tag_far;
  logic                 do_anchor;
  logic                 lag_far;
  logic                 stale_hold;
  logic                 do_emit;
  logic                 do_skip;
  logic                 use_prev;
  logic                 window_error;
  logic   [        1:0] omitted;
  logic   [        1:0] step;
  txtag_t               emit_tag;
  state_e               state_nxt;

  assign lag = lag_r;
  assign lag_far = lag > 2 || lag < -2;

  // A marked window holds only a re-anchor (a pending one, an anchor mark or
  // the run's own on a lag outside [-2, 2]) and leaves it for the first
  // unmarked window, so that no re-anchor takes its base from a slot off the
  // time line. Emission goes on through the mark, because without a break the
  // marked slots differ from their time line only by the delay's change over
  // less than half a sample. A switch slot still re-anchors, as it is never
  // marked itself.
  assign stale_hold = item_r && window_stale && !win_switch_r[CENTER] &&
      (anchor_req_r || win_anchor_r[CENTER] ||
       ((state_r == ST_RUN || (tags_ready_r && lag <= 0)) && lag_far));

  always_comb begin
    tag_plus[0] = tag_r;
    for (int k = 1; k < 4; k++) begin
      tag_plus[k] = advance(tag_r, 2'(k));
    end
    window_flag[0] = window_flag_r[0];
    window_flag[1] = window_flag_r[1];
  end

  always_comb begin
    do_anchor    = 1'b0;
    do_emit      = 1'b0;
    do_skip      = 1'b0;
    use_prev     = 1'b0;
    window_error = 1'b0;
    omitted      = 2'd0;
    step         = 2'd0;
    emit_tag     = tag_r;
    state_nxt    = state_r;

    if (item_r) begin
      if (stale_hold) begin
        // Held, a re-anchor follows on the first unmarked window
      end else if (anchor_req_r || win_switch_r[CENTER] || win_anchor_r[CENTER]) begin
        do_anchor = 1'b1;
        state_nxt = ST_WAIT;
      end else if (state_r == ST_RUN || (tags_ready_r && lag <= 0)) begin
        state_nxt = ST_RUN;
        if (lag_far) begin
          if (!win_anchor_r[CENTER-1]) begin
            do_anchor = 1'b1;
            state_nxt = ST_WAIT;
          end
        end else if (lag > 0) begin
          do_skip = 1'b1;
        end else if (lag == 0) begin
          do_emit = 1'b1;
          step    = 2'd1;
        end else if (lag == -1) begin
          do_emit = 1'b1;
          if (!window_flag[0]) begin
            omitted  = 2'd1;
            step     = 2'd2;
            emit_tag = tag_plus[1];
          end else begin
            use_prev = 1'b1;
            step     = 2'd1;
          end
        end else if (window_flag[0] && win_anchor_r[CENTER-1]) begin
          // An acquisition moves the loop correction a cycle ahead of its
          // anchor pulse, so the base just before the marked slot sees the
          // step. It waits for that re-anchor rather than drop a window sample
          // or re-anchor on its own.
        end else begin
          do_emit  = 1'b1;
          use_prev = 1'b1;
          step     = 2'd2;
          emit_tag = tag_plus[1];
          if (window_flag[0]) begin
            window_error = 1'b1;
          end else if (!window_flag[1]) begin
            omitted  = 2'd2;
            use_prev = 1'b0;
            step     = 2'd3;
            emit_tag = tag_plus[2];
          end else begin
            omitted = 2'd1;
          end
        end
      end
    end
  end

  // ANCHOR DIVIDER
  logic          div_done;
  txtag_t        tag_loaded;
  logic   [31:0] frame_loaded;  // next frame start, 2^16 samples

  cup_resamp_anchor_div u_anchor_div (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (do_anchor),
      .i_time       (win_time_r[CENTER]),
      .o_done       (div_done),
      .o_tag        (tag_loaded),
      .o_frame_start(frame_loaded)
  );

  // LAG REGISTER
  // The lag of the next cycle is formed for every step while the decision is
  // made, so that the decision only selects it. A subtract behind the step
  // would put two carry chains into the loop through next_index_r.
  assign ceil_next  = slot_valid_r ? win_ceil_r[CENTER-1] : win_ceil_r[CENTER];
  assign lag_anchor = index_t'(win_ceil_r[CENTER] + ANCHOR_LEAD - ceil_next);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      index_step[k] = next_index_r + INDEX_W'(k);
      lag_step[k]   = index_t'(next_index_r + INDEX_W'(k) - ceil_next);
    end
  end

  always_comb begin
    if (do_anchor) begin
      lag_nxt = lag_anchor;
    end else if (div_done) begin
      lag_nxt = lag_step[0];
    end else begin
      lag_nxt = lag_step[step];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_r <= index_t'('0 - ceil_next);
    end else begin
      lag_r <= lag_nxt;
    end
  end

  // WINDOW FLAGS
  // The flags of the next tag and of the one after it are found for every
  // step, and for the tag of a finished division, against the next window
  // limits while the decision is made. The decision then only selects them.
  assign tag_far = advance(tag_plus[3], 2'd1);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      flag_step[k] = in_window(tag_plus[k], win_start_nxt[0], win_end_nxt[0], win_start_nxt[1],
                               win_end_nxt[1]);
    end
    flag_step[4] =
        in_window(tag_far, win_start_nxt[0], win_end_nxt[0], win_start_nxt[1], win_end_nxt[1]);
    flag_loaded[0] =
        in_window(tag_loaded, win_start_nxt[0], win_end_nxt[0], win_start_nxt[1], win_end_nxt[1]);
    flag_loaded[1] = in_window(advance(tag_loaded, 2'd1), win_start_nxt[0], win_end_nxt[0],
                               win_start_nxt[1], win_end_nxt[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_flag_r[0] <= in_window(
          '0, win_start_nxt[0], win_end_nxt[0], win_start_nxt[1], win_end_nxt[1]
      );
      window_flag_r[1] <= in_window(
          advance('0, 2'd1), win_start_nxt[0], win_end_nxt[0], win_start_nxt[1], win_end_nxt[1]
      );
    end else if (do_anchor) begin
      window_flag_r[0] <= flag_step[0];
      window_flag_r[1] <= flag_step[1];
    end else if (div_done) begin
      window_flag_r[0] <= flag_loaded[0];
      window_flag_r[1] <= flag_loaded[1];
    end else begin
      window_flag_r[0] <= flag_step[3'(step)];
      window_flag_r[1] <= flag_step[3'(step)+3'd1];
    end
  end

  // DECISION REGISTERS
  txtag_t step_tag;

  always_comb begin
    case (step)
      2'd1:    step_tag = tag_plus[1];
      2'd2:    step_tag = tag_plus[2];
      2'd3:    step_tag = tag_plus[3];
      default: step_tag = tag_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r              <= ST_WAIT;
      anchor_req_r         <= 1'b1;
      tags_ready_r         <= 1'b0;
      disc_pending_r       <= 1'b0;
      next_index_r         <= '0;
      tag_r                <= '0;
      frame_start_r        <= '0;
      skip_count_r         <= '0;
      omit_count_r         <= '0;
      anchor_count_r       <= '0;
      window_error_count_r <= '0;
    end else begin
      state_r      <= state_nxt;
      anchor_req_r <= (anchor_req_r && !do_anchor) || restart || stale_hold;

      if (do_anchor) begin
        next_index_r   <= win_ceil_r[CENTER] + ANCHOR_LEAD;
        tags_ready_r   <= 1'b0;
        disc_pending_r <= 1'b1;
        anchor_count_r <= anchor_count_r + 1'b1;
      end else if (div_done) begin
        tags_ready_r  <= 1'b1;
        tag_r         <= tag_loaded;
        frame_start_r <= frame_loaded;
      end else begin
        next_index_r <= index_step[step];
        tag_r        <= step_tag;
        if (step_tag.frame != tag_r.frame) begin
          frame_start_r <= frame_start_r + FRAME_START_STEP;
        end
      end

      if (do_emit) begin
        disc_pending_r <= 1'b0;
      end
      skip_count_r         <= skip_count_r + count_t'(do_skip);
      omit_count_r         <= omit_count_r + count_t'(omitted);
      window_error_count_r <= window_error_count_r + count_t'(window_error);
    end
  end

  // A switch apply, a new epoch or a break spoils the prediction
  logic prediction_spoiled;

  assign prediction_spoiled = epoch_changed || i_sw_apply || switch_pending_r || restart;

  // EMISSION PIPELINE
  logic              emit_r                                                     [1:OUT_DELAY+1];
  logic              commit_r                                                   [1:OUT_DELAY+1];
  logic              disc_r                                                     [1:OUT_DELAY+1];
  txtag_t            emit_tag_r                                                 [1:OUT_DELAY+1];
  logic              use_prev_r;
  logic   [MU_W-1:0] mu_r;
  logic              last_gen_r;  // frame generation of the last emitted sample
  logic              first_of_frame;

  // The first emitted sample of a frame commits, also when a window error
  // dropped sample 0 of symbol 0.
  assign first_of_frame = emit_tag.frame[0] != last_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_gen_r <= 1'b0;
    end else if (do_emit) begin
      last_gen_r <= emit_tag.frame[0];
    end
  end

  always_ff @(posedge i_clk) begin
    mu_r <= win_mu_r[CENTER];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_prev_r <= 1'b0;
      for (int stage = 1; stage <= OUT_DELAY + 1; stage++) begin
        emit_r[stage]     <= 1'b0;
        commit_r[stage]   <= 1'b0;
        disc_r[stage]     <= 1'b0;
        emit_tag_r[stage] <= '0;
      end
    end else begin
      use_prev_r    <= use_prev;
      emit_r[1]     <= do_emit;
      commit_r[1]   <= do_emit && (first_of_frame || disc_pending_r || state_r == ST_WAIT);
      disc_r[1]     <= disc_pending_r || (state_r == ST_WAIT);
      emit_tag_r[1] <= emit_tag;
      for (int stage = 2; stage <= OUT_DELAY + 1; stage++) begin
        emit_r[stage]     <= emit_r[stage-1];
        commit_r[stage]   <= commit_r[stage-1];
        disc_r[stage]     <= disc_r[stage-1];
        emit_tag_r[stage] <= emit_tag_r[stage-1];
      end
    end
  end

  // RECEIVE TIME OF THE COMMITTED FRAME
  // The offset of the base slot that interpolates the committed sample, plus
  // the first TX index of its frame.
  logic    [T_W-1:0] commit_offset_r;
  logic    [   31:0] commit_start_r;  // 2^16 samples
  logic    [T_W-1:0] commit_sum;
  tstamp_t           commit_t_r;

  always_ff @(posedge i_clk) begin
    commit_offset_r <= use_prev ? win_offset_r[CENTER+1] : win_offset_r[CENTER];
    commit_start_r  <= (emit_tag.frame == tag_r.frame) ?
        frame_start_r - FRAME_START_STEP : frame_start_r;
  end

  cup_resamp_add64 #(
      .SUBTRACT(1'b0)
  ) u_commit_t (
      .i_clk(i_clk),
      .i_a  (commit_offset_r),
      .i_b  ({commit_start_r, 32'd0}),
      .o_sum(commit_sum)
  );

  always_ff @(posedge i_clk) begin
    if (commit_r[3]) begin
      commit_t_r <= commit_sum;
    end
  end

  // INTERPOLATOR
  cplx16_t farrow_window[TAPS];
  cplx16_t farrow_data;
  logic    unused_fcw;

  // The frequency words are not used here
  assign unused_fcw = ^{i_eslot.fcw, i_loop.fcw};

  always_comb begin
    for (int pos = 0; pos < TAPS; pos++) begin
      farrow_window[pos] = window_r[pos];
    end
  end

  cup_resamp_farrow #(
      .MU_W(MU_W)
  ) u_farrow (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_item    (item_r),
      .i_window  (farrow_window),
      .i_use_prev(use_prev_r),
      .i_mu      (mu_r),
      .o_data    (farrow_data)
  );

  // OUTPUTS
  always_comb begin
    o_txs               = '0;
    o_txs.valid         = emit_r[OUT_DELAY+1];
    o_txs.disc          = disc_r[OUT_DELAY+1];
    o_txs.data          = farrow_data;
    o_txs.tag.frame_gen = emit_tag_r[OUT_DELAY+1].frame[0];
    o_txs.tag.frame     = emit_tag_r[OUT_DELAY+1].frame;
    o_txs.tag.symbol    = emit_tag_r[OUT_DELAY+1].symbol;
    o_txs.sample        = emit_tag_r[OUT_DELAY+1].sample;
  end

  assign o_commit             = commit_r[OUT_DELAY+1];
  assign o_commit_gen         = emit_tag_r[OUT_DELAY+1].frame[0];
  assign o_commit_t           = commit_t_r;
  assign o_skip_count         = skip_count_r;
  assign o_omit_count         = omit_count_r;
  assign o_anchor_count       = anchor_count_r;
  assign o_window_error_count = window_error_count_r;

  // PREAMBLE PREDICTION
  // After a re-anchor the prediction names the first frame that starts at
  // most ACQ_WINDOW_MAX samples before the anchor slot, which is the frame of
  // the first sample m while m lies in its symbol 0 at PREDICT_REACH or
  // earlier. It stays on that frame until the decision leaves the frame's
  // preamble. Such a frame's path can still arrive after the slot anywhere in
  // the widest gate, and the head of its window before m is taken as zeros.
  logic        predict_own_r;  // the frame of tag_r
  logic        predict_next_r;  // the frame after tag_r is the first after the anchor
  logic        loaded_start;
  logic [31:0] predict_start;

  assign loaded_start  = tag_loaded.symbol == '0 && tag_loaded.sample <= PREDICT_REACH;
  assign predict_start = predict_own_r ? frame_start_r - FRAME_START_STEP : frame_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      predict_own_r  <= 1'b0;
      predict_next_r <= 1'b0;
    end else if (do_anchor) begin
      predict_own_r  <= 1'b0;
      predict_next_r <= 1'b0;
    end else if (div_done) begin
      predict_own_r  <= loaded_start;
      predict_next_r <= !loaded_start;
    end else if (step_tag.frame != tag_r.frame) begin
      predict_own_r  <= predict_next_r;
      predict_next_r <= 1'b0;
    end else if (step_tag.symbol != '0) begin
      predict_own_r <= 1'b0;
    end
  end

  cup_resamp_predict u_predict (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_eslot.slot.valid),
      .i_delay      (i_eslot.delay[47:16]),
      .i_delay_sum  (delay_sum),
      .i_tx_sample  (tx_time[T_FRAC_W+:LEAD_W]),
      .i_epoch      (epoch_r),
      .i_frame_start(predict_start),
      .i_anchor     (do_anchor),
      .i_anchor_done(div_done),
      .i_spoiled    (prediction_spoiled),
      .o_preamble_t (o_preamble_t),
      .o_valid      (o_preamble_valid)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_flags_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_flag_r[0] == in_window(
      tag_r, win_start_r[0], win_end_r[0], win_start_r[1], win_end_r[1]
  ) && window_flag_r[1] == in_window(
      tag_plus[1], win_start_r[0], win_end_r[0], win_start_r[1], win_end_r[1]
  ));
  a_lag_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_r |-> lag_r == index_t'(next_index_r - win_ceil_r[CENTER]));
  a_run_has_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_RUN |-> tags_ready_r);
  a_lead_covers_division :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_r && !anchor_req_r && state_r == ST_WAIT && !tags_ready_r |-> lag > 0);
  a_valid_after_division :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_preamble_valid |-> tags_ready_r);
  a_no_item_on_break :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |=> !item_r);
  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({do_anchor, do_emit, do_skip}));
  a_commit_with_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> o_txs.valid);
  a_switch_anchors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_r && win_switch_r[CENTER] |-> do_anchor);
  a_disc_commits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_txs.valid && o_txs.disc |-> o_commit);
  a_sample_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_txs.valid |-> o_txs.sample < SAMPLE_IDX_W'(SYM_LEN));
  logic commit_in_flight;

  always_comb begin
    commit_in_flight = 1'b0;
    for (int stage = 2; stage <= OUT_DELAY + 1; stage++) begin
      commit_in_flight = commit_in_flight || commit_r[stage];
    end
  end

  // The commit time register is held from its load until the sample leaves
  a_commit_t_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r[1] |-> !commit_in_flight);
  a_no_update_in_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loop.update && switch_pending_r |-> i_loop.delay == '0);
  // Nothing is anchored on a marked window but a switch slot
  a_mark_not_anchored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_r && window_stale && !win_switch_r[CENTER] |-> !do_anchor);
  // A mark alone keeps the run going
  a_mark_keeps_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      item_r && window_stale && state_r == ST_RUN && !anchor_req_r && !win_anchor_r[CENTER] &&
      !win_switch_r[CENTER] && !lag_far && !restart |=> state_r == ST_RUN && !anchor_req_r);

  // The first prediction after a division names the first frame that starts
  // at most ACQ_WINDOW_MAX samples before the anchor slot
  localparam logic signed [T_W-1:0] REACH_LATE = T_W'(ACQ_WINDOW_MAX) <<< T_FRAC_W;
  localparam logic signed [T_W-1:0] REACH_EARLY = -(T_W'(FRAME_LEN - ACQ_WINDOW_MAX) <<< T_FRAC_W);
  logic        [T_W-1:0] anchor_time_r;
  logic signed [T_W-1:0] predict_lead;

  always_ff @(posedge i_clk) begin
    if (do_anchor) begin
      anchor_time_r <= win_time_r[CENTER];
    end
  end

  assign predict_lead = anchor_time_r - {predict_start, 32'd0};

  a_prediction_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_done && !do_anchor |=> predict_lead <= REACH_LATE && predict_lead > REACH_EARLY);

  // A window sample is dropped only with a window error
  a_window_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      do_emit && omitted != 2'd0 |-> !window_flag[0]);
`endif

endmodule
