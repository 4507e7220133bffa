// Testbench of the switch table and the chains' mode machines against a reference model of both.
module tb_switch
  import cup_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 1
);

  localparam int unsigned ENTRIES = SW_ENTRIES_PER_CHAIN * RX_CHAINS;
  localparam tstamp_t SAMPLE = 64'h1_0000;
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam tstamp_t FRAME_Q = tstamp_t'(FRAME_LEN) << T_FRAC_W;
  localparam longint STEADY_STEP = 64'sd1 <<< 19;
  localparam int unsigned SYNC_FRAME_STARTS = 3;

  typedef logic [SW_ENTRIES-1:0] mask_t;
  typedef logic [SW_INDEX_W-1:0] index_t;

  typedef enum int {
    STEER_NOMINAL,
    STEER_FAST_PPM,
    STEER_SLOW_PPM,
    STEER_RANDOM,
    STEER_WILD
  } steer_e;

  // DUT PORTS
  // Inputs of the mode machines are per chain. The cases of the single-chain
  // build drive element 0 and read chain 0 through the names without chain_.
  logic                                       clk;
  logic                                       rst_n;
  logic       [RX_CHAINS-1:0]                 chain_clear;
  logic       [RX_CHAINS-1:0]                 enable;
  logic       [RX_CHAINS-1:0]                 acq_bypass;
  logic       [RX_CHAINS-1:0]                 comb_init;
  logic       [RX_CHAINS-1:0]                 acq_applied;
  logic       [RX_CHAINS-1:0]                 lol;
  logic       [RX_CHAINS-1:0]                 frame_start;
  logic       [RX_CHAINS-1:0][          15:0] holdover_timeout;
  tstamp_t                                    t;
  sw_cfg_t                                    cfg;
  eph_seg_t                                   eph_seg;
  sw_cmd_t                                    cmd;
  logic                                       load_ahead;
  tstamp_t                                    load_t;
  mode_e      [RX_CHAINS-1:0]                 chain_mode;
  logic       [RX_CHAINS-1:0]                 chain_anchor;
  logic       [RX_CHAINS-1:0]                 chain_ev_mode;
  logic       [RX_CHAINS-1:0]                 chain_lock_lost;
  logic       [RX_CHAINS-1:0]                 chain_timeout;
  logic       [RX_CHAINS-1:0]                 chain_mark;
  logic       [RX_CHAINS-1:0][SW_INDEX_W-1:0] chain_mark_index;
  logic       [RX_CHAINS-1:0]                 chain_sw_load;
  eph_seg_t   [RX_CHAINS-1:0]                 chain_sw_seg;
  sw_apply_t  [RX_CHAINS-1:0]                 chain_apply;
  handover_t                                  handover;
  logic       [RX_CHAINS-1:0]                 chain_applied;
  logic       [RX_CHAINS-1:0][SW_INDEX_W-1:0] chain_applied_index;
  sw_status_t                                 status;
  sw_ev_t                                     ev;

  tb_switch_unit #(
      .RX_CHAINS(RX_CHAINS)
  ) dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_chain_clear        (chain_clear),
      .i_enable             (enable),
      .i_acq_bypass         (acq_bypass),
      .i_comb_init          (comb_init),
      .i_acq_applied        (acq_applied),
      .i_lol                (lol),
      .i_frame_start        (frame_start),
      .i_holdover_timeout   (holdover_timeout),
      .i_t                  (t),
      .i_load_ahead         (load_ahead),
      .i_load_t             (load_t),
      .i_cfg                (cfg),
      .i_eph_seg            (eph_seg),
      .i_cmd                (cmd),
      .o_mode               (chain_mode),
      .o_anchor             (chain_anchor),
      .o_ev_mode            (chain_ev_mode),
      .o_ev_lock_lost       (chain_lock_lost),
      .o_ev_holdover_timeout(chain_timeout),
      .o_mark               (chain_mark),
      .o_mark_index         (chain_mark_index),
      .o_sw_load            (chain_sw_load),
      .o_sw_seg             (chain_sw_seg),
      .o_apply              (chain_apply),
      .o_handover           (handover),
      .o_ev_applied         (chain_applied),
      .o_ev_applied_index   (chain_applied_index),
      .o_status             (status),
      .o_ev                 (ev)
  );

  // Chain 0
  mode_e     mode;
  logic      anchor;
  logic      ev_mode;
  logic      lock_lost;
  logic      holdover_event;
  logic      mark;
  logic      sw_load;
  eph_seg_t  sw_seg;
  sw_apply_t apply;

  assign mode           = chain_mode[0];
  assign anchor         = chain_anchor[0];
  assign ev_mode        = chain_ev_mode[0];
  assign lock_lost      = chain_lock_lost[0];
  assign holdover_event = chain_timeout[0];
  assign mark           = chain_mark[0];
  assign sw_load        = chain_sw_load[0];
  assign sw_seg         = chain_sw_seg[0];
  assign apply          = chain_apply[0];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // REFERENCE MODEL STATE
  // The state is that of the cycle being simulated; the update at each clock
  // edge takes the inputs of the cycle that ends there.
  typedef struct {
    logic     armed;
    sw_cfg_t  cfg;
    eph_seg_t seg;
    logic     late_at_load;  // accepted just before a load, short of the loaded T
  } entry_t;

  entry_t      ref_entry                                                       [  ENTRIES];
  logic        ref_arm_waiting;
  sw_cfg_t     ref_arm_cfg;
  eph_seg_t    ref_arm_seg;
  tstamp_t     ref_arm_t;
  logic        ref_arm_near_load;
  tstamp_t     ref_arm_load_t;
  tstamp_t     ref_t_before;
  sw_ev_t      ref_ev;
  index_t      ref_last_index;
  logic        ref_last_rejected;
  logic        ref_last_late;
  logic        ref_last_conflict;
  logic        ref_last_absent;
  count_t      ref_applied_count;
  count_t      ref_rejected_count;
  // per chain
  mode_e       ref_mode                                                        [RX_CHAINS];
  logic        ref_anchor                                                      [RX_CHAINS];
  logic        ref_ev_mode                                                     [RX_CHAINS];
  logic        ref_lock_lost                                                   [RX_CHAINS];
  logic        ref_timeout                                                     [RX_CHAINS];
  sw_apply_t   ref_apply                                                       [RX_CHAINS];
  logic        ref_sw_load                                                     [RX_CHAINS];
  eph_seg_t    ref_sw_seg                                                      [RX_CHAINS];
  int unsigned ref_sync_starts                                                 [RX_CHAINS];
  int unsigned ref_holdover_starts                                             [RX_CHAINS];
  logic        ref_timeout_fired                                               [RX_CHAINS];

  // RUN STATE
  steer_e      steer;
  bit          load_now;
  int unsigned ppm_fraction;
  int unsigned errors;
  int unsigned checked_cycles;
  bit          check_on;
  string       test_case;
  int unsigned count_marks;
  int unsigned count_applied;
  int unsigned count_handovers;
  int unsigned count_applied_sat;
  int unsigned count_same_sample;
  int unsigned count_reject_reason                                             [       16];
  int unsigned count_reason_seen                                               [        4];
  int unsigned count_load_rejected;
  int unsigned count_cancel_at_load;
  int unsigned count_cancelled;
  int unsigned count_discarded;
  int unsigned count_clear_discard;
  int unsigned count_handover_in_clear;
  int unsigned count_mode_change;
  int unsigned count_transition                                                [        8] [8];
  int unsigned count_anchor;
  int unsigned count_lock_lost;
  int unsigned count_timeout;
  int unsigned count_resets;
  int unsigned count_block_resets;
  int unsigned count_loads;
  int unsigned count_window_arms;
  int unsigned count_fresh_rejected;
  tstamp_t     last_mark_t;
  bit          random_kinds;  // ARMs around loads take random kinds and chains
  int          reset_chain;  // chain of the datapath resets around loads

  // OUTPUT HISTORY
  // Directed cases read the outputs of a given cycle after the fact
  longint      cycle_number;
  bit          record_on;
  sw_ev_t      ev_at                                                           [longint];
  sw_status_t  status_at                                                       [longint];
  logic        mark_at                                                         [longint];
  logic        applied_at                                                      [longint];
  index_t      applied_index_at                                                [longint];
  tstamp_t     t_at                                                            [longint];

  function automatic longint signed_diff(tstamp_t a, tstamp_t b);
    return longint'(a - b);
  endfunction

  function automatic index_t lowest(mask_t mask);
    for (int e = 0; e < SW_ENTRIES; e++) begin
      if (mask[e]) return index_t'(e);
    end
    return '0;
  endfunction

  function automatic int unsigned ones(mask_t mask);
    int unsigned total = 0;
    for (int e = 0; e < SW_ENTRIES; e++) total += int'(mask[e]);
    return total;
  endfunction

  function automatic mask_t armed_mask();
    mask_t mask = '0;
    for (int e = 0; e < ENTRIES; e++) mask[e] = ref_entry[e].armed;
    return mask;
  endfunction

  function automatic mask_t kind_mask(sw_kind_e kind);
    mask_t mask = '0;
    for (int e = 0; e < ENTRIES; e++) mask[e] = ref_entry[e].armed && ref_entry[e].cfg.kind == kind;
    return mask;
  endfunction

  function automatic mask_t chain_entries(int chain);
    mask_t mask = '0;
    for (int e = 0; e < ENTRIES; e++)
    mask[e] = ref_entry[e].armed && ref_entry[e].cfg.chain == chain;
    return mask;
  endfunction

  // BEAM and SATELLITE entries of the chains whose datapath reset is in effect
  function automatic mask_t ref_cleared();
    mask_t mask = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      mask[e] = ref_entry[e].armed && ref_entry[e].cfg.kind != SW_HANDOVER &&
          chain_clear[ref_entry[e].cfg.chain];
    end
    return rst_n ? mask : '0;
  endfunction

  // Entries due on the current T: the first sample with T >= SW_TIME. On an
  // epoch load only an entry exactly at the new T is due, unless it was
  // accepted just before the load short of the loaded T's lead. A chain's
  // datapath reset takes its own BEAM and SATELLITE entries instead.
  function automatic mask_t ref_due();
    mask_t due = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ref_entry[e].armed) begin
        if (load_now)
          due[e] = signed_diff(t, ref_entry[e].cfg.apply_time) == 0 && !ref_entry[e].late_at_load;
        else due[e] = signed_diff(t, ref_entry[e].cfg.apply_time) >= 0;
      end
    end
    return rst_n ? due & ~ref_cleared() : '0;
  endfunction

  // Entries that an epoch load leaves behind T, rejected whole as late
  function automatic mask_t ref_passed();
    mask_t passed = '0;
    if (rst_n && load_now) begin
      for (int e = 0; e < ENTRIES; e++)
      passed[e] = ref_entry[e].armed &&
          (signed_diff(ref_entry[e].cfg.apply_time, t) < 0 || ref_entry[e].late_at_load);
    end
    return passed;
  endfunction

  task automatic ref_reset_mode(int c);
    ref_mode[c]            = MODE_DISABLED;
    ref_anchor[c]          = 1'b0;
    ref_ev_mode[c]         = 1'b0;
    ref_lock_lost[c]       = 1'b0;
    ref_timeout[c]         = 1'b0;
    ref_sync_starts[c]     = 0;
    ref_holdover_starts[c] = 0;
    ref_timeout_fired[c]   = 1'b0;
  endtask

  // Block reset: everything, and no event of the cleared table
  task automatic ref_reset();
    ref_ev = '0;
    foreach (ref_entry[e]) ref_entry[e].armed = 1'b0;
    ref_arm_waiting    = 1'b0;
    ref_last_index     = '0;
    ref_last_rejected  = 1'b0;
    ref_last_late      = 1'b0;
    ref_last_conflict  = 1'b0;
    ref_last_absent    = 1'b0;
    ref_applied_count  = '0;
    ref_rejected_count = '0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      ref_reset_mode(c);
      ref_apply[c]   = '0;
      ref_sw_load[c] = 1'b0;
      ref_sw_seg[c]  = '0;
    end
  endtask

  // Next mode of chain c, with this cycle's apply strobe
  task automatic ref_mode_step(int c);
    mode_e       mode_next;
    logic        anchor_next;
    int unsigned holdover_next;
    logic        timeout_now;
    mode_next   = ref_mode[c];
    anchor_next = 1'b0;
    if (!enable[c]) mode_next = MODE_DISABLED;
    else if (ref_apply[c].apply) mode_next = MODE_ACQUIRE;
    else begin
      case (ref_mode[c])
        MODE_DISABLED: begin
          mode_next   = acq_bypass[c] ? MODE_SYNC : MODE_ACQUIRE;
          anchor_next = acq_bypass[c];
        end
        MODE_ACQUIRE, MODE_HOLDOVER: begin
          if (acq_applied[c]) begin
            mode_next   = MODE_SYNC;
            anchor_next = 1'b1;
          end
        end
        MODE_SYNC: begin
          if (comb_init[c]) mode_next = MODE_TRACK;
          else if (frame_start[c] && ref_sync_starts[c] + 1 >= SYNC_FRAME_STARTS)
            mode_next = MODE_ACQUIRE;
        end
        MODE_TRACK: if (lol[c]) mode_next = MODE_HOLDOVER;
        default: mode_next = MODE_DISABLED;
      endcase
    end
    holdover_next = ref_holdover_starts[c] + int'(frame_start[c]);
    timeout_now = ref_mode[c] == MODE_HOLDOVER && frame_start[c] && !ref_timeout_fired[c] &&
        holdover_timeout[c] != 0 && holdover_next >= int'(holdover_timeout[c]);
    ref_lock_lost[c] = ref_mode[c] == MODE_TRACK && mode_next == MODE_HOLDOVER;
    ref_timeout[c] = timeout_now;
    ref_sync_starts[c] = ref_mode[c] == MODE_SYNC ? ref_sync_starts[c] + int'(frame_start[c]) : 0;
    if (ref_mode[c] == MODE_HOLDOVER) begin
      ref_holdover_starts[c] = holdover_next;
      if (timeout_now) ref_timeout_fired[c] = 1'b1;
    end else begin
      ref_holdover_starts[c] = 0;
      ref_timeout_fired[c]   = 1'b0;
    end
    ref_ev_mode[c] = mode_next != ref_mode[c];
    ref_anchor[c]  = anchor_next;
    ref_mode[c]    = mode_next;
  endtask

  // REFERENCE MODEL UPDATE
  always @(posedge clk) begin
    mask_t  due;
    mask_t  passed;
    mask_t  armed;
    mask_t  satellite;
    mask_t  cleared;
    mask_t  cancel_request;
    mask_t  freed;
    mask_t  conflict;
    logic   late;
    logic   late_loaded;
    logic   full;
    logic   absent;
    logic   accept;
    index_t taken;
    index_t due_index;
    longint distance;
    logic   peer;

    due       = ref_due();
    passed    = ref_passed();
    armed     = armed_mask();
    satellite = kind_mask(SW_SATELLITE);
    cleared   = ref_cleared();
    if (!rst_n) begin
      ref_reset();
    end else begin
      // cancel and clear-all act in their command cycle, never on a due entry
      cancel_request = '0;
      if (cmd.cancel) cancel_request[cmd.cancel_index] = 1'b1;
      if (cmd.clear_all) cancel_request = '1;
      freed   = cancel_request & armed & ~due;

      // a chain's datapath reset takes its BEAM and SATELLITE entries, after a cancel
      cleared = cleared & ~cancel_request;

      // a cancel or a clear in the load cycle takes its entry, which is then not rejected
      if (|(passed & freed)) count_cancel_at_load++;
      passed      = passed & ~freed & ~cleared;

      // the ARM of the previous cycle is judged on the entries armed now
      conflict    = '0;
      late        = 1'b0;
      full        = 1'b0;
      absent      = 1'b0;
      accept      = 1'b0;
      taken       = lowest(~armed & mask_t'((1 << ENTRIES) - 1));
      late_loaded = 1'b0;
      if (ref_arm_waiting) begin
        // an ARM of the three cycles before a load or of the load cycle must
        // also lead the loaded T; judged before the load, its entry is
        // rejected at the load instead
        late = signed_diff(ref_arm_cfg.apply_time, ref_arm_t) < longint'(LEAD_Q);
        late_loaded = ref_arm_near_load &&
            signed_diff(ref_arm_cfg.apply_time, ref_arm_load_t) < longint'(LEAD_Q);
        if (!load_ahead) late = late || late_loaded;
        for (int e = 0; e < ENTRIES; e++) begin
          distance = signed_diff(ref_arm_cfg.apply_time, ref_entry[e].cfg.apply_time);
          peer = ref_entry[e].cfg.chain == ref_arm_cfg.chain ||
              (ref_entry[e].cfg.kind == SW_HANDOVER && ref_arm_cfg.kind == SW_HANDOVER);
          conflict[e] = armed[e] && peer && distance < longint'(FRAME_Q) &&
              distance > -longint'(FRAME_Q);
        end
        full   = armed == mask_t'((1 << ENTRIES) - 1);
        absent = int'(ref_arm_cfg.chain) >= int'(RX_CHAINS);
        accept = !late && conflict == '0 && !full && !absent;
      end

      // receiver modes, with this cycle's apply strobes; a chain's mode
      // machine is in reset while its datapath reset is in effect
      for (int c = 0; c < RX_CHAINS; c++) begin
        if (chain_clear[c]) ref_reset_mode(c);
        else ref_mode_step(c);
      end

      // events
      ref_ev = '0;
      ref_ev.rejected = (ref_arm_waiting && !accept) || |passed;
      ref_ev.reject_reason = {absent, full, |conflict, late || |passed};
      ref_ev.reject_mask = passed;
      ref_ev.cancelled = |freed;
      ref_ev.cancel_mask = freed;
      ref_ev.discarded = |((freed | passed | cleared) & satellite);
      ref_ev.discard_mask = (freed | passed | cleared) & satellite;

      // application, per chain; a HANDOVER leaves the chain's apply alone
      for (int c = 0; c < RX_CHAINS; c++) begin
        ref_apply[c] = '0;
        if (|(due & chain_entries(c))) begin
          due_index = lowest(due & chain_entries(c));
          if (ref_entry[due_index].cfg.kind != SW_HANDOVER) begin
            ref_apply[c].apply     = 1'b1;
            ref_apply[c].new_epoch = ref_entry[due_index].cfg.new_epoch;
            ref_apply[c].tx_epoch  = ref_entry[due_index].cfg.tx_epoch;
            ref_apply[c].new_root  = ref_entry[due_index].cfg.new_root;
            ref_apply[c].zc_root   = ref_entry[due_index].cfg.zc_root;
            ref_sw_load[c]         = ref_entry[due_index].cfg.kind == SW_SATELLITE;
            if (ref_sw_load[c]) begin
              ref_sw_seg[c]       = ref_entry[due_index].seg;
              ref_sw_seg[c].start = ref_entry[due_index].cfg.apply_time;
            end
          end
        end
      end
      repeat (ones(
          due
      )) begin
        if (ref_applied_count != '1) ref_applied_count++;
      end

      // status
      if (ref_arm_waiting) begin
        ref_last_index    = accept ? taken : lowest(conflict);
        ref_last_rejected = !accept;
        ref_last_late     = late;
        ref_last_conflict = |conflict;
        ref_last_absent   = absent;
      end
      repeat (int'(ref_arm_waiting && !accept) + ones(
          passed
      )) begin
        if (ref_rejected_count != '1) ref_rejected_count++;
      end

      // table
      for (int e = 0; e < ENTRIES; e++) begin
        if (freed[e] || due[e] || passed[e] || cleared[e]) ref_entry[e].armed = 1'b0;
      end
      if (accept) begin
        ref_entry[taken].armed        = 1'b1;
        ref_entry[taken].cfg          = ref_arm_cfg;
        ref_entry[taken].seg          = ref_arm_seg;
        ref_entry[taken].late_at_load = load_ahead && late_loaded;
      end

      // the lead of a command is measured from T of the cycle before it
      ref_arm_waiting   = cmd.arm;
      ref_arm_cfg       = cfg;
      ref_arm_seg       = eph_seg;
      ref_arm_t         = ref_t_before;
      ref_arm_near_load = load_ahead || load_now;
      ref_arm_load_t    = load_now ? t : load_t;
    end
    if (rst_n && load_now) count_loads++;
    for (int e = 0; e < ENTRIES; e++)
    count_fresh_rejected += int'(passed[e] && ref_entry[e].late_at_load);
    if (rst_n) count_load_rejected += ones(passed);
    if (rst_n) count_clear_discard += ones(cleared & satellite);
    ref_t_before = t;
  end

  // COMPARISON
  task automatic report(string what);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", checked_cycles, what);
  endtask

  // Index, reason and mask fields are compared only with their flag
  function automatic bit events_match();
    if (ev.rejected !== ref_ev.rejected || ev.cancelled !== ref_ev.cancelled ||
        ev.discarded !== ref_ev.discarded)
      return 0;
    if (ref_ev.rejected && ev.reject_reason !== ref_ev.reject_reason) return 0;
    if (ref_ev.rejected && ev.reject_mask !== ref_ev.reject_mask) return 0;
    if (ref_ev.cancelled && ev.cancel_mask !== ref_ev.cancel_mask) return 0;
    if (ref_ev.discarded && ev.discard_mask !== ref_ev.discard_mask) return 0;
    return 1;
  endfunction

  function automatic bit apply_matches(int c);
    if (chain_apply[c].apply !== ref_apply[c].apply) return 0;
    if (!ref_apply[c].apply) return 1;
    return chain_apply[c].new_epoch === ref_apply[c].new_epoch &&
        chain_apply[c].tx_epoch === ref_apply[c].tx_epoch &&
        chain_apply[c].new_root === ref_apply[c].new_root &&
        chain_apply[c].zc_root === ref_apply[c].zc_root;
  endfunction

  always @(negedge clk) begin
    mask_t   due;
    mask_t   due_chain;
    index_t  due_index;
    logic    switch_due;
    logic    handover_due;
    chain_t  handover_chain;
    tstamp_t handover_time;
    if (check_on) begin
      checked_cycles++;
      due = ref_due();
      handover_due = 1'b0;
      handover_chain = '0;
      handover_time = '0;
      for (int c = 0; c < RX_CHAINS; c++) begin
        due_chain  = due & chain_entries(c);
        due_index  = lowest(due_chain);
        switch_due = due_chain != '0 && ref_entry[due_index].cfg.kind != SW_HANDOVER;
        if (due_chain != '0 && !switch_due) begin
          handover_due   = 1'b1;
          handover_chain = chain_t'(c);
          handover_time  = ref_entry[due_index].cfg.apply_time;
        end
        if (chain_mark[c] !== switch_due)
          report($sformatf("chain %0d mark %b, expected %b at T %h", c, chain_mark[c], switch_due, t
                 ));
        else if (switch_due && chain_mark_index[c] !== due_index)
          report($sformatf(
                 "chain %0d mark of entry %0d, expected %0d", c, chain_mark_index[c], due_index));
        if (chain_applied[c] !== (due_chain != '0))
          report($sformatf(
                 "chain %0d SW_APPLIED %b, expected %b", c, chain_applied[c], due_chain != '0));
        else if (due_chain != '0 && chain_applied_index[c] !== due_index)
          report(
              $sformatf(
              "chain %0d SW_APPLIED entry %0d, expected %0d", c, chain_applied_index[c], due_index
              ));
        if (!apply_matches(c))
          report($sformatf("chain %0d apply %p, expected %p", c, chain_apply[c], ref_apply[c]));
        if (chain_sw_load[c] !== ref_sw_load[c])
          report($sformatf("chain %0d sw_load %b, expected %b", c, chain_sw_load[c], ref_sw_load[c]
                 ));
        if (chain_sw_seg[c] !== ref_sw_seg[c])
          report($sformatf("chain %0d sw_seg differs from the expected segment", c));
        if (chain_mode[c] !== ref_mode[c] || chain_anchor[c] !== ref_anchor[c] ||
            chain_ev_mode[c] !== ref_ev_mode[c] || chain_lock_lost[c] !== ref_lock_lost[c] ||
            chain_timeout[c] !== ref_timeout[c])
          report($sformatf(
                 "chain %0d mode %s anchor %b event %b lock lost %b timeout %b, expected %s %b %b %b %b",
                 c,
                 chain_mode[c].name(),
                 chain_anchor[c],
                 chain_ev_mode[c],
                 chain_lock_lost[c],
                 chain_timeout[c],
                 ref_mode[c].name(),
                 ref_anchor[c],
                 ref_ev_mode[c],
                 ref_lock_lost[c],
                 ref_timeout[c]
                 ));
      end
      if (handover.apply !== handover_due)
        report($sformatf("handover %b, expected %b at T %h", handover.apply, handover_due, t));
      else if (handover_due &&
               (handover.chain !== handover_chain || handover.apply_time !== handover_time))
        report($sformatf(
               "handover %p, expected chain %0d time %h", handover, handover_chain, handover_time));
      if (!events_match()) report($sformatf("event %p, expected %p", ev, ref_ev));
      if (status.armed !== armed_mask() || status.last_index !== ref_last_index ||
          status.last_rejected !== ref_last_rejected || status.last_late !== ref_last_late ||
          status.last_conflict !== ref_last_conflict || status.last_absent !== ref_last_absent ||
          status.applied_count !== ref_applied_count ||
          status.rejected_count !== ref_rejected_count)
        report($sformatf(
               "status %p, expected armed %b index %0d rejected %b late %b conflict %b absent %b counts %0d %0d",
               status,
               armed_mask(),
               ref_last_index,
               ref_last_rejected,
               ref_last_late,
               ref_last_conflict,
               ref_last_absent,
               ref_applied_count,
               ref_rejected_count
               ));

      // scenario counts
      if (mark) begin
        count_marks++;
        last_mark_t = t;
      end
      count_applied += $countones(chain_applied);
      if ($countones(chain_applied) > 1) count_same_sample++;
      if (handover.apply) count_handovers++;
      if (handover.apply && chain_clear != '0) count_handover_in_clear++;
      if (apply.apply && sw_load) count_applied_sat++;
      if (ev.rejected) begin
        count_reject_reason[ev.reject_reason]++;
        for (int bit_index = 0; bit_index < 4; bit_index++)
        count_reason_seen[bit_index] += int'(ev.reject_reason[bit_index]);
      end
      if (ev.cancelled) count_cancelled++;
      if (ev.discarded) count_discarded++;
      count_mode_change += $countones(chain_ev_mode);
      count_anchor += $countones(chain_anchor);
      count_lock_lost += $countones(chain_lock_lost);
      count_timeout += $countones(chain_timeout);
    end
  end

  always @(posedge clk) cycle_number <= cycle_number + 1;

  always @(negedge clk) begin
    if (record_on) begin
      ev_at[cycle_number]            = ev;
      status_at[cycle_number]        = status;
      mark_at[cycle_number]          = mark;
      applied_at[cycle_number]       = chain_applied[0];
      applied_index_at[cycle_number] = chain_applied_index[0];
      t_at[cycle_number]             = t;
    end
  end

  mode_e mode_before[RX_CHAINS];
  always @(posedge clk) begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (check_on && rst_n && chain_mode[c] != mode_before[c])
        count_transition[int'(mode_before[c])][int'(chain_mode[c])]++;
      mode_before[c] <= chain_mode[c];
    end
  end

  // STIMULUS
  function automatic tstamp_t next_step();
    case (steer)
      STEER_FAST_PPM, STEER_SLOW_PPM: begin
        // 23 ppm of 65,536 is 1.507 units per cycle
        ppm_fraction += 1507;
        if (ppm_fraction >= 1000) begin
          ppm_fraction -= 1000;
          return (steer == STEER_FAST_PPM) ? SAMPLE + 2 : SAMPLE - 2;
        end
        return (steer == STEER_FAST_PPM) ? SAMPLE + 1 : SAMPLE - 1;
      end
      STEER_RANDOM: return SAMPLE + tstamp_t'($urandom_range(0, 2000)) - 1000;
      STEER_WILD: return tstamp_t'($urandom_range(1, 32'(STEADY_STEP - 1)));
      default: return SAMPLE;
    endcase
  endfunction

  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cmd         = '0;
      comb_init   = '0;
      acq_applied = '0;
      lol         = '0;
      frame_start = '0;
      t           = t + next_step();
    end
  endtask

  // Checks are made mid-cycle, after the clock edge
  task automatic settle();
    @(negedge clk);
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic eph_seg_t random_seg();
    eph_seg_t seg;
    seg = '0;
    for (int i = 0; i < 4; i++) begin
      seg.doppler[i] = {$urandom, $urandom};
      seg.delay[i]   = {$urandom, $urandom};
    end
    seg.start = {$urandom, $urandom};
    return seg;
  endfunction

  // Stage one switch of any kind and chain and write ARM, optionally with
  // CANCEL or CLEAR_ALL
  task automatic arm_entry(tstamp_t apply_time, sw_kind_e kind, chain_t chain, bit with_cancel = 0,
                           index_t index = 0, bit with_clear = 0);
    cfg.apply_time   = apply_time;
    cfg.tx_epoch     = {$urandom, $urandom};
    cfg.kind         = kind;
    cfg.chain        = chain;
    cfg.new_epoch    = 1'($urandom);
    cfg.new_root     = 1'($urandom);
    cfg.zc_root      = ROOT_W'($urandom_range(1, 1600));
    eph_seg          = random_seg();
    cmd.arm          = 1'b1;
    cmd.cancel       = with_cancel;
    cmd.cancel_index = index;
    cmd.clear_all    = with_clear;
    tick();
  endtask

  // A beam or satellite switch of chain 0
  task automatic arm(tstamp_t apply_time, bit satellite, bit with_cancel = 0, index_t index = 0,
                     bit with_clear = 0);
    arm_entry(apply_time, satellite ? SW_SATELLITE : SW_BEAM, 1'b0, with_cancel, index, with_clear);
  endtask

  task automatic cancel(index_t index);
    cmd.cancel = 1'b1;
    cmd.cancel_index = index;
    tick();
  endtask

  task automatic clear_all();
    cmd.clear_all = 1'b1;
    tick();
  endtask

  // Outcome of the last ARM, two cycles after its command
  task automatic expect_arm(bit accepted, logic [3:0] reason, string what);
    settle();
    expect_true(ev.rejected == !accepted && (accepted || ev.reject_reason == reason), $sformatf(
                "%s: rejected %b reason %b", what, ev.rejected, ev.reject_reason));
    expect_true(status.last_rejected == !accepted, $sformatf("%s: LAST_REJECTED", what));
  endtask

  task automatic wait_marks(int unsigned marks, int unsigned limit);
    int unsigned start = count_marks;
    for (int unsigned i = 0; i < limit && count_marks - start < marks; i++) tick();
    expect_true(count_marks - start == marks, $sformatf(
                "%0d marks of %0d expected", count_marks - start, marks));
  endtask

  // Applications of any kind on any chain
  task automatic wait_applied(int unsigned applied, int unsigned limit);
    int unsigned start = count_applied;
    for (int unsigned i = 0; i < limit && count_applied - start < applied; i++) tick();
    expect_true(count_applied - start == applied, $sformatf(
                "%0d applications of %0d expected", count_applied - start, applied));
  endtask

  task automatic wait_mode(mode_e wanted, string what);
    tick(2);
    settle();
    expect_true(mode == wanted, $sformatf(
                "%s: mode %s, expected %s", what, mode.name(), wanted.name()));
  endtask

  // Datapath reset of chain 0 for a number of cycles in effect; the caller's
  // next command falls in the first cycle after it
  task automatic do_reset(int unsigned cycles);
    chain_clear[0] = 1'b1;
    count_resets++;
    tick(cycles);
    chain_clear[0] = 1'b0;
  endtask

  // Block reset; the caller's next command falls in the first cycle after it
  task automatic block_reset(int unsigned cycles);
    rst_n = 1'b0;
    count_block_resets++;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  // EPOCH LOADS
  // The time base offers the new T in the three cycles before T takes it.
  // Announce from the current cycle, then take it after the given cycles.
  task automatic load_announce(tstamp_t value, int unsigned cycles);
    load_ahead = 1'b1;
    load_t     = value;
    tick(cycles);
  endtask

  // T takes the value in the current cycle, with an optional command
  task automatic load_take(tstamp_t value, sw_cmd_t command = '0);
    load_ahead = 1'b0;
    load_now   = 1'b1;
    t          = value;
    cmd        = command;
    tick();
    load_now = 1'b0;
  endtask

  task automatic load_epoch(tstamp_t value);
    load_announce(value, 3);
    load_take(value);
  endtask

  // CASES
  task automatic run_lead();
    tstamp_t t_before;
    enable = 1'b1;
    tick(4);
    for (int kind = 0; kind < 3; kind++) begin
      steer = steer_e'(kind);
      // one unit short of the lead from T of the cycle before the command
      t_before = t;
      tick();
      arm(t_before + LEAD_Q - 1, 1'b0);
      tick();
      expect_arm(1'b0, 3'b001, "arm one unit inside the lead");
      expect_true(status.last_late && !status.last_conflict, "LAST_LATE after a late arm");
      // the deadline of the previous cycle
      t_before = t;
      tick();
      tick();
      arm(t_before + LEAD_Q, 1'b1);
      tick();
      expect_arm(1'b0, 3'b001, "arm one cycle late");
      // exactly the lead, applied on its sample
      t_before = t;
      tick();
      arm(t_before + LEAD_Q, 1'b1);
      tick();
      expect_arm(1'b1, 3'b000, "arm at the minimum lead");
      expect_true(!status.last_late && status.armed == 4'b0001, "entry 0 armed");
      wait_marks(1, MIN_LEAD + 10);
      tick(3);
    end
    expect_true(status.applied_count == 3 && status.rejected_count == 6, "lead counts");
  endtask

  task automatic run_full();
    tstamp_t base;
    enable = 1'b1;
    steer  = STEER_WILD;
    tick(4);
    base = t + LEAD_Q;
    for (int i = 0; i < ENTRIES; i++) begin
      arm(base + tstamp_t'(i) * 2 * FRAME_Q, i[0]);
      tick();
      expect_arm(1'b1, 3'b000, "filling the table");
      expect_true(status.last_index == 2'(i), "entries fill from the lowest index");
    end
    arm(base + 10 * FRAME_Q, 1'b1);
    tick();
    expect_arm(1'b0, 3'b100, "arm into a full table");
    arm(base + 2 * FRAME_Q + SAMPLE, 1'b1);
    tick();
    expect_arm(1'b0, 3'b110, "arm into a full table that also conflicts");
    expect_true(status.last_index == 2'd1, "LAST_INDEX names the conflicting entry");
    arm(t + SAMPLE, 1'b1);
    tick();
    expect_arm(1'b0, 3'b111, "late, conflicting and full");
    wait_marks(4, 2_000_000);
    tick();
    settle();
    expect_true(count_applied_sat == 2, $sformatf(
                "%0d satellite switches applied, expected 2", count_applied_sat));
    expect_true(status.applied_count == 4 && status.rejected_count == 3, $sformatf(
                "counts %0d applied, %0d rejected, expected 4 and 3",
                status.applied_count,
                status.rejected_count
                ));
  endtask

  task automatic run_conflict();
    tstamp_t base;
    tstamp_t target;
    enable = 1'b1;
    steer  = STEER_NOMINAL;
    tick(4);
    base = t + LEAD_Q + FRAME_Q + 100 * SAMPLE;
    arm(base, 1'b1);
    tick();
    expect_arm(1'b1, 3'b000, "first entry");
    arm(base + FRAME_Q - 1, 1'b0);
    tick();
    expect_arm(1'b0, 3'b010, "one unit inside a frame after");
    expect_true(status.last_conflict && status.last_index == 0, "LAST_CONFLICT names entry 0");
    arm(base - FRAME_Q + 1, 1'b0);
    tick();
    expect_arm(1'b0, 3'b010, "one unit inside a frame before");
    arm(base + FRAME_Q, 1'b0);
    tick();
    expect_arm(1'b1, 3'b000, "exactly one frame after");
    arm(base - FRAME_Q, 1'b1);
    tick();
    expect_arm(1'b1, 3'b000, "exactly one frame before");
    clear_all();
    tick(2);

    // ARMs one and two cycles apart, at times that no freed entry holds
    arm(base + 7 * FRAME_Q, 1'b0);
    arm(base + 7 * FRAME_Q + SAMPLE, 1'b0);
    tick();
    expect_arm(1'b0, 3'b010, "second arm one cycle after the first");
    expect_true(status.armed == 4'b0001, "only the first back-to-back arm is armed");
    arm(base + 3 * FRAME_Q, 1'b0);
    tick();
    arm(base + 3 * FRAME_Q - SAMPLE, 1'b0);
    tick();
    expect_arm(1'b0, 3'b010, "second arm two cycles after the first");
    clear_all();
    tick(2);

    // back to back on the frame edges, with equal low halves
    arm(base + 11 * FRAME_Q, 1'b0);
    arm(base + 12 * FRAME_Q, 1'b0);
    tick();
    expect_arm(1'b1, 3'b000, "second arm exactly one frame after, one cycle later");
    clear_all();
    tick(2);
    arm(base + 11 * FRAME_Q, 1'b0);
    arm(base + 10 * FRAME_Q + 1, 1'b0);
    tick();
    expect_arm(1'b0, 3'b010, "second arm one unit inside a frame before, one cycle later");
    clear_all();
    tick(2);

    // ARM one cycle before the mark conflicts, in the mark or apply cycle it does not
    target = t + LEAD_Q + 10 * SAMPLE;
    arm(target, 1'b1);
    while (signed_diff(t + SAMPLE, target) < 0) tick();
    arm(t + LEAD_Q, 1'b0);
    settle();
    expect_true(mark, "mark in the expected cycle");
    arm(t + LEAD_Q + 5 * SAMPLE, 1'b0);
    settle();
    expect_true(ev.rejected && ev.reject_reason == 3'b010, "arm one cycle before the mark");
    tick();
    expect_arm(1'b1, 3'b000, "arm in the mark cycle");
    wait_marks(1, MIN_LEAD + 100);
    arm(t + LEAD_Q, 1'b0);
    tick();
    expect_arm(1'b1, 3'b000, "arm in the apply cycle");
    clear_all();
    tick(4);
  endtask

  task automatic run_cancel();
    tstamp_t base;
    enable = 1'b1;
    steer  = STEER_WILD;
    tick(4);
    base = t + 2 * LEAD_Q;
    arm(base, 1'b1);
    tick();
    arm(base + 2 * FRAME_Q, 1'b1);
    tick();
    arm(base + 4 * FRAME_Q, 1'b0);
    tick();
    arm(base + 6 * FRAME_Q, 1'b1);
    tick(2);
    settle();
    expect_true(status.armed == 4'b1111, "four entries armed");
    cancel(2'd1);
    settle();
    expect_true(
        ev.cancelled && ev.cancel_mask == 4'b0010 && ev.discarded && ev.discard_mask == 4'b0010,
        "cancel of a satellite entry");
    tick();
    cancel(2'd2);
    settle();
    expect_true(ev.cancelled && ev.cancel_mask == 4'b0100 && !ev.discarded,
                "cancel of a beam entry discards nothing");
    tick();
    cancel(2'd2);
    settle();
    expect_true(!ev.cancelled && !ev.discarded, "cancel of a free entry");
    tick();
    clear_all();
    settle();
    expect_true(ev.cancel_mask == 4'b1001 && ev.discard_mask == 4'b1001, "clear-all");
    tick();

    // ARM with CANCEL moves a switch by less than a frame, ARM with CLEAR_ALL starts over
    arm(base, 1'b1);
    tick();
    arm(base + SAMPLE, 1'b1, 1'b1, 2'd0);
    settle();
    expect_true(ev.cancel_mask == 4'b0001 && ev.discard_mask == 4'b0001,
                "cancel part of ARM+CANCEL");
    tick();
    expect_arm(1'b1, 3'b000, "arm part of ARM+CANCEL");
    arm(base + 2 * FRAME_Q, 1'b0);
    tick();
    arm(base + 3 * SAMPLE, 1'b0, 1'b0, 2'd0, 1'b1);
    tick();
    expect_arm(1'b1, 3'b000, "ARM+CLEAR_ALL");
    expect_true(status.armed == 4'b0001, "one entry after ARM+CLEAR_ALL");
    // a rejected ARM does not undo its cancel
    arm(t + SAMPLE, 1'b0, 1'b1, 2'd0);
    tick();
    expect_arm(1'b0, 3'b001, "late ARM with CANCEL");
    expect_true(status.armed == 4'b0000, "the cancel stands after a rejected ARM");

    // nothing reaches the predictor from cancelled entries
    expect_true(!sw_load && count_applied_sat == 0, "no load before any switch");
    arm(base + 4 * FRAME_Q, 1'b1);
    tick();
    arm(base + 6 * FRAME_Q, 1'b1);
    tick();
    cancel(2'd1);
    tick();
    clear_all();
    for (int i = 0; i < 1_000_000 && signed_diff(t, base + 7 * FRAME_Q) < 0; i++) tick();
    expect_true(count_marks == 0 && !sw_load && sw_seg == '0, "cancelled switches never apply");

    // cancel in the mark cycle: the switch applies
    steer = STEER_NOMINAL;
    base  = t + LEAD_Q;
    arm(base, 1'b1);
    while (signed_diff(t, base) < 0) tick();
    settle();
    expect_true(mark, "mark in the expected cycle");
    cmd.cancel = 1'b1;
    cmd.cancel_index = 2'd0;
    tick();
    settle();
    expect_true(apply.apply && !ev.cancelled && sw_load, "the mark wins over the cancel");
  endtask

  task automatic run_steer();
    for (int kind = 0; kind < 5; kind++) begin
      steer  = steer_e'(kind);
      enable = 1'b1;
      tick(4);
      for (int n = 0; n < 3; n++) begin
        arm(t + LEAD_Q + tstamp_t'($urandom_range(0, 32'hffff_ffff)), 1'($urandom));
        tick();
        arm(t + LEAD_Q + 2 * FRAME_Q + tstamp_t'($urandom), 1'($urandom));
        wait_marks(2, 3 * FRAME_LEN);
      end
    end
    expect_true(count_marks == 30, "every steered switch marked");
  endtask

  // Jumps of T that leave every armed entry ahead of the new T
  task automatic run_jump();
    tstamp_t target;
    enable = 1'b1;
    steer  = STEER_NOMINAL;
    tick(4);

    // forward load short of two entries: both stay and apply on their sample
    target = t + 2 * LEAD_Q;
    arm(target, 1'b1);
    tick();
    arm(target + 2 * FRAME_Q, 1'b0);
    tick(100);
    load_epoch(target - 1000 * SAMPLE);
    settle();
    expect_true(status.armed == 4'b0011 && !ev.rejected, "entries ahead of the load stay armed");
    wait_marks(1, 1100);
    settle();
    expect_true(apply.apply && sw_seg.start == target, "first entry applied after the load");
    load_epoch(target + 2 * FRAME_Q - 300 * SAMPLE);
    wait_marks(1, 400);

    // backward load: the entry stays armed for the second pass
    target = t + 2 * LEAD_Q;
    arm(target, 1'b0);
    tick(1000);
    load_epoch(t - 1000 * LEAD_Q);
    tick(100);
    settle();
    expect_true(status.armed == 4'b0001, "entry armed after a backward load");
    load_epoch(target - 10 * SAMPLE);
    wait_marks(1, 100);
    expect_true(count_load_rejected == 0 && status.rejected_count == 0, "no entry rejected");
  endtask

  // Epoch loads that leave armed entries behind T
  task automatic run_epoch_load();
    tstamp_t     base;
    tstamp_t     next_t;
    int unsigned rejected_before;
    sw_cmd_t     command;
    enable = 1'b1;
    steer  = STEER_NOMINAL;
    tick(4);

    // two entries behind the new T, two ahead of it
    base = t + 2 * LEAD_Q;
    arm(base, 1'b1);
    tick();
    arm(base + 2 * FRAME_Q, 1'b0);
    tick();
    arm(base + 4 * FRAME_Q, 1'b1);
    tick();
    arm(base + 6 * FRAME_Q, 1'b0);
    tick();
    arm(t + SAMPLE, 1'b0);
    tick(2);
    settle();
    expect_true(status.armed == 4'b1111 && status.last_late, "four entries armed, last ARM late");
    load_epoch(base + 3 * FRAME_Q);
    settle();
    expect_true(ev.rejected && ev.reject_reason == 3'b001 && ev.reject_mask == 4'b0011,
                "entries behind the load rejected as late");
    expect_true(ev.discarded && ev.discard_mask == 4'b0001,
                "segment of the rejected satellite entry");
    expect_true(status.armed == 4'b1100 && status.rejected_count == 3, $sformatf(
                "after the load: armed %b, %0d rejected", status.armed, status.rejected_count));
    expect_true(status.last_late && status.last_rejected && status.last_index == 0,
                "the LAST fields keep the last ARM");
    wait_marks(2, 4 * FRAME_LEN);
    expect_true(status.applied_count == 2 && count_applied_sat == 1,
                "only the entries ahead apply");

    // a load onto an entry's time applies it on that sample, one unit past rejects it
    base = t + 2 * LEAD_Q;
    arm(base, 1'b1);
    tick();
    arm(base + 2 * FRAME_Q, 1'b1);
    tick(20);
    load_announce(base, 3);
    load_take(base);
    settle();
    expect_true(status.applied_count == 3 && apply.apply, "entry at the new T applied");
    load_epoch(base + 2 * FRAME_Q + 1);
    settle();
    expect_true(ev.rejected && ev.reject_mask == 4'b0010 && ev.discard_mask == 4'b0010,
                "entry one unit behind the load rejected");

    // a CANCEL in the load cycle takes its entry, which is then not rejected
    base = t + 2 * LEAD_Q;
    arm(base, 1'b1);
    tick();
    arm(base + 2 * FRAME_Q, 1'b0);
    tick();
    arm(base + 4 * FRAME_Q, 1'b1);
    tick(2);
    command = '0;
    command.cancel = 1'b1;
    command.cancel_index = 2'd0;
    load_announce(base + 3 * FRAME_Q, 3);
    load_take(base + 3 * FRAME_Q, command);
    settle();
    expect_true(ev.cancelled && ev.cancel_mask == 4'b0001 && ev.discard_mask == 4'b0001,
                "CANCEL in the load cycle");
    expect_true(ev.rejected && ev.reject_mask == 4'b0010, "the other entry behind rejected");
    expect_true(status.armed == 4'b0100, "the entry ahead stays");

    // an ARM rejected in the load cycle shares the event
    rejected_before = status.rejected_count;
    next_t = base + 5 * FRAME_Q;
    arm(next_t + FRAME_Q + 10 * SAMPLE, 1'b0);
    tick(2);
    load_announce(next_t, 2);
    arm(next_t + 2 * FRAME_Q, 1'b0);
    load_take(next_t);
    settle();
    expect_true(ev.rejected && ev.reject_reason == 3'b011 && ev.reject_mask == 4'b0100,
                "conflicting ARM judged in the load cycle");
    expect_true(
        status.rejected_count == rejected_before + 2 && status.last_conflict && !status.last_late,
        "both rejections counted, LAST fields of the ARM");
    clear_all();
    tick();

    // an ARM judged in the load cycle and one with the table empty
    rejected_before = status.rejected_count;
    base = t + 2 * LEAD_Q;
    next_t = t + 100 * SAMPLE;
    load_announce(next_t, 2);
    arm(base, 1'b0);
    load_take(next_t);
    tick(4);
    expect_true(status.armed == 4'b0001, "ARM judged in the load cycle");
    load_epoch(base + SAMPLE);
    tick(4);
    load_epoch(base + 4 * FRAME_Q);
    tick(4);
    expect_true(status.armed == 4'b0000 && status.rejected_count == rejected_before + 1,
                "one more rejection");
    expect_true(count_load_rejected == 6, $sformatf(
                "%0d entries rejected by loads, expected 6", count_load_rejected));
  endtask

  // Entries filled in the last cycles before an epoch load that leaves them behind
  // ARMs in the cycles around an epoch load. The narrow run keeps to ARMs
  // judged before the load with times behind the loaded T.
  task automatic run_load_fill(bit wide);
    tstamp_t     next_t;
    tstamp_t     when;
    int unsigned rejected_before;
    int unsigned applied_before;
    sw_cmd_t     command;
    enable = 1'b1;
    steer  = STEER_NOMINAL;
    tick(4);
    for (int ahead = 0; ahead < (wide ? 2 : 1); ahead++) begin
      for (int lead = 4; lead >= (wide ? 0 : 2); lead--) begin
        // ARM in cycle L - lead, behind the loaded T or short of it by less than the lead
        rejected_before = status.rejected_count;
        applied_before = status.applied_count;
        next_t = t + 3 * LEAD_Q;
        when = ahead != 0 ? next_t + 1000 * SAMPLE : next_t - 100 * SAMPLE;
        if (lead == 4) begin
          arm(when, 1'b1);
          load_announce(next_t, 3);
          load_take(next_t);
        end else if (lead == 0) begin
          load_announce(next_t, 3);
          cfg.apply_time = when;
          command = '0;
          command.arm = 1'b1;
          load_take(next_t, command);
        end else begin
          load_announce(next_t, 3 - lead);
          arm(when, 1'(lead[0]));
          tick(lead - 1);
          load_take(next_t);
        end
        tick(4);
        settle();
        if (lead == 4 && ahead != 0) begin
          expect_true(status.armed == 4'b0001 && status.rejected_count == rejected_before,
                      "entry of an earlier ARM ahead of the loaded T stays armed");
          wait_marks(1, 1100);
          expect_true(status.applied_count == applied_before + 1, "and applies on its sample");
        end else begin
          expect_true(status.armed == 4'b0000 && status.rejected_count == rejected_before + 1,
                      $sformatf(
                      "ARM %0d cycles before the load, %s the loaded T: rejected",
                      lead,
                      ahead != 0 ? "short of" : "behind"
                      ));
          expect_true(status.applied_count == applied_before, "rejected entries never apply");
        end
        // the ARM of cycle L is armed at the front of the next round
        if (lead == 0) clear_all();
        tick(2);
      end
    end
  endtask

  // ARMS AROUND AN EPOCH LOAD
  // T takes value in cycle L, and the ARM pulses in L + offset (-4 to 2, no
  // ARM otherwise). Its time is lead units after the loaded T, or after T of
  // the write cycle with from_write. With reset_gap set, the datapath reset
  // ends that many cycles before the ARM. Returns in cycle L + 3.
  task automatic load_around_arm(tstamp_t value, int offset, bit from_write, longint lead,
                                 bit satellite, output tstamp_t when, output longint load_cycle,
                                 input int reset_gap = -1);
    tstamp_t t_previous;
    tstamp_t t_current;
    if (reset_gap >= 0) begin
      if (offset - reset_gap < -4) $fatal(1, "reset released before the announcement");
      chain_clear[reset_chain] = 1'b1;
      count_resets++;
      tick();
    end
    load_cycle = cycle_number + 4;
    load_t = value;
    t_previous = t;
    for (int c = -4; c <= 2; c++) begin
      load_ahead = c >= -3 && c <= -1;
      load_now   = c == 0;
      if (c == 0) t = value;
      if (reset_gap >= 0 && c == offset - reset_gap) chain_clear[reset_chain] = 1'b0;
      t_current = t;
      if (c == offset) begin
        when = (from_write ? t_previous : value) + tstamp_t'(lead);
        if (random_kinds) arm_random(when);
        else arm(when, satellite);
      end else tick();
      t_previous = t_current;
    end
    load_now = 1'b0;
  endtask

  task automatic expect_quiet(longint at, string what);
    sw_ev_t seen = ev_at[at];
    expect_true(!seen.rejected && !applied_at[at-1] && !seen.discarded, $sformatf(
                "%s: event %p, applied %b", what, seen, applied_at[at-1]));
  endtask

  task automatic expect_rejection(longint at, logic [3:0] reason, mask_t mask, mask_t discard,
                                  string what);
    sw_ev_t seen = ev_at[at];
    bit     discard_right = seen.discarded == (discard != 0) &&
        (discard == 0 || seen.discard_mask == discard);
    expect_true(
        seen.rejected && seen.reject_reason == reason && seen.reject_mask == mask && discard_right,
        $sformatf(
        "%s: event %p, expected reasons %b mask %b discarded %b", what, seen, reason, mask, discard
        ));
  endtask

  // LAST fields and counts of a recorded cycle
  task automatic expect_status(longint at, mask_t armed, logic rejected, logic late,
                               int unsigned rejected_count, string what);
    sw_status_t seen = status_at[at];
    expect_true(
        seen.armed == armed && seen.last_rejected == rejected && seen.last_late == late &&
                    !seen.last_conflict && seen.rejected_count == rejected_count,
        $sformatf(
        "%s: status %p, expected armed %b rejected %b late %b, %0d rejected",
        what,
        seen,
        armed,
        rejected,
        late,
        rejected_count
        ));
  endtask

  // An accepted switch applies on the sample of its time and on no other
  task automatic expect_applied_on(tstamp_t when, string what);
    int unsigned applied_before = status.applied_count;
    wait_marks(1, MIN_LEAD + 100);
    expect_true(last_mark_t == when, $sformatf(
                "%s: marked at T %h, expected %h", what, last_mark_t, when));
    tick(2);
    settle();
    expect_true(status.applied_count == applied_before + 1 && status.armed == '0, $sformatf(
                "%s: %0d applied", what, status.applied_count));
  endtask

  // A rejected switch never marks, also after its time has passed
  task automatic expect_never_applied(tstamp_t when, string what);
    int unsigned marks_before = count_marks;
    while (signed_diff(t, when + 10 * SAMPLE) < 0) tick();
    expect_true(count_marks == marks_before, $sformatf("%s: applied after its rejection", what));
  endtask

  task automatic next_round();
    clear_all();
    tick(2);
  endtask

  task automatic run_load_window();
    tstamp_t     value;
    tstamp_t     when;
    tstamp_t     older;
    longint      load_cycle;
    sw_ev_t      seen;
    int unsigned rejected;
    int unsigned applied;
    enable    = 1'b1;
    steer     = STEER_NOMINAL;
    record_on = 1'b1;
    tick(4);

    // ARM written one cycle before the load, one unit short of the loaded T's lead
    rejected = status.rejected_count;
    value = t + 8 * FRAME_Q;
    load_around_arm(value, 0, 1'b0, longint'(LEAD_Q) - 1, 1'b1, when, load_cycle);
    tick(3);
    settle();
    expect_quiet(load_cycle + 1, "nothing behind the load");
    expect_rejection(load_cycle + 2, 3'b001, '0, '0,
                     "ARM written one cycle before the load, short of the loaded T");
    expect_status(load_cycle + 2, '0, 1'b1, 1'b1, rejected + 1,
                  "ARM written one cycle before the load, short of the loaded T");
    expect_never_applied(when, "ARM written one cycle before the load");

    // the same write exactly at the lead from the loaded T
    next_round();
    value = t + 8 * FRAME_Q;
    load_around_arm(value, 0, 1'b0, longint'(LEAD_Q), 1'b0, when, load_cycle);
    tick(3);
    settle();
    expect_quiet(load_cycle + 2, "ARM written one cycle before the load at the exact lead");
    expect_status(load_cycle + 2, 4'b0001, 1'b0, 1'b0, rejected + 1,
                  "ARM written one cycle before the load at the exact lead");
    expect_applied_on(when, "ARM written one cycle before the load at the exact lead");

    // ARM written in the load cycle, against the new T: forward, one unit short
    next_round();
    rejected = status.rejected_count;
    value = t + 8 * FRAME_Q;
    load_around_arm(value, 1, 1'b1, longint'(LEAD_Q) - 1, 1'b0, when, load_cycle);
    tick(3);
    settle();
    expect_true(when == value + LEAD_Q - 1, "ARM in the load cycle measures from the loaded T");
    expect_quiet(load_cycle + 2, "before the judgement of an ARM written in the load cycle");
    expect_rejection(load_cycle + 3, 3'b001, '0, '0,
                     "ARM written in the load cycle, one unit short");
    expect_status(load_cycle + 3, '0, 1'b1, 1'b1, rejected + 1,
                  "ARM written in the load cycle, one unit short");

    // backward, at the exact lead from the new T and behind the old one
    next_round();
    value = t - 4 * LEAD_Q;
    load_around_arm(value, 1, 1'b1, longint'(LEAD_Q), 1'b1, when, load_cycle);
    tick(3);
    settle();
    expect_quiet(load_cycle + 3, "ARM written in the load cycle of a backward load");
    expect_status(load_cycle + 3, 4'b0001, 1'b0, 1'b0, rejected + 1,
                  "ARM written in the load cycle of a backward load");
    expect_applied_on(when, "ARM written in the load cycle of a backward load");

    // ARM written one cycle after the load: forward one unit short, backward exact
    next_round();
    value = t + 8 * FRAME_Q;
    load_around_arm(value, 2, 1'b1, longint'(LEAD_Q) - 1, 1'b1, when, load_cycle);
    tick(3);
    settle();
    expect_true(when == value + SAMPLE + LEAD_Q - 1, "ARM after the load measures from the new T");
    expect_quiet(load_cycle + 3, "before the judgement of an ARM written after the load");
    expect_rejection(load_cycle + 4, 3'b001, '0, '0,
                     "ARM written one cycle after the load, one unit short");
    expect_status(load_cycle + 4, '0, 1'b1, 1'b1, rejected + 2,
                  "ARM written one cycle after the load, one unit short");
    next_round();
    value = t - 4 * LEAD_Q;
    load_around_arm(value, 2, 1'b1, longint'(LEAD_Q), 1'b0, when, load_cycle);
    tick(3);
    settle();
    expect_status(load_cycle + 4, 4'b0001, 1'b0, 1'b0, rejected + 2,
                  "ARM written one cycle after a backward load at the exact lead");
    expect_applied_on(when, "ARM written one cycle after a backward load at the exact lead");

    // an older entry that leads the loaded T by less than the lead stays
    next_round();
    rejected = status.rejected_count;
    value = t + 8 * FRAME_Q;
    arm(value + 1000 * SAMPLE, 1'b1);
    tick(4);
    load_around_arm(value, 99, 1'b0, 0, 1'b0, when, load_cycle);
    tick(3);
    settle();
    expect_quiet(load_cycle + 1, "older entry short of the loaded T's lead");
    expect_status(load_cycle + 1, 4'b0001, 1'b0, 1'b0, rejected,
                  "older entry short of the loaded T's lead");
    expect_applied_on(value + 1000 * SAMPLE, "older entry short of the loaded T's lead");
    expect_true(sw_load && sw_seg.start == value + 1000 * SAMPLE,
                "older satellite entry loads its segment");

    // entries filled just before the load and short of the loaded T's lead
    // are rejected at the load, and the LAST fields keep the accepted ARM
    next_round();
    value = t + 8 * FRAME_Q;
    load_around_arm(value, -3, 1'b0, 1000 * longint'(SAMPLE), 1'b1, when, load_cycle);
    tick(3);
    settle();
    expect_quiet(load_cycle - 1, "ARM written four cycles before the load");
    expect_status(load_cycle - 1, 4'b0001, 1'b0, 1'b0, rejected,
                  "ARM written four cycles before the load");
    expect_rejection(load_cycle + 1, 3'b001, 4'b0001, 4'b0001,
                     "entry of an ARM written four cycles before the load");
    expect_status(load_cycle + 1, '0, 1'b0, 1'b0, rejected + 1,
                  "entry of an ARM written four cycles before the load");
    expect_never_applied(when, "entry of an ARM written four cycles before the load");
    next_round();
    value = t + 8 * FRAME_Q;
    load_around_arm(value, -2, 1'b0, longint'(LEAD_Q) - 1, 1'b0, when, load_cycle);
    tick(3);
    settle();
    expect_quiet(load_cycle, "ARM written three cycles before the load");
    expect_status(load_cycle, 4'b0001, 1'b0, 1'b0, rejected + 1,
                  "ARM written three cycles before the load");
    expect_rejection(load_cycle + 1, 3'b001, 4'b0001, '0,
                     "entry one unit short of the loaded T's lead");
    expect_status(load_cycle + 1, '0, 1'b0, 1'b0, rejected + 2,
                  "entry one unit short of the loaded T's lead");
    next_round();
    value = t + 8 * FRAME_Q;
    load_around_arm(value, -2, 1'b0, longint'(LEAD_Q), 1'b1, when, load_cycle);
    tick(3);
    settle();
    expect_quiet(load_cycle + 1, "entry exactly at the loaded T's lead");
    expect_status(load_cycle + 1, 4'b0001, 1'b0, 1'b0, rejected + 2,
                  "entry exactly at the loaded T's lead");
    expect_applied_on(when, "entry exactly at the loaded T's lead");

    // an older entry exactly on the loaded T applies in the load cycle
    next_round();
    rejected = status.rejected_count;
    value = t + 8 * FRAME_Q;
    arm(value, 1'b1);
    tick(4);
    load_around_arm(value, 99, 1'b0, 0, 1'b0, when, load_cycle);
    tick(3);
    settle();
    expect_true(
        mark_at[load_cycle] && t_at[load_cycle] == value, $sformatf(
        "older entry on the loaded T: mark %b at T %h", mark_at[load_cycle], t_at[load_cycle]));
    expect_true(!mark_at[load_cycle-1] && !mark_at[load_cycle+1],
                "older entry on the loaded T marked once");
    seen = ev_at[load_cycle+1];
    expect_true(applied_at[load_cycle] && applied_index_at[load_cycle] == 0 && !seen.rejected,
                $sformatf("older entry on the loaded T: event %p", seen));
    expect_status(load_cycle + 1, '0, 1'b0, 1'b0, rejected, "older entry on the loaded T applied");
    expect_true(sw_load && sw_seg.start == value, "older entry on the loaded T loads its segment");
    applied = status.applied_count;

    // an entry exactly on the loaded T whose ARM was written three or four
    // cycles before the load is rejected at the load, and one written five
    // cycles before applies in the load cycle
    for (int offset = -3; offset <= -2; offset++) begin
      next_round();
      rejected = status.rejected_count;
      value = t + 8 * FRAME_Q;
      load_around_arm(value, offset, 1'b0, 0, 1'b1, when, load_cycle);
      tick(3);
      settle();
      expect_status(load_cycle, 4'b0001, 1'b0, 1'b0, rejected, $sformatf(
                    "ARM on the loaded T written %0d cycles before the load", 1 - offset));
      expect_true(
          !mark_at[load_cycle], $sformatf(
          "entry on the loaded T of an ARM written %0d cycles before the load marked", 1 - offset));
      expect_rejection(
          load_cycle + 1, 3'b001, 4'b0001, 4'b0001, $sformatf(
          "entry on the loaded T of an ARM written %0d cycles before the load", 1 - offset));
      expect_status(load_cycle + 1, '0, 1'b0, 1'b0, rejected + 1, $sformatf(
                    "entry on the loaded T of an ARM written %0d cycles before the load", 1 - offset
                    ));
      expect_true(
          !applied_at[load_cycle] && status.applied_count == applied, $sformatf(
          "entry on the loaded T of an ARM written %0d cycles before the load applied", 1 - offset
          ));
    end
    next_round();
    rejected = status.rejected_count;
    value = t + 8 * FRAME_Q;
    load_around_arm(value, -4, 1'b0, 0, 1'b0, when, load_cycle);
    tick(3);
    settle();
    expect_true(mark_at[load_cycle] && applied_at[load_cycle], $sformatf(
                "entry on the loaded T of an ARM written five cycles before the load: mark %b, applied %b",
                mark_at[load_cycle],
                applied_at[load_cycle]
                ));
    expect_status(load_cycle + 1, '0, 1'b0, 1'b0, rejected,
                  "entry on the loaded T of an ARM written five cycles before the load");
    applied = status.applied_count;

    // an ARM exactly on the loaded T judged in the load cycle shares the
    // load's event with an older entry behind the new T
    next_round();
    value = t + 8 * FRAME_Q;
    older = value - 2 * FRAME_Q;
    arm(older, 1'b1);
    tick(4);
    load_around_arm(value, -1, 1'b0, 0, 1'b0, when, load_cycle);
    tick(3);
    settle();
    expect_rejection(load_cycle + 1, 3'b001, 4'b0001, 4'b0001,
                     "ARM on the loaded T written two cycles before the load");
    expect_status(load_cycle + 1, '0, 1'b1, 1'b1, rejected + 2,
                  "ARM on the loaded T written two cycles before the load");
    expect_quiet(load_cycle + 2, "after the shared event");
    expect_true(!mark_at[load_cycle], "ARM on the loaded T never marks");

    // and judged after the load it is rejected by itself
    next_round();
    value = t + 8 * FRAME_Q;
    load_around_arm(value, 0, 1'b0, 0, 1'b1, when, load_cycle);
    tick(3);
    settle();
    expect_quiet(load_cycle + 1, "load without entries");
    expect_rejection(load_cycle + 2, 3'b001, '0, '0,
                     "ARM on the loaded T written one cycle before the load");
    expect_status(load_cycle + 2, '0, 1'b1, 1'b1, rejected + 3,
                  "ARM on the loaded T written one cycle before the load");
    expect_true(!mark_at[load_cycle], "ARM on the loaded T never marks");

    record_on = 1'b0;
  endtask

  // The first ARM after a datapath reset that ends around a load follows the
  // same rules. It comes gap cycles after the release, 1000 samples short of
  // the loaded T's lead.
  task automatic run_load_reset(int gap);
    tstamp_t     value;
    tstamp_t     when;
    longint      load_cycle;
    string       what;
    int unsigned rejected;
    enable    = 1'b1;
    steer     = STEER_NOMINAL;
    record_on = 1'b1;
    tick(4);
    for (int offset = -3; offset <= 0; offset++) begin
      rejected = status.rejected_count;
      value = t + 8 * FRAME_Q;
      load_around_arm(value, offset, 1'b0, 1000 * longint'(SAMPLE), 1'b1, when, load_cycle, gap);
      tick(3);
      settle();
      what = $sformatf("ARM written %0d cycles before the load, %0d cycles after a reset",
                       1 - offset, gap);
      if (offset <= -2) begin
        expect_status(load_cycle, 4'b0001, 1'b0, 1'b0, rejected, what);
        expect_rejection(load_cycle + 1, 3'b001, 4'b0001, 4'b0001, what);
        expect_status(load_cycle + 1, '0, 1'b0, 1'b0, rejected + 1, what);
      end else begin
        expect_rejection(load_cycle + offset + 2, 3'b001, '0, '0, what);
        expect_status(load_cycle + offset + 2, '0, 1'b1, 1'b1, rejected + 1, what);
        expect_quiet(load_cycle + 1 - offset, what);
      end
      expect_never_applied(when, what);
    end
    record_on = 1'b0;
  endtask

  task automatic switch_in(mode_e wanted);
    arm(t + LEAD_Q + tstamp_t'($urandom_range(0, 32'hffff_ffff)), 1'($urandom));
    wait_marks(1, MIN_LEAD);
    settle();
    expect_true(apply.apply, "apply after the mark");
    tick();
    settle();
    expect_true(mode == wanted, $sformatf(
                "switch moved the mode to %s, expected %s", mode.name(), wanted.name()));
  endtask

  task automatic run_modes();
    int unsigned timeouts;
    steer = STEER_WILD;
    holdover_timeout = 16'd3;
    tick(3);
    settle();
    expect_true(mode == MODE_DISABLED, "DISABLED after reset");

    // DISABLED, ACQUIRE, SYNC, TRACK, HOLDOVER, SYNC
    enable = 1'b1;
    wait_mode(MODE_ACQUIRE, "enable without bypass");
    tick();
    wait_mode(MODE_ACQUIRE, "failed acquisition");
    acq_applied = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_SYNC && anchor, "acquisition result anchors into SYNC");
    comb_init = 1'b1;
    wait_mode(MODE_TRACK, "comb init");
    lol = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_HOLDOVER && lock_lost, "loss of lock");

    // holdover timeout after three frames, once, while attempts go on
    timeouts = count_timeout;
    for (int f = 0; f < 6; f++) begin
      frame_start = 1'b1;
      tick(50);
      expect_true(count_timeout - timeouts == (f >= 2 ? 1 : 0), "holdover timeout once");
    end
    // a timeout lowered below the count fires again only in a new episode
    holdover_timeout = 16'd1;
    frame_start = 1'b1;
    tick(5);
    expect_true(count_timeout - timeouts == 1, "no second timeout in one episode");
    acq_applied = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_SYNC && anchor, "holdover reacquired");

    // a timeout lowered below the count of a new episode fires at the next frame start
    comb_init = 1'b1;
    tick(2);
    lol = 1'b1;
    tick(2);
    holdover_timeout = 16'd10;
    timeouts = count_timeout;
    repeat (3) begin
      frame_start = 1'b1;
      tick(10);
    end
    holdover_timeout = 16'd2;
    tick(10);
    expect_true(count_timeout == timeouts, "no timeout before the next frame start");
    frame_start = 1'b1;
    tick(3);
    expect_true(count_timeout - timeouts == 1, "a lowered timeout fires at the next frame start");
    acq_applied = 1'b1;
    tick(2);
    settle();
    expect_true(mode == MODE_SYNC, "second holdover reacquired");
    holdover_timeout = 16'd3;

    // SYNC without a comb init falls back on the third frame start
    for (int f = 0; f < SYNC_FRAME_STARTS; f++) begin
      settle();
      expect_true(mode == MODE_SYNC, "SYNC waits for the comb");
      frame_start = 1'b1;
      tick(20);
    end
    settle();
    expect_true(mode == MODE_ACQUIRE, "SYNC timed out to ACQUIRE");

    // switches in every mode
    switch_in(MODE_ACQUIRE);
    acq_applied = 1'b1;
    tick(2);
    switch_in(MODE_ACQUIRE);
    acq_applied = 1'b1;
    tick(2);
    comb_init = 1'b1;
    tick(2);
    switch_in(MODE_ACQUIRE);
    acq_applied = 1'b1;
    tick(2);
    comb_init = 1'b1;
    tick(2);
    lol = 1'b1;
    tick(2);
    settle();
    expect_true(mode == MODE_HOLDOVER, "HOLDOVER before the switch");
    switch_in(MODE_ACQUIRE);

    // a switch while disabled applies and leaves the mode alone
    enable = 1'b0;
    tick(2);
    switch_in(MODE_DISABLED);

    // acquisition result and apply in one cycle: the switch wins
    enable = 1'b1;
    tick(2);
    arm(t + LEAD_Q, 1'b0);
    wait_marks(1, MIN_LEAD);
    acq_applied = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_ACQUIRE && !anchor, "apply wins over the acquisition result");

    // ENABLE low in the apply cycle
    arm(t + LEAD_Q, 1'b0);
    wait_marks(1, MIN_LEAD);
    enable = 1'b0;
    tick();
    settle();
    expect_true(mode == MODE_DISABLED, "disable wins over the apply strobe");

    // bypass into SYNC, disable from every mode
    acq_bypass = 1'b1;
    tick(2);
    enable = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_SYNC && anchor, "bypass");
    enable = 1'b0;
    wait_mode(MODE_DISABLED, "disable from SYNC");
    acq_bypass = 1'b0;
    enable = 1'b1;
    tick(2);
    acq_applied = 1'b1;
    tick(2);
    comb_init = 1'b1;
    tick(2);
    enable = 1'b0;
    wait_mode(MODE_DISABLED, "disable from TRACK");
    enable = 1'b1;
    tick(2);
    acq_applied = 1'b1;
    tick(2);
    comb_init = 1'b1;
    tick(2);
    lol = 1'b1;
    tick(2);
    enable = 1'b0;
    wait_mode(MODE_DISABLED, "disable from HOLDOVER");
    enable = 1'b1;
    tick(2);
    enable = 1'b0;
    wait_mode(MODE_DISABLED, "disable from ACQUIRE");
    expect_true(
        count_transition[MODE_TRACK][MODE_HOLDOVER] > 0 &&
                    count_transition[MODE_HOLDOVER][MODE_SYNC] > 0 &&
                    count_transition[MODE_SYNC][MODE_ACQUIRE] > 0 &&
                    count_transition[MODE_HOLDOVER][MODE_ACQUIRE] > 0 &&
                    count_transition[MODE_TRACK][MODE_ACQUIRE] > 0 &&
                    count_transition[MODE_HOLDOVER][MODE_DISABLED] > 0 &&
                    count_transition[MODE_ACQUIRE][MODE_DISABLED] > 0,
        "every transition seen");
  endtask

  // Mode-table conditions that meet in one cycle
  task automatic run_mode_order();
    int unsigned timeouts;
    steer = STEER_NOMINAL;
    holdover_timeout = 16'd2;
    tick(3);

    // a comb init in the cycle of the third frame start in SYNC goes to TRACK
    acq_bypass = 1'b1;
    enable = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_SYNC, "bypass into SYNC");
    repeat (2) begin
      frame_start = 1'b1;
      tick(5);
    end
    settle();
    expect_true(mode == MODE_SYNC, "SYNC after two frame starts");
    frame_start = 1'b1;
    comb_init   = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_TRACK && ev_mode && !anchor, $sformatf(
                "comb init with the third frame start in SYNC: mode %s", mode.name()));

    // the frame start of the cycle that leaves HOLDOVER counts there and
    // raises the timeout, and SYNC still allows three more
    lol = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_HOLDOVER, "loss of lock");
    frame_start = 1'b1;
    tick(5);
    timeouts = count_timeout;
    acq_applied = 1'b1;
    frame_start = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_SYNC && anchor && holdover_event, $sformatf(
                "frame start leaving HOLDOVER: mode %s, timeout %b", mode.name(), holdover_event));
    repeat (2) begin
      frame_start = 1'b1;
      tick(5);
    end
    settle();
    expect_true(mode == MODE_SYNC, "the frame start that left HOLDOVER is not one of SYNC's three");
    frame_start = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_ACQUIRE && ev_mode, "third frame start in SYNC");
    expect_true(count_timeout == timeouts + 1, "one holdover timeout");

    // below the timeout the leaving frame start raises nothing
    acq_applied = 1'b1;
    tick();
    comb_init = 1'b1;
    tick();
    lol = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_HOLDOVER, "second holdover");
    acq_applied = 1'b1;
    frame_start = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_SYNC && !holdover_event, "first frame start leaving HOLDOVER");
    repeat (2) begin
      frame_start = 1'b1;
      tick(5);
    end
    settle();
    expect_true(mode == MODE_SYNC, "two frame starts in SYNC after the second holdover");
    frame_start = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_ACQUIRE && count_timeout == timeouts + 1,
                "third frame start in SYNC after the second holdover");
  endtask

  task automatic run_reset();
    tstamp_t     base;
    int unsigned marks;
    int unsigned discards;
    count_t      applied;
    enable = 1'b1;
    steer  = STEER_WILD;
    tick(4);
    base = t + 2 * LEAD_Q;
    arm(base, 1'b1);
    tick();
    arm(base + 2 * FRAME_Q, 1'b0);
    tick();
    arm(base + 4 * FRAME_Q, 1'b1);
    tick(100);
    chain_clear[0] = 1'b1;
    tick();
    settle();
    expect_true(ev.discarded && ev.discard_mask == 4'b0101 && !ev.cancelled,
                "reset reports the satellite entries it clears");
    tick(2);
    settle();
    expect_true(!ev.discarded && status.armed == '0, "table empty in reset");
    expect_true(status.applied_count == 0 && !status.last_rejected && status.last_index == 2,
                "the datapath reset keeps the counts and the LAST fields");
    chain_clear[0] = 1'b0;
    arm(base + SAMPLE, 1'b0);
    tick();
    expect_arm(1'b1, 3'b000, "arm in the first cycle after reset");
    wait_marks(1, 4 * MIN_LEAD);
    expect_true(!sw_load, "the cleared satellite entry never loads");
    for (int i = 0; i < 1_000_000 && signed_diff(t, base + 5 * FRAME_Q) < 0; i++) tick();
    expect_true(count_marks == 1, "cleared entries never mark");

    // reset in the mark cycle and in the apply cycle
    steer    = STEER_NOMINAL;
    marks    = count_marks;
    discards = count_clear_discard;
    for (int delay = 0; delay < 2; delay++) begin
      base = t + LEAD_Q;
      arm(base, 1'b1);
      while (signed_diff(t, base) < 0) tick();
      tick(delay);
      do_reset(2);
      cancel(2'd0);
      tick(5);
    end
    expect_true(count_clear_discard == discards + 1 && count_marks == marks + 1,
                "resets around the mark");

    // reset in the cycle that judges an ARM, CANCEL and ARM in the first cycle after
    applied = status.applied_count;
    base = t + 2 * LEAD_Q;
    arm(base, 1'b1);
    do_reset(1);
    arm(base + 2 * FRAME_Q, 1'b1, 1'b1, 2'd0);
    tick();
    expect_arm(1'b1, 3'b000, "ARM with CANCEL in the first cycle after reset");
    expect_true(status.armed == 4'b0001 && status.applied_count == applied,
                "only the new entry armed");

    // the block reset clears the table, the counts and the LAST fields
    arm(t + SAMPLE, 1'b0);
    tick();
    expect_arm(1'b0, 3'b001, "late ARM before the block reset");
    block_reset(2);
    settle();
    expect_true(status == '0 && !ev.discarded && !ev.rejected, $sformatf(
                "status %p after the block reset", status));
    arm(base + 4 * FRAME_Q, 1'b1);
    tick();
    expect_arm(1'b1, 3'b000, "arm in the first cycle after the block reset");
    expect_true(status.armed == 4'b0001 && status.applied_count == 0,
                "one entry after the block reset");
  endtask

  // Random traffic; with loads set, T also takes epoch loads that may leave
  // entries behind. Entries of every kind name random chains, a chain that
  // the build does not have now and then, and the chains take datapath
  // resets of their own.
  task automatic run_random(int unsigned cycles, bit loads);
    int unsigned draw;
    tstamp_t     near;
    index_t      armed_index;
    sw_cmd_t     load_command;
    longint      lead;
    tstamp_t     arm_time;
    longint      load_cycle;
    int          offset;
    int          gap;
    int          chain;
    mask_t       armed;
    random_kinds = 1'b1;
    enable = '1;
    for (int c = 0; c < RX_CHAINS; c++) holdover_timeout[c] = 16'd2;
    for (int unsigned i = 0; i < cycles; i++) begin
      if (i % 200_000 == 0) steer = steer_e'($urandom_range(0, 4));
      draw  = $urandom_range(0, 99_999);
      chain = $urandom_range(0, RX_CHAINS - 1);
      if (draw < 50) begin
        // times around the lead and around the armed entries, and on the
        // time of an armed entry
        armed = status.armed;
        armed_index = index_t'($urandom_range(0, ENTRIES - 1));
        while (armed != '0 && !armed[armed_index]) armed_index = index_t'(armed_index + 1);
        case ($urandom_range(
            0, 4
        ))
          0: near = t + LEAD_Q - tstamp_t'($urandom_range(0, 2 * 65540)) + 65540;
          1: near = t + LEAD_Q + tstamp_t'($urandom_range(0, 8)) * FRAME_Q;
          2:
          near = armed != 0 ? ref_entry[armed_index].cfg.apply_time + FRAME_Q -
              tstamp_t'($urandom_range(0, 2)) : t + LEAD_Q;
          3: near = armed != 0 ? ref_entry[armed_index].cfg.apply_time : t + LEAD_Q;
          default: near = t + LEAD_Q + tstamp_t'($urandom_range(0, 32'hffff_ffff)) * 16;
        endcase
        // on the two-chain build, a third of the ARMs on an armed time name the other chain
        if (RX_CHAINS > 1 && armed != 0 && near == ref_entry[armed_index].cfg.apply_time &&
            $urandom_range(
                0, 2
            ) == 0)
          arm_entry(near, $urandom_range(0, 1) != 0 ? SW_SATELLITE : SW_BEAM,
                    !ref_entry[armed_index].cfg.chain);
        else
          arm_random(near, $urandom_range(0, 49) == 0, index_t'($urandom), $urandom_range(0, 199
                     ) == 0);
        // SW_CMD writes complete at least two cycles apart
        tick();
      end else if (draw < 52) begin
        cancel(index_t'($urandom));
        tick();
      end else if (draw < 53 && RX_CHAINS > 1) begin
        // a pair of entries of both chains on one time, often in a cleared table
        if ($urandom_range(0, 1) != 0) begin
          clear_all();
          tick();
        end
        near = t + LEAD_Q + 1000 * SAMPLE + tstamp_t'($urandom_range(0, 32'hffff_ffff));
        arm_random(near);
        tick();
        arm_entry(near, $urandom_range(0, 1) != 0 ? SW_SATELLITE : SW_BEAM, !cfg.chain);
        tick();
      end else if (draw < 53) begin
        cancel(index_t'($urandom));
        tick();
      end else if (draw < 54) begin
        clear_all();
        tick();
      end else if (loads && draw < 56) begin
        // forward by up to six frames or back by up to one, sometimes with a
        // cancel in the load cycle
        if ($urandom_range(0, 3) != 0)
          near = t + tstamp_t'($urandom_range(1, 6 * FRAME_LEN)) * SAMPLE;
        else near = t - tstamp_t'($urandom_range(0, FRAME_LEN)) * SAMPLE;
        if ($urandom_range(0, 1) != 0) begin
          // an ARM in the cycles around the load, near the lead of either T
          // or on the loaded T
          case ($urandom_range(
              0, 3
          ))
            0: lead = longint'(LEAD_Q) - 1;
            1: lead = longint'(LEAD_Q);
            2: lead = 0;
            default: lead = longint'(LEAD_Q) + longint'($urandom_range(0, 2)) - 1;
          endcase
          // the table is often full, so half of these start from a cleared one
          if ($urandom_range(0, 1) != 0) begin
            clear_all();
            tick();
          end
          // a quarter of them are the first command after a datapath reset
          offset = $urandom_range(0, 6) - 4;
          gap = offset > -4 && $urandom_range(0, 3) == 0 ? 1 : -1;
          reset_chain = chain;
          load_around_arm(near, offset, 1'($urandom), lead, 1'($urandom), arm_time, load_cycle,
                          gap);
          count_window_arms++;
        end else begin
          load_command = '0;
          load_command.cancel = $urandom_range(0, 3) == 0;
          load_command.cancel_index = index_t'($urandom);
          load_command.clear_all = $urandom_range(0, 15) == 0;
          load_announce(near, 3);
          // a chain's datapath reset may begin with the load
          if ($urandom_range(0, 7) == 0) chain_clear[chain] = 1'b1;
          load_take(near, load_command);
          chain_clear[chain] = 1'b0;
        end
        tick();
      end else begin
        if (draw >= 100 && draw < 300) acq_applied[chain] = 1'b1;
        if (draw >= 300 && draw < 400) comb_init[chain] = 1'b1;
        if (draw >= 400 && draw < 430) lol[chain] = 1'b1;
        if (draw >= 500 && draw < 560) frame_start[chain] = 1'b1;
        if (draw >= 600 && draw < 605) enable[chain] = !enable[chain];
        if (draw >= 700 && draw < 710) acq_bypass[chain] = !acq_bypass[chain];
        if (draw >= 800 && draw < 802) holdover_timeout[chain] = 16'($urandom_range(0, 4));
        if (draw == 900) begin
          chain_reset(chain, $urandom_range(1, 3));
          // a command in the first cycle after the reset
          if ($urandom_range(0, 1) != 0)
            arm_random(t + LEAD_Q + tstamp_t'($urandom_range(0, 32'hffff_ffff)));
          else cancel(index_t'($urandom));
        end else if (draw == 901 && $urandom_range(0, 3) == 0) begin
          block_reset($urandom_range(1, 3));
        end else tick();
      end
    end
    $display(
        "random run: %0d applied (%0d HANDOVER, %0d samples with two), rejections late %0d conflict %0d full %0d absent %0d, %0d cancels, %0d resets, %0d block resets, %0d satellite entries cleared, %0d loads, %0d load rejections, %0d cancels at a load, %0d ARMs around a load, %0d of their entries rejected at the load",
        count_applied, count_handovers, count_same_sample, count_reason_seen[0],
        count_reason_seen[1], count_reason_seen[2], count_reason_seen[3], count_cancelled,
        count_resets, count_block_resets, count_clear_discard, count_loads, count_load_rejected,
        count_cancel_at_load, count_window_arms, count_fresh_rejected);
    expect_true(
        count_marks > 5 && count_reason_seen[0] > 0 && count_reason_seen[1] > 0 &&
            count_reason_seen[2] > 0 && count_reason_seen[3] > 0 == (RX_CHAINS == 1) &&
            count_cancelled > 0 && count_discarded > 0 && count_resets > 20 &&
            count_block_resets > 0 && count_clear_discard > 0 && count_handovers > 0 &&
            (RX_CHAINS == 1 || count_same_sample > 0) && (!loads || (count_load_rejected > 0 &&
            count_cancel_at_load > 0 && count_window_arms > 0 && count_fresh_rejected > 0)),
        "random run reached every case");
  endtask

  // Short directed sequence of the mode table without switches
  task automatic run_bypass();
    acq_bypass = 1'b1;
    enable = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_SYNC && anchor, "enable with bypass");
    comb_init = 1'b1;
    wait_mode(MODE_TRACK, "comb init");
    acq_bypass = 1'b0;
    wait_mode(MODE_TRACK, "bypass cleared in TRACK");
    enable = 1'b0;
    wait_mode(MODE_DISABLED, "disable from TRACK");
    enable = 1'b1;
    comb_init = 1'b1;
    wait_mode(MODE_ACQUIRE, "enable without bypass");
    acq_bypass = 1'b1;
    wait_mode(MODE_ACQUIRE, "bypass set in ACQUIRE");
    do_reset(2);
    tick();
    settle();
    expect_true(mode == MODE_SYNC && anchor, "SYNC in the first cycle after reset");
  endtask


  // CASES OF THE SHARED TABLE
  // A random kind, with a chain that the build may not have now and then
  task automatic arm_random(tstamp_t apply_time, bit with_cancel = 0, index_t index = 0,
                            bit with_clear = 0);
    sw_kind_e kind;
    chain_t   chain;
    case ($urandom_range(
        0, 7
    ))
      0, 1: kind = SW_HANDOVER;
      2, 3, 4: kind = SW_SATELLITE;
      default: kind = SW_BEAM;
    endcase
    chain = RX_CHAINS > 1 || $urandom_range(0, 15) == 0 ? chain_t'($urandom) : 1'b0;
    arm_entry(apply_time, kind, chain, with_cancel, index, with_clear);
  endtask

  // Datapath reset of one chain; the caller's next command falls in the
  // first cycle after it
  task automatic chain_reset(int chain, int unsigned cycles);
    chain_clear[chain] = 1'b1;
    count_resets++;
    tick(cycles);
    chain_clear[chain] = 1'b0;
  endtask

  // Runs to the first cycle whose T has reached the given time and settles in it
  task automatic run_to(tstamp_t when);
    while (signed_diff(t, when) < 0) tick();
    settle();
  endtask

  // Every chain in TRACK
  task automatic all_track();
    enable = '1;
    acq_bypass = '1;
    tick(2);
    acq_applied = '1;
    tick(2);
    comb_init = '1;
    tick(2);
    settle();
    for (int c = 0; c < RX_CHAINS; c++)
      expect_true(chain_mode[c] == MODE_TRACK, $sformatf("chain %0d in TRACK", c));
  endtask

  // Outputs in the cycle of an applied sample: the switch marks of the
  // chains, the HANDOVER and the SW_APPLIED events
  task automatic expect_applied_now(logic [RX_CHAINS-1:0] marks, logic handover_apply,
                                    chain_t handover_chain, tstamp_t handover_time,
                                    logic [RX_CHAINS-1:0] applied, string what);
    expect_true(chain_mark == marks && chain_applied == applied && handover.apply == handover_apply,
                $sformatf(
                "%s: marks %b, applied %b, handover %b, expected %b %b %b",
                what,
                chain_mark,
                chain_applied,
                handover.apply,
                marks,
                applied,
                handover_apply
                ));
    if (handover_apply)
      expect_true(
          handover.chain == handover_chain && handover.apply_time == handover_time, $sformatf(
          "%s: handover %p, expected chain %0d at %h", what, handover, handover_chain, handover_time
          ));
  endtask

  // Every kind on every chain, one at a time
  task automatic run_kinds();
    tstamp_t     base;
    tstamp_t     when;
    count_t      applied;
    mode_e       other_mode;
    eph_seg_t    other_seg;
    sw_kind_e    entry_kind;
    int unsigned other;
    steer = STEER_NOMINAL;
    all_track();
    base = t + LEAD_Q + 100 * SAMPLE;
    for (int chain = 0; chain < RX_CHAINS; chain++) begin
      other = 1 - chain;
      for (int kind = 0; kind < 3; kind++) begin
        entry_kind = sw_kind_e'(kind);
        when = base + tstamp_t'(3 * chain + kind) * 2 * FRAME_Q;
        arm_entry(when, entry_kind, chain_t'(chain));
        tick();
        expect_arm(1'b1, 4'b0000, $sformatf("%s of chain %0d", entry_kind.name(), chain));
        expect_true(status.last_index == index_t'(3 * chain + kind) && !status.last_absent,
                    "entries fill from the lowest index");
        tick();
      end
    end
    expect_true(status.armed == 8'b0011_1111, "six entries armed");
    for (int chain = 0; chain < RX_CHAINS; chain++) begin
      other = 1 - chain;
      for (int kind = 0; kind < 3; kind++) begin
        entry_kind = sw_kind_e'(kind);
        when       = base + tstamp_t'(3 * chain + kind) * 2 * FRAME_Q;
        applied    = status.applied_count;
        other_mode = chain_mode[other];
        other_seg  = chain_sw_seg[other];
        run_to(when);
        if (entry_kind == SW_HANDOVER) begin
          expect_applied_on_chains(2'b00, 1'b1, chain_t'(chain), when, chain, "HANDOVER");
        end else begin
          expect_applied_on_chains(2'b01 << chain, 1'b0, '0, when, chain, entry_kind.name());
        end
        expect_true(chain_applied_index[chain] == index_t'(3 * chain + kind), $sformatf(
                    "SW_APPLIED names entry %0d", chain_applied_index[chain]));
        tick();
        settle();
        expect_true(
            chain_apply[chain].apply == (entry_kind != SW_HANDOVER) && !chain_apply[other].apply,
            $sformatf(
            "apply strobes after a %s of chain %0d: %b %b",
            entry_kind.name(),
            chain,
            chain_apply[chain].apply,
            chain_apply[other].apply
            ));
        expect_true(status.applied_count == applied + 1, "SW_APPLIED_COUNT counts every kind");
        if (entry_kind == SW_SATELLITE)
          expect_true(
              chain_sw_load[chain] && chain_sw_seg[chain].start == when &&
                          chain_sw_seg[other] == other_seg,
              "the satellite entry loads its own chain only");
        tick();
        settle();
        expect_true(
            chain_mode[chain] == (entry_kind == SW_HANDOVER ? MODE_TRACK :
                                          MODE_ACQUIRE) && chain_mode[other] == other_mode,
            $sformatf(
            "modes %s %s after a %s of chain %0d",
            chain_mode[0].name(),
            chain_mode[1].name(),
            entry_kind.name(),
            chain
            ));
        all_track();
      end
    end
    expect_true(count_handovers == 2 && status.armed == '0, "both HANDOVER entries applied");
  endtask

  // Marks and SW_APPLIED events of the applied sample on a two-chain build
  task automatic expect_applied_on_chains(logic [1:0] marks, logic handover_apply,
                                          chain_t handover_chain, tstamp_t handover_time,
                                          int applied_chain, string what);
    logic [RX_CHAINS-1:0] applied;
    applied = '0;
    applied[applied_chain] = 1'b1;
    expect_applied_now(marks[RX_CHAINS-1:0], handover_apply, handover_chain, handover_time, applied,
                       what);
  endtask

  // An entry naming a chain that the build does not have is rejected
  task automatic run_absent();
    tstamp_t  base;
    count_t   rejected;
    sw_kind_e entry_kind;
    steer = STEER_NOMINAL;
    all_track();
    base = t + LEAD_Q + FRAME_Q;
    rejected = status.rejected_count;
    for (int kind = 0; kind < 3; kind++) begin
      entry_kind = sw_kind_e'(kind);
      arm_entry(base, entry_kind, 1'b1);
      tick();
      expect_arm(1'b0, 4'b1000, $sformatf("%s naming chain 1", entry_kind.name()));
      expect_true(
          status.last_absent && !status.last_late && !status.last_conflict &&
                      status.last_index == 0 && status.armed == '0,
          "LAST_ABSENT");
    end
    expect_true(status.rejected_count == rejected + 3, "absent entries counted");

    // a HANDOVER naming the chain that serves applies and marks nothing
    arm_entry(base, SW_HANDOVER, 1'b0);
    tick();
    expect_arm(1'b1, 4'b0000, "HANDOVER naming chain 0");
    expect_true(!status.last_absent, "an accepted ARM clears LAST_ABSENT");

    // with the other reasons
    arm_entry(base + SAMPLE, SW_HANDOVER, 1'b1);
    tick();
    expect_arm(1'b0, 4'b1010, "HANDOVER naming chain 1 beside a HANDOVER entry");
    expect_true(status.last_index == 0, "LAST_INDEX names the HANDOVER entry");
    arm_entry(t + SAMPLE, SW_BEAM, 1'b1);
    tick();
    expect_arm(1'b0, 4'b1001, "late entry naming chain 1");
    for (int i = 1; i < ENTRIES; i++) begin
      arm(base + tstamp_t'(i) * 2 * FRAME_Q, i[0]);
      tick();
    end
    arm_entry(base + 20 * FRAME_Q, SW_SATELLITE, 1'b1);
    tick();
    expect_arm(1'b0, 4'b1100, "entry naming chain 1 into a full table");
    run_to(base);
    expect_applied_now(1'b0, 1'b1, 1'b0, base, 1'b1, "HANDOVER naming the serving chain");
    tick(2);
    settle();
    expect_true(mode == MODE_TRACK && !apply.apply, "the HANDOVER leaves the chain alone");
    wait_marks(ENTRIES - 1, 2 * ENTRIES * FRAME_LEN);
    expect_true(status.armed == '0 && status.rejected_count == rejected + 6, "absent run counts");
  endtask

  // Entries of both chains on one sample
  task automatic run_same_time();
    tstamp_t when;
    count_t  applied;
    all_track();
    for (int round = 0; round < 10; round++) begin
      steer = steer_e'(round % 5);
      when  = t + LEAD_Q + 1000 * SAMPLE + tstamp_t'($urandom_range(0, 32'hffff_ffff));
      arm_entry(when, round[0] ? SW_SATELLITE : SW_BEAM, 1'b0);
      tick();
      expect_arm(1'b1, 4'b0000, "entry of chain 0");
      arm_entry(when, round[1] ? SW_SATELLITE : SW_BEAM, 1'b1);
      tick();
      expect_arm(1'b1, 4'b0000, "entry of chain 1 at the same time");
      applied = status.applied_count;
      run_to(when);
      expect_applied_now(2'b11, 1'b0, '0, '0, 2'b11, "both chains on one sample");
      tick();
      settle();
      expect_true(
          chain_apply[0].apply && chain_apply[1].apply && status.applied_count == applied + 2,
          "both apply strobes, two counted");
      expect_true(chain_sw_load[0] == round[0] && chain_sw_load[1] == round[1],
                  "each chain loads its own kind");
      tick();
      settle();
      expect_true(chain_mode[0] == MODE_ACQUIRE && chain_mode[1] == MODE_ACQUIRE,
                  "both chains acquire");
      all_track();
    end
    expect_true(count_same_sample == 10, $sformatf(
                "%0d samples with two applications", count_same_sample));
  endtask

  // A HANDOVER and a SATELLITE entry of the other chain on one sample
  task automatic run_handover_satellite();
    tstamp_t when;
    count_t  applied;
    steer = STEER_NOMINAL;
    all_track();
    for (int serving = 0; serving < 2; serving++) begin
      // HANDOVER to the other chain, satellite switch of the old one
      when = t + LEAD_Q + 1000 * SAMPLE;
      arm_entry(when, SW_HANDOVER, chain_t'(1 - serving));
      tick();
      expect_arm(1'b1, 4'b0000, "HANDOVER");
      arm_entry(when, SW_SATELLITE, chain_t'(serving));
      tick();
      expect_arm(1'b1, 4'b0000, "SATELLITE entry of the other chain at the HANDOVER time");
      // an entry of the new chain at that time conflicts with the HANDOVER
      arm_entry(when, SW_BEAM, chain_t'(1 - serving));
      tick();
      expect_arm(1'b0, 4'b0010, "BEAM entry of the HANDOVER's chain at its time");
      expect_true(status.last_index == 0, "the conflict names the HANDOVER entry");
      applied = status.applied_count;
      run_to(when);
      expect_applied_now(2'b01 << serving, 1'b1, chain_t'(1 - serving), when, 2'b11,
                         "HANDOVER and SATELLITE on one sample");
      expect_true(chain_applied_index[1-serving] == 0 && chain_applied_index[serving] == 1,
                  "SW_APPLIED of each in its named chain");
      tick();
      settle();
      expect_true(
          chain_apply[serving].apply && chain_sw_load[serving] &&
                      chain_sw_seg[serving].start == when && !chain_apply[1-serving].apply &&
                      status.applied_count == applied + 2,
          "the satellite switch applies");
      tick();
      settle();
      expect_true(chain_mode[serving] == MODE_ACQUIRE && chain_mode[1-serving] == MODE_TRACK,
                  "the new chain stays in TRACK");
      all_track();
    end
  endtask

  // The datapath reset of a chain takes its own BEAM and SATELLITE entries
  // and never a HANDOVER entry
  task automatic run_chain_clear();
    tstamp_t     base;
    count_t      applied;
    count_t      rejected;
    int unsigned handovers;
    sw_cmd_t     command;
    steer = STEER_NOMINAL;
    all_track();
    base = t + 2 * LEAD_Q;
    arm_entry(base, SW_HANDOVER, 1'b1);  // entry 0
    tick();
    arm_entry(base + 2 * FRAME_Q, SW_BEAM, 1'b1);  // entry 1
    tick();
    arm_entry(base + 4 * FRAME_Q, SW_SATELLITE, 1'b1);  // entry 2
    tick();
    arm_entry(base + 2 * FRAME_Q, SW_SATELLITE, 1'b0);  // entry 3
    tick();
    arm_entry(base + 4 * FRAME_Q, SW_HANDOVER, 1'b0);  // entry 4
    tick(3);
    settle();
    expect_true(status.armed == 8'b0001_1111, "five entries armed");
    applied = status.applied_count;
    rejected = status.rejected_count;

    // chain 1 one frame before the HANDOVER to it
    chain_clear[1] = 1'b1;
    tick();
    settle();
    expect_true(ev.discarded && ev.discard_mask == 8'b0000_0100 && !ev.cancelled && !ev.rejected,
                $sformatf("SEG_DISCARDED of chain 1's satellite entry, event %p", ev));
    expect_true(status.armed == 8'b0001_1001, "HANDOVER entries and chain 0's entry stay");
    expect_true(
        status.applied_count == applied && status.rejected_count == rejected &&
                    status.last_index == 4 && !status.last_rejected,
        "counts and LAST fields kept");
    expect_true(chain_mode[1] == MODE_DISABLED && chain_mode[0] == MODE_TRACK,
                "only chain 1's mode resets");

    // an ARM of chain 0 meanwhile is judged as usual, and chain 1's
    // entries stay clear while the reset lasts
    arm_entry(base + 8 * FRAME_Q, SW_SATELLITE, 1'b0);
    tick();
    expect_arm(1'b1, 4'b0000, "ARM of chain 0 during chain 1's reset");
    expect_true(status.last_index == 1, "it takes the lowest free entry");

    // the HANDOVER applies while its chain is in reset
    handovers = count_handovers;
    run_to(base);
    expect_applied_now(2'b00, 1'b1, 1'b1, base, 2'b10, "HANDOVER during its chain's reset");
    tick();
    chain_clear[1] = 1'b0;

    // chain 0's satellite switch and chain 1's reset in its applied sample
    run_to(base + 2 * FRAME_Q - SAMPLE);
    tick();
    chain_clear[1] = 1'b1;
    settle();
    expect_applied_now(2'b01, 1'b0, '0, '0, 2'b01, "chain 1's reset in chain 0's applied sample");
    tick();
    chain_clear[1] = 1'b0;

    // an entry of chain 1 accepted just before its reset is filled and cleared
    arm_entry(base + 6 * FRAME_Q, SW_SATELLITE, 1'b1);
    settle();
    expect_true(status.armed[0] == 1'b0, "the ARM is judged");
    tick();
    chain_clear[1] = 1'b1;
    settle();
    expect_true(status.armed[0], "the entry is filled");
    tick();
    settle();
    expect_true(ev.discarded && ev.discard_mask == 8'b0000_0001 && !status.armed[0],
                "and cleared in the first cycle of the reset");

    // a cancel and a reset in one cycle: the cancel takes the entry
    chain_clear[1] = 1'b0;
    arm_entry(base + 6 * FRAME_Q, SW_SATELLITE, 1'b1);
    tick(3);
    command = '0;
    command.cancel = 1'b1;
    command.cancel_index = 0;
    cmd = command;
    chain_clear[1] = 1'b1;
    tick();
    settle();
    expect_true(ev.cancelled && ev.cancel_mask == 8'b0000_0001 && ev.discard_mask == 8'b0000_0001,
                "the cancel takes the entry");
    chain_clear[1] = 1'b0;
    tick();

    // a reset of chain 0 with an epoch load: the reset takes chain 0's
    // entries, the load rejects the others behind the new T
    arm_entry(base + 6 * FRAME_Q + 100 * SAMPLE, SW_HANDOVER, 1'b1);
    tick();
    arm_entry(base + 8 * FRAME_Q, SW_BEAM, 1'b1);
    tick(3);
    settle();
    expect_true(status.armed == 8'b0001_0111, $sformatf("armed %b before the load", status.armed));
    rejected = status.rejected_count;
    load_announce(base + 9 * FRAME_Q, 3);
    chain_clear[0] = 1'b1;
    load_take(base + 9 * FRAME_Q);
    settle();
    expect_true(
        ev.rejected && ev.reject_mask == 8'b0001_0101 && ev.discarded &&
                    ev.discard_mask == 8'b0000_0010 && status.armed == '0 &&
                    status.rejected_count == rejected + 3,
        $sformatf("load and reset together: event %p, armed %b", ev, status.armed));
    chain_clear[0] = 1'b0;
    tick(2);

    // the HANDOVER entry of chain 0 survives a long reset of chain 0 and applies in it
    arm_entry(t + LEAD_Q + 10 * SAMPLE, SW_HANDOVER, 1'b0);
    tick();
    base = cfg.apply_time;
    chain_clear[0] = 1'b1;
    run_to(base);
    expect_applied_now(2'b00, 1'b1, 1'b0, base, 2'b01, "HANDOVER in its own chain's reset");
    tick();
    chain_clear[0] = 1'b0;
    tick(2);
    expect_true(count_handovers == handovers + 2 && count_handover_in_clear == 2,
                "both HANDOVER entries applied in a reset");

    // the block reset clears HANDOVER entries too
    arm_entry(t + 2 * LEAD_Q, SW_HANDOVER, 1'b1);
    tick(3);
    block_reset(1);
    settle();
    expect_true(status == '0, "the block reset clears the HANDOVER entry");
  endtask

  // Conflicts between chains and kinds
  task automatic run_conflict_chains();
    tstamp_t base;
    steer = STEER_WILD;
    all_track();
    base = t + LEAD_Q + 2 * FRAME_Q;
    arm_entry(base, SW_BEAM, 1'b0);  // entry 0
    tick();
    arm_entry(base, SW_SATELLITE, 1'b1);  // entry 1
    tick();
    expect_arm(1'b1, 4'b0000, "other chain at the same time");
    arm_entry(base + FRAME_Q - 1, SW_SATELLITE, 1'b0);
    tick();
    expect_arm(1'b0, 4'b0010, "chain 0 one unit inside a frame after");
    expect_true(status.last_index == 0, "conflict with entry 0");
    arm_entry(base - FRAME_Q + 1, SW_BEAM, 1'b1);
    tick();
    expect_arm(1'b0, 4'b0010, "chain 1 one unit inside a frame before");
    expect_true(status.last_index == 1, "conflict with entry 1");
    arm_entry(base + SAMPLE, SW_HANDOVER, 1'b0);
    tick();
    expect_arm(1'b0, 4'b0010, "HANDOVER to chain 0 near chain 0's entry");
    expect_true(status.last_index == 0, "conflict with entry 0");
    arm_entry(base + 2 * FRAME_Q, SW_HANDOVER, 1'b1);  // entry 2
    tick();
    expect_arm(1'b1, 4'b0000, "HANDOVER two frames later");
    arm_entry(base + 3 * FRAME_Q - 1, SW_HANDOVER, 1'b0);
    tick();
    expect_arm(1'b0, 4'b0010, "second HANDOVER, other chain, inside a frame");
    expect_true(status.last_index == 2, "conflict with the HANDOVER entry");
    arm_entry(base + 3 * FRAME_Q, SW_HANDOVER, 1'b0);  // entry 3
    tick();
    expect_arm(1'b1, 4'b0000, "second HANDOVER exactly a frame after");
    arm_entry(base + 3 * FRAME_Q - 1, SW_BEAM, 1'b1);
    tick();
    expect_arm(1'b0, 4'b0010, "chain 1 entry inside a frame of the HANDOVER to chain 1");
    expect_true(status.last_index == 2, "conflict with the HANDOVER to chain 1");
    arm_entry(base + 2 * FRAME_Q, SW_SATELLITE, 1'b0);  // entry 4
    tick();
    expect_arm(1'b1, 4'b0000, "chain 0 entry at the time of the HANDOVER to chain 1");
    clear_all();
    tick(2);

    // ARMs one cycle apart, where the second is judged against the first's fill
    arm_entry(base + 7 * FRAME_Q, SW_BEAM, 1'b0);
    arm_entry(base + 7 * FRAME_Q, SW_BEAM, 1'b1);
    tick();
    expect_arm(1'b1, 4'b0000, "second ARM one cycle later on the other chain");
    arm_entry(base + 9 * FRAME_Q, SW_HANDOVER, 1'b0);
    arm_entry(base + 9 * FRAME_Q + 2 * SAMPLE, SW_HANDOVER, 1'b1);
    tick();
    expect_arm(1'b0, 4'b0010, "HANDOVER one cycle after a HANDOVER of the other chain");
    expect_true(status.armed == 8'b0000_0111, "only the first HANDOVER armed");
    wait_applied(3, 12 * FRAME_LEN);
    expect_true(status.armed == '0, "all applied");
  endtask

  // Eight entries fill the two-chain table
  task automatic run_full_chains();
    tstamp_t base;
    steer = STEER_WILD;
    all_track();
    base = t + LEAD_Q + 1000 * SAMPLE;
    for (int i = 0; i < ENTRIES; i++) begin
      arm_entry(base + tstamp_t'(i / 2) * 2 * FRAME_Q,
                i == 5 ? SW_HANDOVER : (i % 3 == 0 ? SW_SATELLITE : SW_BEAM), chain_t'(i % 2));
      tick();
      expect_arm(1'b1, 4'b0000, "filling the table");
      expect_true(status.last_index == index_t'(i), "entries fill from the lowest index");
    end
    expect_true(status.armed == 8'hFF, "eight entries armed");
    arm_entry(base + 10 * FRAME_Q, SW_BEAM, 1'b1);
    tick();
    expect_arm(1'b0, 4'b0100, "arm into a full table");
    arm_entry(base + 4 * FRAME_Q + SAMPLE, SW_HANDOVER, 1'b0);
    tick();
    expect_arm(1'b0, 4'b0110, "HANDOVER into a full table that also conflicts");
    expect_true(status.last_index == 4, "LAST_INDEX names the lowest conflicting entry");
    arm_entry(t + SAMPLE, SW_SATELLITE, 1'b1);
    tick();
    expect_arm(1'b0, 4'b0111, "late, conflicting and full");
    expect_true(status.last_index == 1, "LAST_INDEX names chain 1's entry");
    wait_applied(8, 10 * FRAME_LEN);
    tick();
    settle();
    expect_true(
        count_same_sample == 4 && count_handovers == 1, $sformatf(
        "%0d samples with two applications, %0d HANDOVER", count_same_sample, count_handovers));
    expect_true(status.applied_count == 8 && status.rejected_count == 3 && status.armed == '0,
                $sformatf(
                "counts %0d applied, %0d rejected, expected 8 and 3",
                status.applied_count,
                status.rejected_count
                ));
  endtask

  // Cases that need the two-chain build, and the one that needs a single chain
  function automatic bit case_fits(string name);
    if (name inside {"kinds", "same_time", "handover_sat", "chain_clear", "conflict_chains",
                     "full_chains"})
      return RX_CHAINS == 2;
    if (name == "absent") return RX_CHAINS == 1;
    return 1'b1;
  endfunction

  initial begin
    errors = 0;
    checked_cycles = 0;
    check_on = 1'b0;
    count_marks = 0;
    count_applied = 0;
    count_handovers = 0;
    count_applied_sat = 0;
    count_same_sample = 0;
    count_load_rejected = 0;
    count_cancel_at_load = 0;
    count_cancelled = 0;
    count_discarded = 0;
    count_clear_discard = 0;
    count_handover_in_clear = 0;
    count_resets = 0;
    count_block_resets = 0;
    count_loads = 0;
    count_window_arms = 0;
    count_fresh_rejected = 0;
    cycle_number = 0;
    record_on = 1'b0;
    last_mark_t = '0;
    count_mode_change = 0;
    count_anchor = 0;
    count_lock_lost = 0;
    count_timeout = 0;
    random_kinds = 1'b0;
    reset_chain = 0;
    foreach (count_reject_reason[i]) count_reject_reason[i] = 0;
    foreach (count_reason_seen[i]) count_reason_seen[i] = 0;
    foreach (count_transition[i, j]) count_transition[i][j] = 0;
    steer = STEER_NOMINAL;
    ppm_fraction = 0;
    foreach (ref_entry[e]) ref_entry[e].armed = 1'b0;
    rst_n = 1'b0;
    chain_clear = '0;
    enable = '0;
    acq_bypass = '0;
    comb_init = '0;
    acq_applied = '0;
    lol = '0;
    frame_start = '0;
    for (int c = 0; c < RX_CHAINS; c++) holdover_timeout[c] = 16'd68;
    load_ahead = 1'b0;
    load_t = '0;
    load_now = 1'b0;
    cmd = '0;
    cfg = '0;
    eph_seg = '0;
    t = {16'h0123, $urandom, 16'h0000};
    ref_t_before = t - SAMPLE;
    if (!$value$plusargs("case=%s", test_case)) test_case = "bypass";
    if (!case_fits(test_case))
      $fatal(1, "case %s does not run with %0d chains", test_case, RX_CHAINS);

    // the first reset edge leaves the random start behind
    repeat (2) @(posedge clk);
    #1;
    check_on = 1'b1;
    tick(2);
    rst_n = 1'b1;

    case (test_case)
      "bypass": run_bypass();
      "lead": run_lead();
      "full": run_full();
      "conflict": run_conflict();
      "cancel": run_cancel();
      "steer": run_steer();
      "jump": run_jump();
      "epoch_load": run_epoch_load();
      "load_fill": run_load_fill(1'b0);
      "load_arm": run_load_fill(1'b1);
      "load_window": run_load_window();
      "load_reset": run_load_reset(1);
      "load_reset_first": run_load_reset(0);
      "modes": run_modes();
      "mode_order": run_mode_order();
      "reset": run_reset();
      "random": run_random(20_000_000, 1'b0);
      "random_load": run_random(5_000_000, 1'b1);
      "absent": run_absent();
      "kinds": run_kinds();
      "same_time": run_same_time();
      "handover_sat": run_handover_satellite();
      "chain_clear": run_chain_clear();
      "conflict_chains": run_conflict_chains();
      "full_chains": run_full_chains();
      "random_chains": run_random(10_000_000, 1'b1);
      default: begin
        errors++;
        $error("unknown case %s", test_case);
      end
    endcase
    tick(4);
    if (checked_cycles < 10) begin
      errors++;
      $error("the outputs were not compared");
    end
    if (errors == 0)
      $display(
          "PASS tb_switch %s, %0d chains: %0d cycles, %0d applied, %0d mode changes",
          test_case,
          RX_CHAINS,
          checked_cycles,
          count_applied,
          count_mode_change
      );
    else $error("FAIL tb_switch %s: %0d errors", test_case, errors);
    $finish;
  end

endmodule
