// Formal and simulation checks of the switch table and the receiver-mode machine.
module fv_switch
  import cup_pkg::*;
#(
    parameter bit TABLE_CHECKS = 1'b1,  // 0 where the table is cut from the proof
    parameter bit FIRST_CMD    = 1'b0   // commands only in the first cycle after a reset
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_enable,
    input logic            i_acq_bypass,
    input logic            i_comb_init,
    input tstamp_t         i_t_start,           // T of the first cycle
    input logic     [18:0] i_t_step,            // T step of every later cycle, not zero
    input sw_cfg_t         i_cfg,
    input eph_seg_t        i_eph_seg,
    input sw_cmd_t         i_cmd,
    input logic            i_acq_applied,
    input logic            i_lol,
    input logic            i_frame_start,
    input logic     [15:0] i_holdover_timeout,
    input logic            i_load,              // request an epoch load
    input tstamp_t         i_load_value         // T that the load gives
);

  localparam int unsigned INDEX_W = $clog2(SW_ENTRIES);
  localparam int unsigned SYNC_FRAMES = 3;
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam tstamp_t FRAME_Q = tstamp_t'(FRAME_LEN) << T_FRAC_W;

  typedef logic [SW_ENTRIES-1:0] mask_t;
  typedef logic [INDEX_W-1:0] index_t;

  tstamp_t    t;
  logic       rst_n;
  logic       load_ahead;
  tstamp_t    load_value_r;
  mode_e      mode;
  logic       anchor;
  logic       ev_mode;
  logic       mark;
  logic       sw_load;
  eph_seg_t   sw_seg;
  sw_apply_t  apply;
  sw_status_t status;
  sw_ev_t     ev;

  cup_switch u_switch (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_enable          (i_enable),
      .i_acq_bypass      (i_acq_bypass),
      .i_comb_init       (i_comb_init),
      .i_t               (t),
      .i_load_ahead      (load_ahead),
      .i_load_t          (load_value_r),
      .i_cfg             (i_cfg),
      .i_eph_seg         (i_eph_seg),
      .i_cmd             (i_cmd),
      .i_acq             ('0),
      .i_acq_applied     (i_acq_applied),
      .i_lol             (i_lol),
      .i_frame_start     (i_frame_start),
      .i_holdover_timeout(i_holdover_timeout),
      .o_mode            (mode),
      .o_anchor          (anchor),
      .o_ev_mode         (ev_mode),
      .o_mark            (mark),
      .o_sw_load         (sw_load),
      .o_sw_seg          (sw_seg),
      .o_apply           (apply),
      .o_status          (status),
      .o_ev              (ev)
  );

  function automatic index_t lowest(mask_t mask);
    index_t index = '0;
    for (int e = SW_ENTRIES - 1; e >= 0; e--) begin
      if (mask[e]) index = index_t'(e);
    end
    return index;
  endfunction

  function automatic logic one_or_none(mask_t mask);
    return (mask & (mask - 1'b1)) == '0;
  endfunction

  // TABLE MODEL
  // Armed entries, their fields and the ARM in judgement. The lead of an ARM
  // is measured from T of the cycle before its pulse, which is the cycle of
  // the register write. An armed entry marks in the first cycle whose T has
  // reached its time.
  tstamp_t       t_r;
  mask_t         armed_r;
  sw_cfg_t       entry_cfg_r                       [SW_ENTRIES];
  coef_t   [3:0] entry_doppler_r                   [SW_ENTRIES];
  coef_t   [3:0] entry_delay_r                     [SW_ENTRIES];
  logic          judge_r;  // ARM of the last cycle
  sw_cfg_t       judge_cfg_r;
  coef_t   [3:0] judge_doppler_r;
  coef_t   [3:0] judge_delay_r;
  logic          judge_late_r;
  logic          judge_check_r;
  logic          judge_short_r;
  logic          judge_taken;
  logic          late;
  mask_t         conflict;
  logic          full;
  logic          accept;
  index_t        free_index;
  mask_t         due;
  index_t        due_index;
  logic          model_mark;
  mask_t         cancel_request;
  mask_t         cancelled;
  mask_t         satellite;
  logic          load_now_r;
  logic          load_now_q;
  mask_t         fresh_r;
  mask_t         passed;
  mask_t         gone_late;

  always_comb begin
    for (int e = 0; e < SW_ENTRIES; e++) begin
      conflict[e] = armed_r[e] &&
          ($signed(judge_cfg_r.apply_time - entry_cfg_r[e].apply_time) < $signed(FRAME_Q)) &&
          ($signed(judge_cfg_r.apply_time - entry_cfg_r[e].apply_time) > -$signed(FRAME_Q));
      satellite[e] = entry_cfg_r[e].satellite;
      if (load_now_r) begin
        due[e] = rst_n && armed_r[e] && !fresh_r[e] && (t == entry_cfg_r[e].apply_time);
      end else begin
        due[e] = rst_n && armed_r[e] && ($signed(t - entry_cfg_r[e].apply_time) >= 0);
      end
      passed[e] = rst_n && load_now_r && armed_r[e] &&
          (fresh_r[e] || ($signed(entry_cfg_r[e].apply_time - t) < 0));
    end
  end

  // An ARM pulsed while a load is announced or in the load cycle must lead
  // the loaded T too. Judged in or after the load cycle it is late itself,
  // judged before it the load rejects its entry (fresh).
  assign judge_taken = load_now_r || load_now_q;
  assign late = judge_late_r || (judge_check_r && judge_short_r && judge_taken);
  assign full = armed_r == '1;
  assign accept = judge_r && !late && (conflict == '0) && !full;
  assign free_index = lowest(~armed_r);
  assign due_index = lowest(due);
  assign model_mark = due != '0;

  always_comb begin
    cancel_request = '0;
    if (i_cmd.cancel) cancel_request[i_cmd.cancel_index] = 1'b1;
    if (i_cmd.clear_all) cancel_request = '1;
  end

  assign cancelled = cancel_request & armed_r & ~due;
  assign gone_late = passed & ~cancelled;

  // CANCEL AND FILL
  // An ARM fills its entry one cycle after its pulse, so a CANCEL with no
  // command in the cycle before never meets a fill and leaves its entries free
  logic  cmd_r;
  logic  cancel_spaced_r;
  mask_t cancel_request_r;

  always_ff @(posedge i_clk) begin
    cmd_r            <= i_cmd.arm || i_cmd.cancel || i_cmd.clear_all;
    cancel_spaced_r  <= rst_n && (cancel_request != '0) && !cmd_r;
    cancel_request_r <= cancel_request;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      armed_r <= '0;
      judge_r <= 1'b0;
      fresh_r <= '0;
    end else begin
      armed_r <= armed_r & ~cancelled & ~due & ~gone_late;
      if (accept) armed_r[free_index] <= 1'b1;
      judge_r <= i_cmd.arm;
      if (load_now_r) fresh_r <= '0;
      if (accept) fresh_r[free_index] <= judge_check_r && judge_short_r && !judge_taken;
    end
  end

  // T that the load gives, known from the first announced cycle
  tstamp_t load_t;

  assign load_t = load_ahead ? load_value_r : t;

  always_ff @(posedge i_clk) begin
    judge_cfg_r     <= i_cfg;
    judge_doppler_r <= i_eph_seg.doppler;
    judge_delay_r   <= i_eph_seg.delay;
    judge_late_r    <= $signed(i_cfg.apply_time - t_r) < $signed(LEAD_Q);
    judge_check_r   <= load_ahead || load_now_r;
    judge_short_r   <= $signed(i_cfg.apply_time - load_t) < $signed(LEAD_Q);
    if (accept) begin
      entry_cfg_r[free_index]     <= judge_cfg_r;
      entry_doppler_r[free_index] <= judge_doppler_r;
      entry_delay_r[free_index]   <= judge_delay_r;
    end
  end

  // EXPECTED OUTPUTS
  sw_cfg_t              due_cfg;
  logic                 exp_load_r;
  eph_seg_t             exp_seg_r;
  sw_apply_t            exp_apply_r;
  sw_ev_t               exp_ev_r;
  sw_status_t           exp_status_r;

  logic       [CNT_W:0] rejected_sum;

  assign due_cfg = entry_cfg_r[due_index];
  assign rejected_sum = {1'b0, exp_status_r.rejected_count} + (CNT_W + 1)'($countones(
      gone_late
  )) + (CNT_W + 1)'(judge_r && !accept);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      exp_load_r            <= 1'b0;
      exp_seg_r             <= '0;
      exp_apply_r           <= '0;
      exp_ev_r              <= '0;
      exp_ev_r.discarded    <= (armed_r & satellite) != '0;
      exp_ev_r.discard_mask <= armed_r & satellite;
      exp_status_r          <= '0;
    end else begin
      exp_apply_r           <= '0;
      exp_apply_r.apply     <= model_mark;
      exp_apply_r.new_epoch <= due_cfg.new_epoch;
      exp_apply_r.tx_epoch  <= due_cfg.tx_epoch;
      exp_apply_r.new_root  <= due_cfg.new_root;
      exp_apply_r.zc_root   <= due_cfg.zc_root;
      if (model_mark) exp_load_r <= due_cfg.satellite;
      if (model_mark && due_cfg.satellite) begin
        exp_seg_r.start   <= due_cfg.apply_time;
        exp_seg_r.doppler <= entry_doppler_r[due_index];
        exp_seg_r.delay   <= entry_delay_r[due_index];
      end

      exp_ev_r <= '0;
      exp_ev_r.applied <= model_mark;
      exp_ev_r.applied_index <= due_index;
      exp_ev_r.rejected <= (judge_r && !accept) || (gone_late != '0);
      exp_ev_r.reject_reason <= {
        judge_r && full, judge_r && (conflict != '0), (judge_r && late) || (gone_late != '0)
      };
      exp_ev_r.reject_mask <= gone_late;
      exp_ev_r.cancelled <= cancelled != '0;
      exp_ev_r.cancel_mask <= cancelled;
      exp_ev_r.discarded <= ((cancelled | gone_late) & satellite) != '0;
      exp_ev_r.discard_mask <= (cancelled | gone_late) & satellite;

      exp_status_r.armed <= (armed_r & ~cancelled & ~due & ~gone_late) |
          (accept ? mask_t'(1) << free_index : '0);
      if (judge_r) begin
        exp_status_r.last_index    <= accept ? free_index : lowest(conflict);
        exp_status_r.last_rejected <= !accept;
        exp_status_r.last_late     <= late;
        exp_status_r.last_conflict <= conflict != '0;
      end
      if (model_mark && (exp_status_r.applied_count != '1)) begin
        exp_status_r.applied_count <= exp_status_r.applied_count + 1'b1;
      end
      exp_status_r.rejected_count <= rejected_sum[CNT_W] ? '1 : rejected_sum[CNT_W-1:0];
    end
  end

  // MODE MODEL
  // Frame starts seen in SYNC and in the current HOLDOVER episode
  logic [1:0] sync_starts_r;
  logic       timeout_seen_r;

  always_ff @(posedge i_clk) begin
    if (mode != MODE_SYNC) begin
      sync_starts_r <= '0;
    end else if (i_frame_start && (sync_starts_r != 2'd3)) begin
      sync_starts_r <= sync_starts_r + 1'b1;
    end
  end

  // A frame start counts for the mode of its own cycle, so the one in the
  // cycle that leaves HOLDOVER still counts towards the timeout
  logic [15:0] holdover_starts_r;
  logic [16:0] holdover_starts_next;
  logic        model_fired_r;
  logic        timeout_due;
  logic        timeout_due_r;

  assign holdover_starts_next = {1'b0, holdover_starts_r} + 17'(holdover_starts_r != '1);
  assign timeout_due = rst_n && (mode == MODE_HOLDOVER) && i_frame_start && !model_fired_r &&
      (i_holdover_timeout != '0) && (holdover_starts_next[15:0] >= i_holdover_timeout);

  always_ff @(posedge i_clk) begin
    if (!rst_n || (mode != MODE_HOLDOVER)) begin
      holdover_starts_r <= '0;
      model_fired_r     <= 1'b0;
    end else begin
      if (i_frame_start) holdover_starts_r <= holdover_starts_next[15:0];
      if (timeout_due) model_fired_r <= 1'b1;
    end
    timeout_due_r <= timeout_due;
  end

  // HISTORY
  logic      run_r;  // last cycle out of reset
  mode_e     mode_r;
  logic      enable_r;
  logic      bypass_r;
  logic      comb_init_r;
  logic      acq_applied_r;
  logic      lol_r;
  logic      sync_expire_r;
  logic      apply_r;
  logic      mark_r;
  mask_t     armed_seen_r;
  mode_e     mode_expected;
  logic      changed;
  logic      mode_right;
  mask_t     applied_gone;
  mask_t     applied_mask;
  sw_apply_t apply_fields;
  sw_apply_t exp_fields;
  logic      events_right;

  always_ff @(posedge i_clk) begin
    run_r         <= rst_n;
    mode_r        <= mode;
    enable_r      <= i_enable;
    bypass_r      <= i_acq_bypass;
    comb_init_r   <= i_comb_init;
    acq_applied_r <= i_acq_applied;
    lol_r         <= i_lol;
    sync_expire_r <= i_frame_start && (sync_starts_r == 2'(SYNC_FRAMES - 1));
    apply_r       <= apply.apply;
    mark_r        <= mark;
    t_r           <= t;
    armed_seen_r  <= status.armed;
    if (!run_r || (mode_r != MODE_HOLDOVER)) begin
      timeout_seen_r <= 1'b0;
    end else if (ev.holdover_timeout) begin
      timeout_seen_r <= 1'b1;
    end
  end

  // Mode after the last cycle, by the priority disable, apply, mode rows.
  // A comb init that meets the SYNC expiry wins.
  always_comb begin
    mode_expected = mode_r;
    if (!run_r || !enable_r) begin
      mode_expected = MODE_DISABLED;
    end else if (apply_r) begin
      mode_expected = MODE_ACQUIRE;
    end else begin
      case (mode_r)
        MODE_DISABLED: mode_expected = bypass_r ? MODE_SYNC : MODE_ACQUIRE;
        MODE_ACQUIRE, MODE_HOLDOVER: if (acq_applied_r) mode_expected = MODE_SYNC;
        MODE_SYNC: begin
          if (comb_init_r) mode_expected = MODE_TRACK;
          else if (sync_expire_r) mode_expected = MODE_ACQUIRE;
        end
        MODE_TRACK: if (lol_r) mode_expected = MODE_HOLDOVER;
        default: ;
      endcase
    end
  end

  assign changed = run_r && (mode != mode_r);
  assign mode_right = mode == mode_expected;

  // Entries that left the table other than by a cancel
  assign applied_gone = armed_seen_r & ~status.armed & ~ev.cancel_mask &
      ~(ev.rejected ? ev.reject_mask : '0);
  assign applied_mask = apply.apply ? mask_t'(1) << ev.applied_index : '0;

  assign events_right = (ev.applied == exp_ev_r.applied) &&
      (!ev.applied || (ev.applied_index == exp_ev_r.applied_index)) &&
      (ev.rejected == exp_ev_r.rejected) &&
      (!ev.rejected || (ev.reject_reason == exp_ev_r.reject_reason)) &&
      (!ev.rejected || (ev.reject_mask == exp_ev_r.reject_mask)) &&
      (ev.cancelled == exp_ev_r.cancelled) && (ev.cancel_mask == exp_ev_r.cancel_mask) &&
      (ev.discarded == exp_ev_r.discarded) && (ev.discard_mask == exp_ev_r.discard_mask);

  always_comb begin
    apply_fields       = apply;
    apply_fields.apply = 1'b0;
    exp_fields         = exp_apply_r;
    exp_fields.apply   = 1'b0;
  end

  // PROPERTIES
  // Checks start in the fourth cycle, after a reset cycle has set the
  // design and the model alike. Events of the first reset cycle come from
  // the start state, which the two do not share.
  logic [2:0] boot_r = 3'b111;
  logic       booting;

  always_ff @(posedge i_clk) begin
    boot_r <= boot_r >> 1;
  end

  assign booting = boot_r != '0;

  // TIME BASE
  // T rises by less than 2^19 units a cycle, where the switch note promises
  // an exact mark, or takes an epoch load. A load is announced in the three
  // cycles before T takes its value and loads are at least eight cycles
  // apart. A reset may begin or end anywhere, also inside an announcement.
  // The register file passes no switch command in the first cycle after the
  // datapath reset, and most runs keep to that. The FIRST_CMD run gives
  // commands only in that cycle, which the unit must judge as well.
  logic [1:0] load_count_r;  // announced cycles left
  logic [2:0] load_gap_r;
  logic       load_start;

  assign load_start = i_load && !boot_r[2] && (load_count_r == '0) && (load_gap_r == '0);
  assign load_ahead = !boot_r[2] && (load_count_r != '0);
  assign rst_n = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (boot_r[2]) begin
      load_count_r <= '0;
      load_gap_r   <= '0;
      load_now_r   <= 1'b0;
    end else begin
      load_now_r <= load_count_r == 2'd1;
      if (load_start) begin
        load_count_r <= 2'd3;
        load_gap_r   <= '1;
      end else begin
        if (load_count_r != '0) load_count_r <= load_count_r - 1'b1;
        if (load_gap_r != '0) load_gap_r <= load_gap_r - 1'b1;
      end
    end
    load_now_q <= load_now_r;
    if (load_start) load_value_r <= i_load_value;
  end

  always_ff @(posedge i_clk) begin
    if (!boot_r[2] && (load_count_r == 2'd1)) begin
      t <= load_value_r;
    end else begin
      t <= (boot_r[2] ? i_t_start : t) + tstamp_t'(i_t_step);
    end
  end

`ifdef FORMAL
  // Commands come out of reset. The staging registers read zero outside an
  // ARM, and T and the switch times stay below 2^40 units, both to keep the
  // proof short.
  always_comb begin
    if (boot_r[2]) assume (!i_rst_n && (i_t_start == t) && (t[63:40] == '0));
    assume (i_t_step != '0);
    assume (rst_n || (i_cmd == '0));
    assume ((run_r != FIRST_CMD) || (i_cmd == '0));
    assume (i_cmd.arm || ((i_cfg == '0) && (i_eph_seg == '0)));
    assume (i_cfg.apply_time[63:40] == '0);
    assume (i_load_value[63:40] == '0);
  end

  p_mode_legal :
  assert property (@(posedge i_clk) booting || (mode == MODE_DISABLED) ||
      (mode == MODE_ACQUIRE) || (mode == MODE_SYNC) || (mode == MODE_TRACK) ||
      (mode == MODE_HOLDOVER));
  p_next_mode :
  assert property (@(posedge i_clk) booting || mode_right);
  p_event :
  assert property (@(posedge i_clk) booting || (ev_mode == changed));
  p_anchor :
  assert property (@(posedge i_clk) booting || (anchor == (changed && (mode == MODE_SYNC))));
  p_lock_lost :
  assert property (@(posedge i_clk) booting ||
      (ev.lock_lost == (changed && (mode_r == MODE_TRACK) && (mode == MODE_HOLDOVER))));
  p_timeout :
  assert property (@(posedge i_clk) booting || !ev.holdover_timeout ||
      (run_r && (mode_r == MODE_HOLDOVER) && !timeout_seen_r));
  p_timeout_exact :
  assert property (@(posedge i_clk) booting || (ev.holdover_timeout == timeout_due_r));

  p_cancel_frees :
  assert property (@(posedge i_clk) booting || !cancel_spaced_r ||
      ((status.armed & cancel_request_r) == '0));

  if (FIRST_CMD) begin : g_first_cover
    // Every ARM of this run comes in the first cycle after a reset
    c_first_late :
    cover property (@(posedge i_clk) !booting && judge_r && late && !judge_late_r);
    c_first_fresh :
    cover property (@(posedge i_clk) !booting && ((gone_late & fresh_r) != '0));
  end else begin : g_cover
    c_track :
    cover property (@(posedge i_clk) !booting && changed && (mode == MODE_TRACK));
    c_holdover_sync :
    cover property (@(posedge i_clk) !booting && changed && (mode_r == MODE_HOLDOVER) &&
        (mode == MODE_SYNC));
    c_timeout_leaving :
    cover property (@(posedge i_clk) !booting && ev.holdover_timeout && (mode == MODE_SYNC));
    c_reset_announced :
    cover property (@(posedge i_clk) !booting && !run_r && rst_n && load_ahead);
  end

  if (TABLE_CHECKS) begin : g_table
    p_armed :
    assert property (@(posedge i_clk) booting || (status.armed == armed_r));
    p_mark :
    assert property (@(posedge i_clk) booting || (mark == model_mark));
    p_apply_after_mark :
    assert property (@(posedge i_clk) booting || (apply.apply == mark_r));
    p_one_apply :
    assert property (@(posedge i_clk) booting || !run_r || (one_or_none(
        applied_gone
    ) && (applied_gone == applied_mask)));
    p_apply_fields :
    assert property (@(posedge i_clk) booting || !apply.apply || (apply_fields == exp_fields));
    p_load :
    assert property (@(posedge i_clk) booting || ((sw_load == exp_load_r) && (sw_seg == exp_seg_r)));
    p_events :
    assert property (@(posedge i_clk) booting || events_right);
    p_status :
    assert property (@(posedge i_clk) booting || (status == exp_status_r));

    if (!FIRST_CMD) begin : g_table_cover
      c_apply_satellite :
      cover property (@(posedge i_clk) !booting && run_r && apply.apply && sw_load);
      c_reject_all :
      cover property (@(posedge i_clk) !booting && ev.rejected && (ev.reject_reason == 3'b111));
      c_cancel_satellite :
      cover property (@(posedge i_clk) !booting && run_r && ev.discarded);
      c_reset_discard :
      cover property (@(posedge i_clk) !booting && !run_r && ev.discarded);
      c_load_fresh :
      cover property (@(posedge i_clk) !booting && ((gone_late & fresh_r) != '0));
      c_load_late_arm :
      cover property (@(posedge i_clk) !booting && judge_r && late && !judge_late_r);
      c_load_mark :
      cover property (@(posedge i_clk) !booting && load_now_r && model_mark);
    end
  end
`else
  p_mode_legal :
  assert property (@(posedge i_clk) disable iff (booting || !rst_n)
      mode inside {MODE_DISABLED, MODE_ACQUIRE, MODE_SYNC, MODE_TRACK, MODE_HOLDOVER});
  p_next_mode :
  assert property (@(posedge i_clk) disable iff (booting) 1'b1 |=> mode_right);
  p_event :
  assert property (@(posedge i_clk) disable iff (booting) 1'b1 |=> ev_mode == ($past(
      rst_n
  ) && mode != $past(
      mode
  )));
  p_anchor :
  assert property (@(posedge i_clk) disable iff (booting) anchor |-> $past(
      rst_n
  ) && mode == MODE_SYNC && $past(
      mode
  ) != MODE_SYNC);
  p_anchor_entry :
  assert property (@(posedge i_clk) disable iff (booting) $past(
      rst_n
  ) && mode == MODE_SYNC && $past(
      mode
  ) != MODE_SYNC |-> anchor);
  p_lock_lost :
  assert property (@(posedge i_clk) disable iff (booting) 1'b1 |=> ev.lock_lost == ($past(
      rst_n
  ) && $past(
      mode
  ) == MODE_TRACK && mode == MODE_HOLDOVER));
  p_timeout :
  assert property (@(posedge i_clk) disable iff (booting) ev.holdover_timeout |-> $past(
      rst_n
  ) && $past(
      mode
  ) == MODE_HOLDOVER && !timeout_seen_r);
  p_timeout_exact :
  assert property (@(posedge i_clk) disable iff (booting) ev.holdover_timeout == timeout_due_r);

  p_cancel_frees :
  assert property (@(posedge i_clk) disable iff (booting)
      cancel_spaced_r |-> (status.armed & cancel_request_r) == '0);

  if (TABLE_CHECKS) begin : g_table
    p_armed :
    assert property (@(posedge i_clk) disable iff (booting) status.armed == armed_r);
    p_mark :
    assert property (@(posedge i_clk) disable iff (booting) mark == model_mark);
    p_apply_after_mark :
    assert property (@(posedge i_clk) disable iff (booting) mark |=> apply.apply);
    p_apply_needs_mark :
    assert property (@(posedge i_clk) disable iff (booting) apply.apply |-> $past(mark));
    p_one_apply :
    assert property (@(posedge i_clk) disable iff (booting) rst_n |=> $onehot0(
        applied_gone
    ) && applied_gone == applied_mask);
    p_apply_fields :
    assert property (@(posedge i_clk) disable iff (booting) apply.apply |-> apply_fields == exp_fields);
    p_load :
    assert property (@(posedge i_clk) disable iff (booting)
        sw_load == exp_load_r && sw_seg == exp_seg_r);
    p_events :
    assert property (@(posedge i_clk) disable iff (booting) events_right);
    p_status :
    assert property (@(posedge i_clk) disable iff (booting) status == exp_status_r);
  end
`endif

endmodule
