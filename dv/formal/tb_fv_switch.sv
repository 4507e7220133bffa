// Random commands, T steps, chain resets and mode inputs to the switch check wrapper, for the simulation twins of its proofs.
module tb_fv_switch;
  import cup_pkg::*;

  localparam int unsigned CYCLES = 6_000_000;
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam tstamp_t FRAME_Q = tstamp_t'(FRAME_LEN) << T_FRAC_W;
  localparam int unsigned MAX_STEP = 1 << 19;
  localparam int unsigned RX_CHAINS = 2;
  localparam int unsigned ENTRIES = SW_ENTRIES_PER_CHAIN * RX_CHAINS;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic     [RX_CHAINS-1:0]       chain_clear;
  logic     [RX_CHAINS-1:0]       enable;
  logic     [RX_CHAINS-1:0]       acq_bypass;
  logic     [RX_CHAINS-1:0]       comb_init;
  tstamp_t                        t_start;
  logic     [         18:0]       t_step;
  sw_cfg_t                        cfg;
  eph_seg_t                       eph_seg;
  sw_cmd_t                        cmd;
  logic     [RX_CHAINS-1:0]       acq_applied;
  logic     [RX_CHAINS-1:0]       lol;
  logic     [RX_CHAINS-1:0]       frame_start;
  logic     [RX_CHAINS-1:0][15:0] holdover_timeout;
  logic                           load;
  tstamp_t                        load_value;

  always #1 clk = !clk;

  fv_switch #(
      .RX_CHAINS(RX_CHAINS)
  ) u_fv (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_chain_clear     (chain_clear),
      .i_enable          (enable),
      .i_acq_bypass      (acq_bypass),
      .i_comb_init       (comb_init),
      .i_t_start         (t_start),
      .i_t_step          (t_step),
      .i_cfg             (cfg),
      .i_eph_seg         (eph_seg),
      .i_cmd             (cmd),
      .i_acq_applied     (acq_applied),
      .i_lol             (lol),
      .i_frame_start     (frame_start),
      .i_holdover_timeout(holdover_timeout),
      .i_load            (load),
      .i_load_value      (load_value)
  );

  // EVENT COUNTS
  int applies = 0;
  int satellite_applies = 0;
  int handovers = 0;
  int handover_clears = 0;  // HANDOVER applied while a chain's reset is in effect
  int both_chains = 0;  // samples with applications on both chains
  int late = 0;
  int conflicts = 0;
  int fulls = 0;
  int cancels = 0;
  int clear_discards = 0;
  int changes = 0;
  int anchors = 0;
  int lock_losses = 0;
  int timeouts = 0;
  int sync_expiries = 0;
  int mark_cancels = 0;
  int spaced_cancels = 0;
  int loads = 0;
  int announced_resets = 0;
  int first_arms = 0;  // ARMs in the first cycle after a chain reset, around a load
  int load_rejects = 0;
  int fresh_rejects = 0;
  int load_late_arms = 0;
  int load_marks = 0;
  int block_resets = 0;

  always_ff @(posedge clk) begin
    if (!u_fv.booting) begin
      applies <= applies + $countones(u_fv.applied);
      handovers <= handovers + int'(u_fv.handover.apply);
      handover_clears <= handover_clears + int'(u_fv.handover.apply && (chain_clear != '0));
      both_chains <= both_chains + int'(u_fv.applied == '1);
      satellite_applies <= satellite_applies + int'(u_fv.apply[0].apply && u_fv.sw_load[0]) +
          int'(u_fv.apply[1].apply && u_fv.sw_load[1]);
      late <= late + int'(u_fv.ev.rejected && u_fv.ev.reject_reason[0]);
      conflicts <= conflicts + int'(u_fv.ev.rejected && u_fv.ev.reject_reason[1]);
      fulls <= fulls + int'(u_fv.ev.rejected && u_fv.ev.reject_reason[2]);
      cancels <= cancels + int'(u_fv.ev.cancelled);
      mark_cancels <= mark_cancels + $countones(u_fv.due & u_fv.cancel_request);
      spaced_cancels <= spaced_cancels + int'(u_fv.cancel_spaced_r);
      clear_discards <= clear_discards + $countones(u_fv.cleared & u_fv.satellite);
      changes <= changes + $countones(u_fv.changed);
      anchors <= anchors + $countones(u_fv.anchor);
      lock_losses <= lock_losses + $countones(u_fv.lock_lost);
      timeouts <= timeouts + $countones(u_fv.holdover_timeout);
      loads <= loads + int'(u_fv.load_now_r);
      load_rejects <= load_rejects + $countones(u_fv.gone_late);
      fresh_rejects <= fresh_rejects + $countones(u_fv.gone_late & u_fv.fresh_r);
      load_late_arms <= load_late_arms + int'(u_fv.judge_r && u_fv.late && !u_fv.judge_late_r);
      load_marks <= load_marks + int'(u_fv.load_now_r && (u_fv.due != '0));
      for (int c = 0; c < RX_CHAINS; c++) begin
        sync_expiries <= sync_expiries + int'(u_fv.changed[c] && u_fv.mode_r[c] == MODE_SYNC &&
                                              u_fv.mode[c] == MODE_ACQUIRE && !u_fv.apply_r[c]);
      end
    end
  end

  // STIMULUS
  // T climbs by random steps below 2^19 units. Switch times sit near the
  // minimum lead so that a switch applies every few thousand cycles, with
  // late, conflicting and far-off times mixed in to fill the table. Entries
  // take every kind and both chains, and a third of the ARMs near an armed
  // time take that time on the other chain.
  tstamp_t t_prev;
  tstamp_t t_now;
  tstamp_t last_time;

  function automatic tstamp_t random_span(int unsigned bits);
    return {$urandom, $urandom} & ((tstamp_t'(1) << bits) - 1'b1);
  endfunction

  // Load values near armed times, near the lead boundary of the last ARM,
  // and far forwards or backwards
  function automatic tstamp_t pick_load();
    logic [ENTRIES-1:0] armed;
    int                 index;
    armed = u_fv.armed_r;
    index = $urandom_range(ENTRIES - 1);
    case ($urandom_range(
        5
    ))
      0: if (armed[index]) return u_fv.entry_cfg_r[index].apply_time + $urandom_range(2) - 1;
      1: return last_time - 4 * 65536 + random_span(19);
      2: return last_time - LEAD_Q - 4 * 65536 + random_span(19);
      3: return t_now + random_span(36);
      4: return t_now - random_span(34);
      default: ;
    endcase
    return t_now + LEAD_Q + random_span(31);
  endfunction

  // An ARM written while a load is announced, timed against the loaded T
  task automatic arm_near_load();
    tstamp_t loaded;
    loaded = u_fv.load_ahead ? u_fv.load_value_r : u_fv.t;
    pick_command(1'b0);
    cmd.arm       = 1'b1;
    cmd.cancel    = 1'b0;
    cmd.clear_all = 1'b0;
    case ($urandom_range(
        3
    ))
      0: cfg.apply_time = loaded + LEAD_Q - 2 * 65536 + random_span(18);
      1: cfg.apply_time = loaded - random_span(24);
      2: cfg.apply_time = t_prev + LEAD_Q + random_span(20);
      default: cfg.apply_time = loaded + random_span(20);
    endcase
    last_time = cfg.apply_time;
  endtask

  task automatic pick_command(logic fill);
    int kind;
    int index;
    kind          = $urandom_range(99);
    index         = $urandom_range(ENTRIES - 1);
    cfg.kind      = sw_kind_e'($urandom_range(2));
    cfg.chain     = 1'($urandom);
    cfg.tx_epoch  = {$urandom, $urandom};
    cfg.new_epoch = 1'($urandom);
    cfg.new_root  = 1'($urandom);
    cfg.zc_root   = 11'($urandom);
    for (int i = 0; i < 4; i++) begin
      eph_seg.doppler[i] = {$urandom, $urandom};
      eph_seg.delay[i]   = {$urandom, $urandom};
    end
    eph_seg.start  = {$urandom, $urandom};
    cmd.arm        = 1'b1;
    cfg.apply_time = t_prev + LEAD_Q + random_span(31);
    if (fill && kind < 50) begin
      cfg.apply_time = t_prev + LEAD_Q + FRAME_Q * $urandom_range(1, 8) + random_span(30);
    end else if (kind < 54) begin
      cfg.apply_time = t_prev + LEAD_Q + random_span(31);
    end else if (kind < 60) begin
      // the time of an armed entry, on the other chain
      if (u_fv.armed_r[index]) begin
        cfg.apply_time = u_fv.entry_cfg_r[index].apply_time;
        cfg.chain      = !u_fv.entry_cfg_r[index].chain;
        cfg.kind       = $urandom_range(1) != 0 ? SW_BEAM : SW_SATELLITE;
      end
    end else if (kind < 68) begin
      cfg.apply_time = t_prev + LEAD_Q - 1'b1 - random_span(20);
    end else if (kind < 72) begin
      cfg.apply_time = t_prev + LEAD_Q - tstamp_t'($urandom_range(1));
    end else if (kind < 87) begin
      cfg.apply_time = last_time + random_span(35) - (tstamp_t'(1) << 34);
    end else if (kind < 96) begin
      cmd.arm          = ($urandom_range(3) == 0);
      cmd.cancel       = 1'b1;
      cmd.cancel_index = 3'($urandom);
    end else begin
      cmd.arm       = 1'($urandom);
      cmd.clear_all = 1'b1;
    end
    if (cmd.arm) last_time = cfg.apply_time;
  endtask

  initial begin
    static int enable_run[RX_CHAINS] = '{0, 0};
    static int command_gap = 0;
    static int frame_gap[RX_CHAINS] = '{0, 0};
    static logic fill = 1'b0;
    static int load_gap = 100;
    static logic [RX_CHAINS-1:0] clear_before = '0;
    static int clear_run[RX_CHAINS] = '{0, 0};
    rst_n            = 1'b0;
    chain_clear      = '0;
    enable           = '0;
    acq_bypass       = '0;
    comb_init        = '0;
    t_start          = {1'b0, 31'($urandom), 32'($urandom)};
    t_step           = 19'd65536;
    cfg              = '0;
    eph_seg          = '0;
    cmd              = '0;
    acq_applied      = '0;
    lol              = '0;
    frame_start      = '0;
    holdover_timeout = '0;
    load             = 1'b0;
    load_value       = '0;
    last_time        = t_start;
    t_now            = t_start;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // time base, with T of this cycle in the wrapper and the one before kept here
      t_prev = t_now;
      t_now  = u_fv.t;
      if ($urandom_range(3) == 0) begin
        t_step = 19'($urandom_range(1, MAX_STEP - 1));
      end else begin
        t_step = 19'($urandom_range(MAX_STEP - 65536, MAX_STEP - 1));
      end

      // switch commands
      // Every 50,000 cycles a phase starts that either applies switches or
      // fills the table with far-off ones. An apply phase clears the table
      // first, because far-off entries would refuse the near ones.
      cmd = '0;
      if (cycle % 50_000 == 0) begin
        fill        = ($urandom_range(9) < 3);
        command_gap = 0;
      end
      if (command_gap == 0) begin
        pick_command(fill);
        if (cycle % 50_000 == 0 && !fill) cmd.clear_all = 1'b1;
        command_gap = $urandom_range(1, 1500);
      end else begin
        command_gap--;
        if ($urandom_range(999) == 0) command_gap = 0;
      end
      // Cancel a third of the switches in their mark cycle, which the model
      // shows ahead of the edge
      if (u_fv.due != '0 && $urandom_range(2) == 0) begin
        cmd.cancel       = 1'b1;
        cmd.cancel_index = 3'(u_fv.lowest(u_fv.due));
        cmd.clear_all    = ($urandom_range(3) == 0);
      end
      // epoch loads, some with an ARM right before or inside the announcement
      load = 1'b0;
      if (load_gap == 0) begin
        load       = 1'b1;
        load_value = pick_load();
        load_gap   = $urandom_range(12, 6000);
        if ($urandom_range(1) == 0) pick_command(fill);
      end else begin
        load_gap--;
      end
      if ((u_fv.load_ahead || u_fv.load_now_r) && ($urandom_range(1) == 0)) arm_near_load();
      // SW_CMD writes complete at least two cycles apart
      if (u_fv.cmd_r) cmd = '0;

      // Datapath resets of each chain, some inside a load announcement, a few
      // of them thousands of cycles long, and now and then a block reset. A
      // command never names a chain in reset, while one may come in the
      // first cycle after it.
      for (int c = 0; c < RX_CHAINS; c++) begin
        if (clear_run[c] > 0) begin
          clear_run[c]--;
        end else if ($urandom_range(
                39_999
            ) == 0 || (u_fv.load_ahead && ($urandom_range(
                63
            ) == 0))) begin
          clear_run[c] = $urandom_range(9) == 0 ? $urandom_range(1, 6000) : $urandom_range(1, 3);
        end
        chain_clear[c] = clear_run[c] > 0;
        if (chain_clear[c] && u_fv.load_ahead && !clear_before[c]) announced_resets++;
      end
      if (chain_clear[cfg.chain]) cmd = '0;
      if (cmd.arm && clear_before[cfg.chain] && !chain_clear[cfg.chain] &&
          (u_fv.load_ahead || u_fv.load_now_r))
        first_arms++;
      clear_before = chain_clear;
      rst_n = ($urandom_range(999_999) != 0);
      if (!rst_n) begin
        cmd = '0;
        block_resets++;
      end
      if (!u_fv.run_r) cmd = '0;

      // mode inputs
      for (int c = 0; c < RX_CHAINS; c++) begin
        if (enable_run[c] == 0) begin
          enable[c]     = ($urandom_range(15) != 0);
          acq_bypass[c] = ($urandom_range(3) == 0);
          enable_run[c] = $urandom_range(1, 4000);
        end
        enable_run[c]--;
        comb_init[c]   = ($urandom_range(63) == 0);
        acq_applied[c] = ($urandom_range(63) == 0);
        lol[c]         = ($urandom_range(31) == 0);
        frame_start[c] = (frame_gap[c] == 0);
        frame_gap[c]   = (frame_gap[c] == 0) ? $urandom_range(1, 40) : frame_gap[c] - 1;
        if ($urandom_range(999) == 0) holdover_timeout[c] = 16'($urandom_range(0, 5));
      end
      @(negedge clk);
    end
    if (loads < 1000 || load_rejects < 200 || fresh_rejects < 20 || load_late_arms < 20 ||
        load_marks < 5 || announced_resets < 20 || first_arms < 20) begin
      $error("too few checked loads");
    end
    if (applies < 100 || satellite_applies < 40 || handovers < 20 || handover_clears < 2 ||
        both_chains < 5 || late < 1000 || conflicts < 4000 || fulls < 200 || cancels < 400 ||
        mark_cancels < 30 || spaced_cancels < 400 || clear_discards < 10 || block_resets < 2 ||
        changes < 50000 || anchors < 20000 || lock_losses < 10000 || timeouts < 4000 ||
        sync_expiries < 8000) begin
      $error("too few checked events");
    end
    $display(
        "tb_fv_switch: %0d applied (%0d satellite, %0d HANDOVER, %0d in a reset, %0d samples on both chains), rejected %0d late, %0d conflict, %0d full",
        applies, satellite_applies, handovers, handover_clears, both_chains, late, conflicts,
        fulls);
    $display("tb_fv_switch: %0d cancels, %0d in the mark cycle, %0d satellite entries cleared",
             cancels, mark_cancels, clear_discards);
    $display("tb_fv_switch: %0d cancels with no command in the cycle before, %0d block resets",
             spaced_cancels, block_resets);
    $display(
        "tb_fv_switch: %0d loads, %0d entries rejected at a load (%0d fresh), %0d ARMs late on the loaded T, %0d applied in a load cycle",
        loads, load_rejects, fresh_rejects, load_late_arms, load_marks);
    $display(
        "tb_fv_switch: %0d chain resets starting inside a load announcement, %0d ARMs just after one",
        announced_resets, first_arms);
    $display(
        "tb_fv_switch: %0d mode changes, %0d anchors, %0d lock losses, %0d timeouts, %0d SYNC expiries",
        changes, anchors, lock_losses, timeouts, sync_expiries);
    $finish;
  end

endmodule
