// Formal and simulation checks of the shared switch table and the chains' receiver-mode machines.
module fv_switch
  import cup_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2,
    parameter bit TABLE_CHECKS = 1'b1,  // 0 where the table is cut from the proof
    parameter bit FIRST_CMD = 1'b0  // commands only in the first cycle after a chain reset
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [RX_CHAINS-1:0] i_chain_clear,
    input logic [RX_CHAINS-1:0] i_enable,
    input logic [RX_CHAINS-1:0] i_acq_bypass,
    input logic [RX_CHAINS-1:0] i_comb_init,
    input tstamp_t i_t_start,  // T of the first cycle
    input logic [18:0] i_t_step,  // T step of every later cycle, not zero
    input sw_cfg_t i_cfg,
    input eph_seg_t i_eph_seg,
    input sw_cmd_t i_cmd,
    input logic [RX_CHAINS-1:0] i_acq_applied,
    input logic [RX_CHAINS-1:0] i_lol,
    input logic [RX_CHAINS-1:0] i_frame_start,
    input logic [RX_CHAINS-1:0][15:0] i_holdover_timeout,
    input logic i_load,  // request an epoch load
    input tstamp_t i_load_value  // T that the load gives
);

  localparam int unsigned ENTRIES = SW_ENTRIES_PER_CHAIN * RX_CHAINS;
  localparam int unsigned SYNC_FRAMES = 3;
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam tstamp_t FRAME_Q = tstamp_t'(FRAME_LEN) << T_FRAC_W;

  typedef logic [ENTRIES-1:0] mask_t;
  typedef logic [SW_INDEX_W-1:0] index_t;

  tstamp_t                                    t;
  logic                                       rst_n;
  logic                                       load_ahead;
  tstamp_t                                    load_value_r;
  mode_e      [RX_CHAINS-1:0]                 mode;
  logic       [RX_CHAINS-1:0]                 anchor;
  logic       [RX_CHAINS-1:0]                 ev_mode;
  logic       [RX_CHAINS-1:0]                 lock_lost;
  logic       [RX_CHAINS-1:0]                 holdover_timeout;
  logic       [RX_CHAINS-1:0]                 mark;
  logic       [RX_CHAINS-1:0][SW_INDEX_W-1:0] mark_index;
  logic       [RX_CHAINS-1:0]                 sw_load;
  eph_seg_t   [RX_CHAINS-1:0]                 sw_seg;
  sw_apply_t  [RX_CHAINS-1:0]                 apply;
  handover_t                                  handover;
  logic       [RX_CHAINS-1:0]                 applied;
  logic       [RX_CHAINS-1:0][SW_INDEX_W-1:0] applied_index;
  sw_status_t                                 status;
  sw_ev_t                                     ev;

  cup_switch #(
      .RX_CHAINS(RX_CHAINS)
  ) u_switch (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_chain_clear     (i_chain_clear),
      .i_t               (t),
      .i_load_ahead      (load_ahead),
      .i_load_t          (load_value_r),
      .i_cfg             (i_cfg),
      .i_eph_seg         (i_eph_seg),
      .i_cmd             (i_cmd),
      .o_mark            (mark),
      .o_mark_index      (mark_index),
      .o_sw_load         (sw_load),
      .o_sw_seg          (sw_seg),
      .o_apply           (apply),
      .o_handover        (handover),
      .o_ev_applied      (applied),
      .o_ev_applied_index(applied_index),
      .o_status          (status),
      .o_ev              (ev)
  );

  // The chain holds its mode machine in reset while its datapath reset is in effect
  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_mode
    cup_switch_mode u_mode (
        .i_clk                (i_clk),
        .i_rst_n              (rst_n && !i_chain_clear[c]),
        .i_enable             (i_enable[c]),
        .i_acq_bypass         (i_acq_bypass[c]),
        .i_comb_init          (i_comb_init[c]),
        .i_acq_applied        (i_acq_applied[c]),
        .i_lol                (i_lol[c]),
        .i_frame_start        (i_frame_start[c]),
        .i_holdover_timeout   (i_holdover_timeout[c]),
        .i_apply              (apply[c].apply),
        .o_mode               (mode[c]),
        .o_anchor             (anchor[c]),
        .o_ev_mode            (ev_mode[c]),
        .o_ev_lock_lost       (lock_lost[c]),
        .o_ev_holdover_timeout(holdover_timeout[c])
    );
  end

  function automatic index_t lowest(mask_t mask);
    index_t index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (mask[e]) index = index_t'(e);
    end
    return index;
  endfunction

  function automatic logic one_or_none(mask_t mask);
    return (mask & (mask - 1'b1)) == '0;
  endfunction

  function automatic logic [SW_ENTRIES-1:0] widen(mask_t mask);
    logic [SW_ENTRIES-1:0] wide = '0;
    wide[ENTRIES-1:0] = mask;
    return wide;
  endfunction

  // TABLE MODEL
  // Armed entries, their fields and the ARM in judgement. The lead of an ARM
  // is measured from T of the cycle before its pulse, which is the cycle of
  // the register write. An armed entry applies in the first cycle whose T
  // has reached its time, unless it is a BEAM or SATELLITE entry of a chain
  // whose datapath reset is in effect, which clears it instead.
  tstamp_t                  t_r;
  mask_t                    armed_r;
  sw_cfg_t                  entry_cfg_r                       [  ENTRIES];
  coef_t   [           3:0] entry_doppler_r                   [  ENTRIES];
  coef_t   [           3:0] entry_delay_r                     [  ENTRIES];
  logic                     judge_r;  // ARM of the last cycle
  sw_cfg_t                  judge_cfg_r;
  coef_t   [           3:0] judge_doppler_r;
  coef_t   [           3:0] judge_delay_r;
  logic                     judge_late_r;
  logic                     judge_check_r;
  logic                     judge_short_r;
  logic                     judge_taken;
  logic                     late;
  mask_t                    conflict;
  logic                     full;
  logic                     absent;
  logic                     accept;
  index_t                   free_index;
  mask_t                    due;
  mask_t                    cancel_request;
  mask_t                    cancelled;
  mask_t                    cleared;
  mask_t                    satellite;
  mask_t                    handover_entry;
  mask_t                    chain_entry                       [RX_CHAINS];
  logic                     load_now_r;
  logic                     load_now_q;
  mask_t                    fresh_r;
  mask_t                    passed;
  mask_t                    gone_late;
  logic    [MAX_CHAINS-1:0] clear_wide;

  always_comb begin
    clear_wide                = '0;
    clear_wide[RX_CHAINS-1:0] = i_chain_clear;
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      satellite[e] = entry_cfg_r[e].kind == SW_SATELLITE;
      handover_entry[e] = entry_cfg_r[e].kind == SW_HANDOVER;
      for (int c = 0; c < RX_CHAINS; c++) chain_entry[c][e] = entry_cfg_r[e].chain == chain_t'(c);
      conflict[e] = armed_r[e] &&
          ((judge_cfg_r.chain == entry_cfg_r[e].chain) ||
           ((judge_cfg_r.kind == SW_HANDOVER) && handover_entry[e])) &&
          ($signed(judge_cfg_r.apply_time - entry_cfg_r[e].apply_time) < $signed(FRAME_Q)) &&
          ($signed(judge_cfg_r.apply_time - entry_cfg_r[e].apply_time) > -$signed(FRAME_Q));
      cleared[e] = rst_n && armed_r[e] && !handover_entry[e] && clear_wide[entry_cfg_r[e].chain] &&
          !cancel_request[e];
      if (load_now_r) begin
        due[e] = rst_n && armed_r[e] && !fresh_r[e] && (t == entry_cfg_r[e].apply_time);
      end else begin
        due[e] = rst_n && armed_r[e] && ($signed(t - entry_cfg_r[e].apply_time) >= 0);
      end
      if (!handover_entry[e] && clear_wide[entry_cfg_r[e].chain]) due[e] = 1'b0;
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
  assign absent = int'(judge_cfg_r.chain) >= int'(RX_CHAINS);
  assign accept = judge_r && !late && (conflict == '0) && !full && !absent;
  assign free_index = lowest(~armed_r);

  always_comb begin
    cancel_request = '0;
    if (i_cmd.cancel && (int'(i_cmd.cancel_index) < int'(ENTRIES))) begin
      cancel_request[i_cmd.cancel_index[$clog2(ENTRIES)-1:0]] = 1'b1;
    end
    if (i_cmd.clear_all) cancel_request = '1;
  end

  assign cancelled = cancel_request & armed_r & ~due;
  assign gone_late = passed & ~cancelled & ~cleared;

  // Due entry of each chain, at most one a chain
  mask_t             chain_due            [RX_CHAINS];
  index_t            chain_index          [RX_CHAINS];
  logic              chain_mark           [RX_CHAINS];
  logic              chain_switch         [RX_CHAINS];
  logic              model_handover;
  chain_t            model_handover_chain;
  tstamp_t           model_handover_time;
  logic    [CNT_W:0] applied_sum;

  always_comb begin
    model_handover       = 1'b0;
    model_handover_chain = '0;
    model_handover_time  = '0;
    applied_sum          = '0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      chain_due[c]    = due & chain_entry[c];
      chain_index[c]  = lowest(chain_due[c]);
      chain_mark[c]   = chain_due[c] != '0;
      chain_switch[c] = chain_mark[c] && !handover_entry[chain_index[c]];
      applied_sum     = applied_sum + (CNT_W + 1)'(chain_mark[c]);
      if (chain_mark[c] && handover_entry[chain_index[c]]) begin
        model_handover       = 1'b1;
        model_handover_chain = chain_t'(c);
        model_handover_time  = entry_cfg_r[chain_index[c]].apply_time;
      end
    end
  end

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
      armed_r <= armed_r & ~cancelled & ~due & ~gone_late & ~cleared;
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
  logic       [RX_CHAINS-1:0] exp_load_r;
  eph_seg_t   [RX_CHAINS-1:0] exp_seg_r;
  sw_apply_t  [RX_CHAINS-1:0] exp_apply_r;
  sw_ev_t                     exp_ev_r;
  sw_status_t                 exp_status_r;
  logic       [      CNT_W:0] rejected_sum;
  logic       [      CNT_W:0] applied_total;

  assign rejected_sum = {1'b0, exp_status_r.rejected_count} + (CNT_W + 1)'($countones(
      gone_late
  )) + (CNT_W + 1)'(judge_r && !accept);
  assign applied_total = {1'b0, exp_status_r.applied_count} + applied_sum;

  always_ff @(posedge i_clk) begin
    sw_cfg_t due_cfg;
    index_t  due_index;
    if (!rst_n) begin
      exp_load_r   <= '0;
      exp_seg_r    <= '0;
      exp_apply_r  <= '0;
      exp_ev_r     <= '0;
      exp_status_r <= '0;
    end else begin
      for (int c = 0; c < RX_CHAINS; c++) begin
        due_index = chain_index[c];
        due_cfg   = entry_cfg_r[due_index];
        exp_apply_r[c] <= '0;
        if (chain_switch[c]) begin
          exp_apply_r[c].apply     <= 1'b1;
          exp_apply_r[c].new_epoch <= due_cfg.new_epoch;
          exp_apply_r[c].tx_epoch  <= due_cfg.tx_epoch;
          exp_apply_r[c].new_root  <= due_cfg.new_root;
          exp_apply_r[c].zc_root   <= due_cfg.zc_root;
          exp_load_r[c]            <= due_cfg.kind == SW_SATELLITE;
        end
        if (chain_switch[c] && (due_cfg.kind == SW_SATELLITE)) begin
          exp_seg_r[c].start   <= due_cfg.apply_time;
          exp_seg_r[c].doppler <= entry_doppler_r[due_index];
          exp_seg_r[c].delay   <= entry_delay_r[due_index];
        end
      end

      exp_ev_r <= '0;
      exp_ev_r.rejected <= (judge_r && !accept) || (gone_late != '0);
      exp_ev_r.reject_reason <= {
        judge_r && absent,
        judge_r && full,
        judge_r && (conflict != '0),
        (judge_r && late) || (gone_late != '0)
      };
      exp_ev_r.reject_mask <= widen(gone_late);
      exp_ev_r.cancelled <= cancelled != '0;
      exp_ev_r.cancel_mask <= widen(cancelled);
      exp_ev_r.discarded <= ((cancelled | gone_late | cleared) & satellite) != '0;
      exp_ev_r.discard_mask <= widen((cancelled | gone_late | cleared) & satellite);

      exp_status_r.armed <= widen(
          (armed_r & ~cancelled & ~due & ~gone_late & ~cleared) |
                                  (accept ? mask_t'(1) << free_index : '0)
      );
      if (judge_r) begin
        exp_status_r.last_index    <= accept ? free_index : lowest(conflict);
        exp_status_r.last_rejected <= !accept;
        exp_status_r.last_late     <= late;
        exp_status_r.last_conflict <= conflict != '0;
        exp_status_r.last_absent   <= absent;
      end
      exp_status_r.applied_count  <= applied_total[CNT_W] ? '1 : applied_total[CNT_W-1:0];
      exp_status_r.rejected_count <= rejected_sum[CNT_W] ? '1 : rejected_sum[CNT_W-1:0];
    end
  end

  // MODE MODEL
  // Frame starts seen in SYNC and in the current HOLDOVER episode, per chain
  logic [RX_CHAINS-1:0][1:0] sync_starts_r;
  logic [RX_CHAINS-1:0]      timeout_seen_r;
  logic [RX_CHAINS-1:0]      mode_rst_n;

  assign mode_rst_n = {RX_CHAINS{rst_n}} & ~i_chain_clear;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (mode[c] != MODE_SYNC) begin
        sync_starts_r[c] <= '0;
      end else if (i_frame_start[c] && (sync_starts_r[c] != 2'd3)) begin
        sync_starts_r[c] <= sync_starts_r[c] + 1'b1;
      end
    end
  end

  // A frame start counts for the mode of its own cycle, so the one in the
  // cycle that leaves HOLDOVER still counts towards the timeout
  logic [RX_CHAINS-1:0][15:0] holdover_starts_r;
  logic [RX_CHAINS-1:0][16:0] holdover_starts_next;
  logic [RX_CHAINS-1:0]       model_fired_r;
  logic [RX_CHAINS-1:0]       timeout_due;
  logic [RX_CHAINS-1:0]       timeout_due_r;

  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      holdover_starts_next[c] = {1'b0, holdover_starts_r[c]} + 17'(holdover_starts_r[c] != '1);
      timeout_due[c] = mode_rst_n[c] && (mode[c] == MODE_HOLDOVER) && i_frame_start[c] &&
          !model_fired_r[c] && (i_holdover_timeout[c] != '0) &&
          (holdover_starts_next[c][15:0] >= i_holdover_timeout[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (!mode_rst_n[c] || (mode[c] != MODE_HOLDOVER)) begin
        holdover_starts_r[c] <= '0;
        model_fired_r[c]     <= 1'b0;
      end else begin
        if (i_frame_start[c]) holdover_starts_r[c] <= holdover_starts_next[c][15:0];
        if (timeout_due[c]) model_fired_r[c] <= 1'b1;
      end
    end
    timeout_due_r <= timeout_due;
  end

  // HISTORY
  logic                  run_r;  // last cycle out of block reset
  logic  [RX_CHAINS-1:0] mode_run_r;  // last cycle out of the chain's reset
  mode_e [RX_CHAINS-1:0] mode_r;
  logic  [RX_CHAINS-1:0] enable_r;
  logic  [RX_CHAINS-1:0] bypass_r;
  logic  [RX_CHAINS-1:0] comb_init_r;
  logic  [RX_CHAINS-1:0] acq_applied_r;
  logic  [RX_CHAINS-1:0] lol_r;
  logic  [RX_CHAINS-1:0] sync_expire_r;
  logic  [RX_CHAINS-1:0] apply_r;
  logic  [RX_CHAINS-1:0] switch_mark_r;
  logic  [RX_CHAINS-1:0] clear_r;
  mask_t                 armed_seen_r;
  mode_e [RX_CHAINS-1:0] mode_expected;
  logic  [RX_CHAINS-1:0] changed;
  logic  [RX_CHAINS-1:0] mode_right;
  mask_t                 applied_gone;
  mask_t                 applied_mask;
  logic  [RX_CHAINS-1:0] fields_right;
  logic                  events_right;
  logic                  marks_right;

  always_ff @(posedge i_clk) begin
    run_r         <= rst_n;
    mode_run_r    <= mode_rst_n;
    mode_r        <= mode;
    enable_r      <= i_enable;
    bypass_r      <= i_acq_bypass;
    comb_init_r   <= i_comb_init;
    acq_applied_r <= i_acq_applied;
    lol_r         <= i_lol;
    for (int c = 0; c < RX_CHAINS; c++) begin
      sync_expire_r[c] <= i_frame_start[c] && (sync_starts_r[c] == 2'(SYNC_FRAMES - 1));
      apply_r[c]       <= apply[c].apply;
      if (!mode_run_r[c] || (mode_r[c] != MODE_HOLDOVER)) begin
        timeout_seen_r[c] <= 1'b0;
      end else if (holdover_timeout[c]) begin
        timeout_seen_r[c] <= 1'b1;
      end
    end
    switch_mark_r <= mark;
    clear_r       <= i_chain_clear;
    t_r           <= t;
    armed_seen_r  <= status.armed[ENTRIES-1:0];
  end

  // Mode after the last cycle, by the priority reset and disable, apply,
  // mode rows. A comb init that meets the SYNC expiry wins.
  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      mode_expected[c] = mode_r[c];
      if (!mode_run_r[c] || !enable_r[c]) begin
        mode_expected[c] = MODE_DISABLED;
      end else if (apply_r[c]) begin
        mode_expected[c] = MODE_ACQUIRE;
      end else begin
        case (mode_r[c])
          MODE_DISABLED: mode_expected[c] = bypass_r[c] ? MODE_SYNC : MODE_ACQUIRE;
          MODE_ACQUIRE, MODE_HOLDOVER: if (acq_applied_r[c]) mode_expected[c] = MODE_SYNC;
          MODE_SYNC: begin
            if (comb_init_r[c]) mode_expected[c] = MODE_TRACK;
            else if (sync_expire_r[c]) mode_expected[c] = MODE_ACQUIRE;
          end
          MODE_TRACK: if (lol_r[c]) mode_expected[c] = MODE_HOLDOVER;
          default: ;
        endcase
      end
      changed[c]    = mode_run_r[c] && (mode[c] != mode_r[c]);
      mode_right[c] = mode[c] == mode_expected[c];
    end
  end

  // Entries that left the table other than by a cancel, a rejection or a
  // chain clear, against the entries that the chains' SW_APPLIED named
  logic  [RX_CHAINS-1:0]                 applied_r;
  logic  [RX_CHAINS-1:0][SW_INDEX_W-1:0] applied_index_r;
  mask_t                                 cleared_r;

  always_ff @(posedge i_clk) begin
    applied_r       <= applied;
    applied_index_r <= applied_index;
    cleared_r       <= cleared;
  end

  always_comb begin
    applied_gone = armed_seen_r & ~status.armed[ENTRIES-1:0] & ~ev.cancel_mask[ENTRIES-1:0] &
        ~(ev.rejected ? ev.reject_mask[ENTRIES-1:0] : '0) & ~cleared_r;
    applied_mask = '0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (applied_r[c]) applied_mask[applied_index_r[c][$clog2(ENTRIES)-1:0]] = 1'b1;
    end
  end

  assign events_right = (ev.rejected == exp_ev_r.rejected) &&
      (!ev.rejected || (ev.reject_reason == exp_ev_r.reject_reason)) &&
      (!ev.rejected || (ev.reject_mask == exp_ev_r.reject_mask)) &&
      (ev.cancelled == exp_ev_r.cancelled) && (ev.cancel_mask == exp_ev_r.cancel_mask) &&
      (ev.discarded == exp_ev_r.discarded) && (ev.discard_mask == exp_ev_r.discard_mask);

  always_comb begin
    marks_right = (handover.apply == model_handover) &&
        (!model_handover || ((handover.chain == model_handover_chain) &&
                             (handover.apply_time == model_handover_time)));
    for (int c = 0; c < RX_CHAINS; c++) begin
      marks_right = marks_right && (mark[c] == chain_switch[c]) && (applied[c] == chain_mark[c]) &&
          (!chain_mark[c] || (applied_index[c] == chain_index[c])) &&
          (!chain_switch[c] || (mark_index[c] == chain_index[c]));
      fields_right[c] = !apply[c].apply || ((apply[c].new_epoch == exp_apply_r[c].new_epoch) &&
                                            (apply[c].tx_epoch == exp_apply_r[c].tx_epoch) &&
                                            (apply[c].new_root == exp_apply_r[c].new_root) &&
                                            (apply[c].zc_root == exp_apply_r[c].zc_root));
    end
  end

  // PROPERTIES
  // Checks start in the fourth cycle, after a reset cycle has set the
  // design and the model alike.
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
  // apart. Block and chain resets may begin or end anywhere, also inside an
  // announcement. The register file refuses SW_CMD while the datapath reset
  // of the chain that SW_CFG names is in effect, and registers the pulse of
  // a write, so no command names a chain that was in reset in the cycle
  // before. The FIRST_CMD runs give commands only in the first cycle after a
  // reset of the chain that they name, which the unit must judge as well.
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

  // Command rules of the register file
  logic [MAX_CHAINS-1:0] clear_r_wide;
  logic                  cmd_chain_clear;
  logic                  cmd_chain_first;

  always_comb begin
    clear_r_wide                = '0;
    clear_r_wide[RX_CHAINS-1:0] = clear_r;
  end

  assign cmd_chain_clear = clear_wide[i_cfg.chain] || clear_r_wide[i_cfg.chain];
  assign cmd_chain_first = clear_r_wide[i_cfg.chain] && !clear_wide[i_cfg.chain];

`ifdef FORMAL
  // Commands come out of reset. The staging registers read zero outside an
  // ARM except the chain, and T and the switch times stay below 2^40 units,
  // both to keep the proof short.
  always_comb begin
    if (boot_r[2]) assume (!i_rst_n && (i_t_start == t) && (t[63:40] == '0));
    assume (i_t_step != '0);
    assume (rst_n || (i_cmd == '0));
    assume (run_r || (i_cmd == '0));
    if (FIRST_CMD)
      assume ((i_cmd == '0) || cmd_chain_first);
      else assume ((i_cmd == '0) || !cmd_chain_clear);
    assume (i_cmd.arm || ((i_cfg.apply_time == '0) && (i_cfg.tx_epoch == '0) &&
                          (i_cfg.new_epoch == '0) && (i_cfg.new_root == '0) &&
                          (i_cfg.zc_root == '0) && (i_eph_seg == '0)));
    assume (i_cfg.apply_time[63:40] == '0);
    assume (i_load_value[63:40] == '0);
  end

  p_cancel_frees :
  assert property (@(posedge i_clk) booting || !cancel_spaced_r ||
      ((status.armed[ENTRIES-1:0] & cancel_request_r) == '0));

  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_mode_checks
    p_mode_legal :
    assert property (@(posedge i_clk) booting || (mode[c] == MODE_DISABLED) ||
        (mode[c] == MODE_ACQUIRE) || (mode[c] == MODE_SYNC) || (mode[c] == MODE_TRACK) ||
        (mode[c] == MODE_HOLDOVER));
    p_next_mode :
    assert property (@(posedge i_clk) booting || mode_right[c]);
    p_event :
    assert property (@(posedge i_clk) booting || (ev_mode[c] == changed[c]));
    p_anchor :
    assert property (@(posedge i_clk) booting ||
        (anchor[c] == (changed[c] && (mode[c] == MODE_SYNC))));
    p_lock_lost :
    assert property (@(posedge i_clk) booting ||
        (lock_lost[c] == (changed[c] && (mode_r[c] == MODE_TRACK) && (mode[c] == MODE_HOLDOVER))));
    p_timeout :
    assert property (@(posedge i_clk) booting || !holdover_timeout[c] ||
        (mode_run_r[c] && (mode_r[c] == MODE_HOLDOVER) && !timeout_seen_r[c]));
    p_timeout_exact :
    assert property (@(posedge i_clk) booting || (holdover_timeout[c] == timeout_due_r[c]));
  end

  if (FIRST_CMD) begin : g_first_cover
    // Every ARM of this run comes in the first cycle after a chain reset
    c_first_late :
    cover property (@(posedge i_clk) !booting && judge_r && late && !judge_late_r);
    c_first_fresh :
    cover property (@(posedge i_clk) !booting && ((gone_late & fresh_r) != '0));
  end else begin : g_cover
    c_track :
    cover property (@(posedge i_clk) !booting && changed[1] && (mode[1] == MODE_TRACK));
    c_holdover_sync :
    cover property (@(posedge i_clk) !booting && changed[0] && (mode_r[0] == MODE_HOLDOVER) &&
        (mode[0] == MODE_SYNC));
    c_timeout_leaving :
    cover property (@(posedge i_clk) !booting && holdover_timeout[0] && (mode[0] == MODE_SYNC));
    c_reset_announced :
    cover property (@(posedge i_clk) !booting && clear_r[0] && !i_chain_clear[0] && load_ahead);
  end

  if (TABLE_CHECKS) begin : g_table
    p_armed :
    assert property (@(posedge i_clk) booting || (status.armed == widen(armed_r)));
    p_marks :
    assert property (@(posedge i_clk) booting || marks_right);
    p_one_apply :
    assert property (@(posedge i_clk) booting || !run_r || (applied_gone == applied_mask));
    p_events :
    assert property (@(posedge i_clk) booting || events_right);
    p_status :
    assert property (@(posedge i_clk) booting || (status == exp_status_r));

    for (genvar c = 0; c < RX_CHAINS; c++) begin : g_chain
      p_apply_after_mark :
      assert property (@(posedge i_clk) booting || !run_r || (apply[c].apply == switch_mark_r[c]));
      p_apply_fields :
      assert property (@(posedge i_clk) booting || fields_right[c]);
      p_load :
      assert property (@(posedge i_clk) booting ||
          ((sw_load[c] == exp_load_r[c]) && (sw_seg[c] == exp_seg_r[c])));
    end

    if (!FIRST_CMD) begin : g_table_cover
      c_apply_satellite :
      cover property (@(posedge i_clk) !booting && run_r && apply[1].apply && sw_load[1]);
      c_handover_satellite :
      cover property (@(posedge i_clk) !booting && handover.apply && (mark != '0));
      c_both_chains :
      cover property (@(posedge i_clk) !booting && (mark == '1));
      c_handover_in_clear :
      cover property (@(posedge i_clk) !booting && handover.apply && i_chain_clear[handover.chain]);
      c_reject_all :
      cover property (@(posedge i_clk) !booting && ev.rejected && (ev.reject_reason == 4'b0111));
      c_cancel_satellite :
      cover property (@(posedge i_clk) !booting && run_r && ev.cancelled && ev.discarded);
      c_clear_discard :
      cover property (@(posedge i_clk) !booting && (cleared & satellite) != '0);
      c_load_fresh :
      cover property (@(posedge i_clk) !booting && ((gone_late & fresh_r) != '0));
      c_load_late_arm :
      cover property (@(posedge i_clk) !booting && judge_r && late && !judge_late_r);
      c_load_mark :
      cover property (@(posedge i_clk) !booting && load_now_r && (due != '0));
    end
  end
`else
  p_cancel_frees :
  assert property (@(posedge i_clk) disable iff (booting)
      cancel_spaced_r |-> (status.armed[ENTRIES-1:0] & cancel_request_r) == '0);

  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_mode_checks
    p_mode_legal :
    assert property (@(posedge i_clk) disable iff (booting || !mode_rst_n[c])
        mode[c] inside {MODE_DISABLED, MODE_ACQUIRE, MODE_SYNC, MODE_TRACK, MODE_HOLDOVER});
    p_next_mode :
    assert property (@(posedge i_clk) disable iff (booting) 1'b1 |=> mode_right[c]);
    p_event :
    assert property (@(posedge i_clk) disable iff (booting) 1'b1 |=> ev_mode[c] == ($past(
        mode_rst_n[c]
    ) && mode[c] != $past(
        mode[c]
    )));
    p_anchor :
    assert property (@(posedge i_clk) disable iff (booting) anchor[c] |-> $past(
        mode_rst_n[c]
    ) && mode[c] == MODE_SYNC && $past(
        mode[c]
    ) != MODE_SYNC);
    p_anchor_entry :
    assert property (@(posedge i_clk) disable iff (booting) $past(
        mode_rst_n[c]
    ) && mode[c] == MODE_SYNC && $past(
        mode[c]
    ) != MODE_SYNC |-> anchor[c]);
    p_lock_lost :
    assert property (@(posedge i_clk) disable iff (booting) 1'b1 |=> lock_lost[c] == ($past(
        mode_rst_n[c]
    ) && $past(
        mode[c]
    ) == MODE_TRACK && mode[c] == MODE_HOLDOVER));
    p_timeout :
    assert property (@(posedge i_clk) disable iff (booting) holdover_timeout[c] |-> $past(
        mode_rst_n[c]
    ) && $past(
        mode[c]
    ) == MODE_HOLDOVER && !timeout_seen_r[c]);
    p_timeout_exact :
    assert property (@(posedge i_clk) disable iff (booting)
        holdover_timeout[c] == timeout_due_r[c]);
  end

  if (TABLE_CHECKS) begin : g_table
    p_armed :
    assert property (@(posedge i_clk) disable iff (booting) status.armed == widen(armed_r));
    p_marks :
    assert property (@(posedge i_clk) disable iff (booting) marks_right);
    p_one_apply :
    assert property (@(posedge i_clk) disable iff (booting) rst_n |=> applied_gone == applied_mask);
    p_events :
    assert property (@(posedge i_clk) disable iff (booting) events_right);
    p_status :
    assert property (@(posedge i_clk) disable iff (booting) status == exp_status_r);

    for (genvar c = 0; c < RX_CHAINS; c++) begin : g_chain
      p_apply_after_mark :
      assert property (@(posedge i_clk) disable iff (booting) mark[c] |=> apply[c].apply);
      p_apply_needs_mark :
      assert property (@(posedge i_clk) disable iff (booting) apply[c].apply |-> $past(mark[c]));
      p_apply_fields :
      assert property (@(posedge i_clk) disable iff (booting) fields_right[c]);
      p_load :
      assert property (@(posedge i_clk) disable iff (booting)
          sw_load[c] == exp_load_r[c] && sw_seg[c] == exp_seg_r[c]);
    end
  end
`endif

endmodule
