// Switch table: arming checks, cancel, and application on the commanded sample.
module cup_switch_table
  import cup_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  tstamp_t          i_t,
    input  logic             i_load_ahead,  // T takes i_load_t in the cycle after this
    input  tstamp_t          i_load_t,
    input  sw_cfg_t          i_cfg,
    // A switch segment starts at its switch time, so the staged start is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  eph_seg_t         i_eph_seg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sw_cmd_t          i_cmd,
    output logic             o_mark,
    output logic       [1:0] o_mark_index,  // entry of the mark, valid with it
    output logic             o_sw_load,
    output eph_seg_t         o_sw_seg,
    output sw_apply_t        o_apply,
    output sw_status_t       o_status,
    output sw_ev_t           o_ev
);

  localparam int unsigned HALF_W = T_W / 2;
  localparam int unsigned INDEX_W = $clog2(SW_ENTRIES);
  localparam int unsigned STEP_LOG2 = 19;  // largest T step with an exact mark
  // The mark in the cycle before a load uses flags three cycles old
  localparam int unsigned WINDOW_LOG2 = STEP_LOG2 + 2;
  localparam int unsigned SOON_LOG2 = 28;
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam tstamp_t FRAME_Q = tstamp_t'(FRAME_LEN) << T_FRAC_W;
  localparam tstamp_t FRAME_NEG_Q = -FRAME_Q;
  localparam tstamp_t FRAME_NEG_NEXT_Q = FRAME_NEG_Q + 1'b1;

  typedef logic [SW_ENTRIES-1:0] mask_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [HALF_W:0] low_t;
  typedef logic [HALF_W-1:0] high_t;

  function automatic index_t lowest(mask_t mask);
    index_t index = '0;
    for (int e = SW_ENTRIES - 1; e >= 0; e--) begin
      if (mask[e]) index = index_t'(e);
    end
    return index;
  endfunction

  // The differences of stage A start at input ports, so each is taken as two
  // 16-bit parts with the upper part formed for both borrows.
  localparam int unsigned PART_W = HALF_W / 2;

  typedef logic [PART_W:0] part_t;

  function automatic low_t sub_parts(high_t a, high_t b, logic borrow);
    part_t low;
    part_t high_plain;
    part_t high_borrow;
    part_t high;
    low = {1'b0, a[PART_W-1:0]} - {1'b0, b[PART_W-1:0]} - {{PART_W{1'b0}}, borrow};
    high_plain = {1'b0, a[HALF_W-1:PART_W]} - {1'b0, b[HALF_W-1:PART_W]};
    high_borrow = {1'b0, a[HALF_W-1:PART_W]} - {1'b0, b[HALF_W-1:PART_W]} - 1'b1;
    high = low[PART_W] ? high_borrow : high_plain;
    return {high, low[PART_W-1:0]};
  endfunction

  function automatic low_t sub_low(high_t a, high_t b);
    return sub_parts(a, b, 1'b0);
  endfunction

  function automatic high_t sub_high(high_t a, high_t b, logic borrow);
    return high_t'(sub_parts(a, b, borrow));
  endfunction

  // {high, low} >= bound, signed
  function automatic logic at_least(high_t high, high_t low, tstamp_t bound);
    return ($signed(high) > $signed(bound[T_W-1:HALF_W])) ||
        ((high == bound[T_W-1:HALF_W]) && (low >= bound[HALF_W-1:0]));
  endfunction

  // ENTRIES
  mask_t         armed_r;
  mask_t         armed_nxt;
  sw_cfg_t       entry_cfg_r    [SW_ENTRIES];
  coef_t   [3:0] entry_doppler_r[SW_ENTRIES];
  coef_t   [3:0] entry_delay_r  [SW_ENTRIES];
  mask_t         satellite_mask;

  always_comb begin
    for (int e = 0; e < SW_ENTRIES; e++) satellite_mask[e] = entry_cfg_r[e].satellite;
  end

  // ARM in judgement and its entry
  logic          arm_a_r;
  sw_cfg_t       cfg_a_r;
  index_t        free_index;
  mask_t         fresh_r;  // filled before a load and short of the loaded T
  mask_t         fresh_nxt;

  // EPOCH LOAD
  // While the time base offers a loaded value, the due flags are formed from
  // it, so that they describe the new T from the cycle it arrives in. Flags
  // of cycle n come from the T of cycle n - 2.
  tstamp_t       t_due;
  logic    [3:1] ahead_q;
  logic          preview;
  logic          preview_first;
  logic          load_cycle;

  assign t_due = i_load_ahead ? i_load_t : i_t;

  // The time base does not take the datapath reset, so the first stage
  // follows the preview through it, while the reset clears the later stages.
  // An ARM in the first cycle after the reset therefore finds the load from
  // the first stage and the live preview alone. The later stages only steer
  // marks, which need an entry that is armed two cycles later at the earliest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_q <= {2'b00, i_load_ahead};
    end else begin
      ahead_q <= {ahead_q[2:1], i_load_ahead};
    end
  end

  assign preview       = ahead_q[2];
  assign preview_first = ahead_q[2] && !ahead_q[3];  // T not loaded yet
  assign load_cycle    = ahead_q[1] && !i_load_ahead;  // first cycle with the loaded T

  // DUE TIMES
  // The entry that an ARM may fill already feeds its own time into the due
  // pipeline in the fill cycle, and the flags follow the next armed state,
  // so a new entry has flags two cycles after its fill instead of three.
  // A load in the fifth cycle after the ARM write needs that.
  mask_t   soon;
  mask_t   window;
  mask_t   late;
  mask_t   past;
  mask_t   window_q;
  mask_t   late_q;
  mask_t   fill_now;
  tstamp_t due_time [SW_ENTRIES];

  always_comb begin
    for (int e = 0; e < SW_ENTRIES; e++) begin
      fill_now[e] = arm_a_r && !armed_r[e] && (free_index == index_t'(e));
      due_time[e] = fill_now[e] ? cfg_a_r.apply_time : entry_cfg_r[e].apply_time;
    end
  end

  for (genvar e = 0; e < SW_ENTRIES; e++) begin : g_due
    cup_switch_due #(
        .WINDOW_LOG2(WINDOW_LOG2),
        .SOON_LOG2  (SOON_LOG2)
    ) u_due (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_t     (t_due),
        .i_armed (armed_nxt[e]),
        .i_time  (due_time[e]),
        .o_soon  (soon[e]),
        .o_window(window[e]),
        .o_late  (late[e]),
        .o_past  (past[e])
    );
  end

  // The cycle before the load still marks on the old T, from flags one cycle older
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_q <= '0;
      late_q   <= '0;
    end else begin
      window_q <= window;
      late_q   <= late;
    end
  end

  // NEXT SWITCH
  // The conflict rule keeps armed times a frame apart, so at most one entry
  // is soon and its fields are copied ahead of the mark. Entries that a load
  // leaves behind the new T are rejected, never marked.
  mask_t         soon_armed;
  index_t        soon_index;
  logic          next_valid_r;
  index_t        next_index_r;
  sw_cfg_t       next_cfg_r;
  coef_t   [3:0] next_doppler_r;
  coef_t   [3:0] next_delay_r;

  assign soon_armed = soon & armed_r & ~(preview ? (past | fresh_r) : '0);
  assign soon_index = lowest(soon_armed);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_index_r <= '0;
    end else begin
      next_valid_r <= |soon_armed;
      next_index_r <= soon_index;
    end
  end

  always_ff @(posedge i_clk) begin
    next_cfg_r     <= entry_cfg_r[soon_index];
    next_doppler_r <= entry_doppler_r[soon_index];
    next_delay_r   <= entry_delay_r[soon_index];
  end

  // MARK
  // The pipelined flags place T within a few samples of the switch time, so
  // the low halves alone decide the crossing in the current cycle.
  logic  [HALF_W-1:0] low_now;
  logic               mark;
  mask_t              mark_mask;
  mask_t              mark_late;
  mask_t              mark_window;

  assign low_now = i_t[HALF_W-1:0] - next_cfg_r.apply_time[HALF_W-1:0];
  assign mark_late = preview_first ? late_q : late;
  assign mark_window = preview_first ? window_q : window;
  assign mark = i_rst_n && next_valid_r && armed_r[next_index_r] &&
      (mark_late[next_index_r] || (mark_window[next_index_r] && !low_now[HALF_W-1]));
  assign mark_mask = mark ? mask_t'(1) << next_index_r : '0;

  // CANCEL AND CLEAR
  // Both act in the cycle of the command. An entry that marks in that cycle
  // is applied instead.
  mask_t cancel_request;
  mask_t cancel_mask;

  always_comb begin
    cancel_request = '0;
    if (i_cmd.cancel) cancel_request[i_cmd.cancel_index] = 1'b1;
    if (i_cmd.clear_all) cancel_request = '1;
  end

  assign cancel_mask = cancel_request & armed_r & ~mark_mask;

  // LATE AT A LOAD
  // A cancel in the load cycle takes its entry first. The marked entry was
  // chosen among entries not behind the new T, so the mask leaves the mark
  // out of its path, which keeps the count's adder off the mark compare.
  // Entries filled by an ARM written in the four cycles before the load are
  // rejected as well when they lead the new T by less than the minimum.
  mask_t reject_mask;

  assign reject_mask = load_cycle ? (armed_r & (past | fresh_r) & ~cancel_request) : '0;

  // ARM STAGE A: copy and split differences
  coef_t [3:0] doppler_a_r;
  coef_t [3:0] delay_a_r;
  low_t        lead_low_a_r;
  high_t       lead_high_a_r;
  high_t       lead_high_borrow_a_r;
  low_t        gap_low_a_r             [SW_ENTRIES];
  high_t       gap_high_a_r            [SW_ENTRIES];
  high_t       gap_high_borrow_a_r     [SW_ENTRIES];
  low_t        prior_low_a_r;
  high_t       prior_high_a_r;
  high_t       prior_high_borrow_a_r;
  logic        load_check_a_r;
  low_t        load_low_a_r;
  high_t       load_high_a_r;
  high_t       load_high_borrow_a_r;
  low_t        preview_low_a_r;
  high_t       preview_high_a_r;
  high_t       preview_high_borrow_a_r;
  mask_t       written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_a_r        <= 1'b0;
      load_check_a_r <= 1'b0;
    end else begin
      arm_a_r        <= i_cmd.arm;
      load_check_a_r <= i_load_ahead || ahead_q[1];
    end
  end

  // The command pulse comes one cycle after its APB write, so the lead is
  // measured from T of the write cycle, as the ephemeris measures its own.
  tstamp_t t_write_r;

  always_ff @(posedge i_clk) begin
    t_write_r <= i_t;
  end

  always_ff @(posedge i_clk) begin
    cfg_a_r <= i_cfg;
    doppler_a_r <= i_eph_seg.doppler;
    delay_a_r <= i_eph_seg.delay;
    lead_low_a_r <= sub_low(i_cfg.apply_time[HALF_W-1:0], t_write_r[HALF_W-1:0]);
    lead_high_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], t_write_r[T_W-1:HALF_W], 1'b0);
    lead_high_borrow_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], t_write_r[T_W-1:HALF_W], 1'b1);
    // The lead is taken against T and against the previewed T, and the
    // preview picks one in stage B, because i_load_ahead arrives late.
    load_low_a_r <= sub_low(i_cfg.apply_time[HALF_W-1:0], i_t[HALF_W-1:0]);
    load_high_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], i_t[T_W-1:HALF_W], 1'b0);
    load_high_borrow_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], i_t[T_W-1:HALF_W], 1'b1);
    preview_low_a_r <= sub_low(i_cfg.apply_time[HALF_W-1:0], i_load_t[HALF_W-1:0]);
    preview_high_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], i_load_t[T_W-1:HALF_W], 1'b0);
    preview_high_borrow_a_r <= sub_high(
        i_cfg.apply_time[T_W-1:HALF_W], i_load_t[T_W-1:HALF_W], 1'b1
    );
    prior_low_a_r <= sub_low(i_cfg.apply_time[HALF_W-1:0], cfg_a_r.apply_time[HALF_W-1:0]);
    prior_high_a_r <= sub_high(
        i_cfg.apply_time[T_W-1:HALF_W], cfg_a_r.apply_time[T_W-1:HALF_W], 1'b0
    );
    prior_high_borrow_a_r <= sub_high(
        i_cfg.apply_time[T_W-1:HALF_W], cfg_a_r.apply_time[T_W-1:HALF_W], 1'b1
    );
    for (int e = 0; e < SW_ENTRIES; e++) begin
      gap_low_a_r[e] <= sub_low(
          i_cfg.apply_time[HALF_W-1:0], entry_cfg_r[e].apply_time[HALF_W-1:0]
      );
      gap_high_a_r[e] <= sub_high(
          i_cfg.apply_time[T_W-1:HALF_W], entry_cfg_r[e].apply_time[T_W-1:HALF_W], 1'b0
      );
      gap_high_borrow_a_r[e] <= sub_high(
          i_cfg.apply_time[T_W-1:HALF_W], entry_cfg_r[e].apply_time[T_W-1:HALF_W], 1'b1
      );
    end
  end

  // ARM STAGE B: decision
  // An entry written by the command one cycle ahead was compared with its
  // old time in stage A, so the difference to that command is used instead.
  high_t       lead_high;
  high_t       load_low;
  high_t       load_high;
  logic        load_short;
  logic        load_taken;
  logic        arm_late;
  mask_t       conflict_mask;
  logic        arm_conflict;
  logic        arm_full;
  logic        arm_accept;
  mask_t       write_mask;
  logic  [2:0] reject_reason;

  // An ARM written in the four cycles before a load is also judged against
  // the loaded T. Judged before the load cycle, it fills its entry as usual
  // and the load rejects the entry. Judged in the load cycle or after it,
  // the ARM itself is late. Such an ARM is judged in L - 2 to L + 1, and
  // the preview is over from L on, so a low i_load_ahead tells the two apart.
  assign lead_high = lead_low_a_r[HALF_W] ? lead_high_borrow_a_r : lead_high_a_r;
  always_comb begin
    if (ahead_q[1]) begin
      load_low  = preview_low_a_r[HALF_W-1:0];
      load_high = preview_low_a_r[HALF_W] ? preview_high_borrow_a_r : preview_high_a_r;
    end else begin
      load_low  = load_low_a_r[HALF_W-1:0];
      load_high = load_low_a_r[HALF_W] ? load_high_borrow_a_r : load_high_a_r;
    end
  end

  assign load_short = load_check_a_r && !at_least(load_high, load_low, LEAD_Q);
  assign load_taken = !i_load_ahead;
  assign arm_late = !at_least(
      lead_high, lead_low_a_r[HALF_W-1:0], LEAD_Q
  ) || (load_short && load_taken);

  always_comb begin
    high_t gap_low;
    high_t gap_high;
    for (int e = 0; e < SW_ENTRIES; e++) begin
      if (written_r[e]) begin
        gap_low  = prior_low_a_r[HALF_W-1:0];
        gap_high = prior_low_a_r[HALF_W] ? prior_high_borrow_a_r : prior_high_a_r;
      end else begin
        gap_low  = gap_low_a_r[e][HALF_W-1:0];
        gap_high = gap_low_a_r[e][HALF_W] ? gap_high_borrow_a_r[e] : gap_high_a_r[e];
      end
      conflict_mask[e] = armed_r[e] && !at_least(gap_high, gap_low, FRAME_Q) &&
          at_least(gap_high, gap_low, FRAME_NEG_NEXT_Q);
    end
  end

  assign arm_conflict = |conflict_mask;
  assign arm_full = &armed_r;
  assign arm_accept = arm_a_r && !arm_late && !arm_conflict && !arm_full;
  assign free_index = lowest(~armed_r);
  assign write_mask = arm_accept ? mask_t'(1) << free_index : '0;
  assign reject_reason = {arm_full, arm_conflict, arm_late};

  // TABLE STATE
  assign armed_nxt = (armed_r & ~cancel_mask & ~mark_mask & ~reject_mask) | write_mask;
  assign fresh_nxt = (load_cycle ? '0 : fresh_r & armed_nxt) |
      ((load_short && !load_taken) ? write_mask : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= '0;
      written_r <= '0;
      fresh_r   <= '0;
    end else begin
      armed_r   <= armed_nxt;
      written_r <= write_mask;
      fresh_r   <= fresh_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < SW_ENTRIES; e++) begin
      if (write_mask[e]) begin
        entry_cfg_r[e]     <= cfg_a_r;
        entry_doppler_r[e] <= doppler_a_r;
        entry_delay_r[e]   <= delay_a_r;
      end
    end
  end

  // APPLY
  sw_apply_t apply_r;
  logic      sw_load_r;
  eph_seg_t  sw_seg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r   <= '0;
      sw_load_r <= 1'b0;
      sw_seg_r  <= '0;
    end else begin
      apply_r <= '0;
      if (mark) begin
        apply_r.apply     <= 1'b1;
        apply_r.new_epoch <= next_cfg_r.new_epoch;
        apply_r.tx_epoch  <= next_cfg_r.tx_epoch;
        apply_r.new_root  <= next_cfg_r.new_root;
        apply_r.zc_root   <= next_cfg_r.zc_root;
        sw_load_r         <= next_cfg_r.satellite;
      end
      if (mark && next_cfg_r.satellite) begin
        sw_seg_r.start   <= next_cfg_r.apply_time;
        sw_seg_r.doppler <= next_doppler_r;
        sw_seg_r.delay   <= next_delay_r;
      end
    end
  end

  // EVENTS AND STATUS
  // Entering the datapath reset reports the satellite entries it clears, in
  // the first reset cycle, because the table state is gone after it.
  sw_ev_t ev_r;
  index_t last_index_r;
  logic last_rejected_r;
  logic last_late_r;
  logic last_conflict_r;
  count_t applied_count_r;
  count_t rejected_count_r;
  logic [INDEX_W:0] reject_count;
  logic [CNT_W:0] rejected_sum;

  assign reject_count = (INDEX_W + 1)'($countones(
      reject_mask
  )) + (INDEX_W + 1)'(arm_a_r && !arm_accept);
  assign rejected_sum = {1'b0, rejected_count_r} + (CNT_W + 1)'(reject_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r              <= '0;
      ev_r.discarded    <= |(armed_r & satellite_mask);
      ev_r.discard_mask <= armed_r & satellite_mask;
    end else begin
      ev_r               <= '0;
      ev_r.applied       <= mark;
      ev_r.applied_index <= mark ? next_index_r : '0;
      ev_r.rejected      <= (arm_a_r && !arm_accept) || (reject_mask != '0);
      ev_r.reject_reason <= (arm_a_r ? reject_reason : '0) | {2'b00, reject_mask != '0};
      ev_r.reject_mask   <= reject_mask;
      ev_r.cancelled     <= |cancel_mask;
      ev_r.cancel_mask   <= cancel_mask;
      ev_r.discarded     <= |((cancel_mask | reject_mask) & satellite_mask);
      ev_r.discard_mask  <= (cancel_mask | reject_mask) & satellite_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_index_r     <= '0;
      last_rejected_r  <= 1'b0;
      last_late_r      <= 1'b0;
      last_conflict_r  <= 1'b0;
      applied_count_r  <= '0;
      rejected_count_r <= '0;
    end else begin
      if (arm_a_r) begin
        last_index_r    <= arm_accept ? free_index : lowest(conflict_mask);
        last_rejected_r <= !arm_accept;
        last_late_r     <= arm_late;
        last_conflict_r <= arm_conflict;
      end
      if (mark && (applied_count_r != '1)) applied_count_r <= applied_count_r + 1'b1;
      rejected_count_r <= rejected_sum[CNT_W] ? '1 : rejected_sum[CNT_W-1:0];
    end
  end

  // OUTPUTS
  assign o_mark       = mark;
  assign o_mark_index = next_index_r;
  assign o_sw_load    = sw_load_r;
  assign o_sw_seg     = sw_seg_r;
  assign o_apply      = apply_r;
  assign o_ev         = ev_r;

  always_comb begin
    o_status                = '0;
    o_status.armed          = armed_r;
    o_status.last_index     = last_index_r;
    o_status.last_rejected  = last_rejected_r;
    o_status.last_late      = last_late_r;
    o_status.last_conflict  = last_conflict_r;
    o_status.applied_count  = applied_count_r;
    o_status.rejected_count = rejected_count_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic signed [T_W-1:0] MAX_STEP = 64'sd1 <<< STEP_LOG2;

  tstamp_t               t_q         [1:5];
  logic        [    5:1] rst_n_q;
  mask_t                 armed_q3;
  mask_t                 armed_q2;
  mask_t                 armed_q1;
  logic        [    5:1] step_small;
  logic                  steps_small;
  logic signed [T_W-1:0] lead_exact;
  mask_t                 crossing;
  mask_t                 reached;
  mask_t                 near_exact;

  always_ff @(posedge i_clk) begin
    t_q[1]   <= i_t;
    rst_n_q  <= {rst_n_q[4:1], i_rst_n};
    armed_q1 <= armed_r;
    armed_q2 <= armed_q1;
    armed_q3 <= armed_q2;
    for (int i = 2; i <= 5; i++) t_q[i] <= t_q[i-1];
  end

  // The exact-mark claim holds while the last five T steps stayed below 2^19
  always_comb begin
    step_small[1] = ($signed(i_t - t_q[1]) >= 0) && ($signed(i_t - t_q[1]) < MAX_STEP);
    for (int i = 2; i <= 5; i++) begin
      step_small[i] = ($signed(t_q[i-1] - t_q[i]) >= 0) && ($signed(t_q[i-1] - t_q[i]) < MAX_STEP);
    end
  end

  assign steps_small = (&step_small) && (&rst_n_q);
  assign lead_exact  = $signed(cfg_a_r.apply_time - t_q[2]);

  always_comb begin
    for (int e = 0; e < SW_ENTRIES; e++) begin
      reached[e] = armed_r[e] && ($signed(i_t - entry_cfg_r[e].apply_time) >= 0);
      crossing[e] = reached[e] && ($signed(t_q[1] - entry_cfg_r[e].apply_time) < 0);
      near_exact[e] = ($signed(cfg_a_r.apply_time - entry_cfg_r[e].apply_time) < $signed(FRAME_Q))
          && ($signed(cfg_a_r.apply_time - entry_cfg_r[e].apply_time) > $signed(FRAME_NEG_Q));
    end
  end

  // Two armed times are at least a frame apart, so two are never due together
  a_one_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(soon_armed));

  // A load may leave several entries behind T for the one cycle before they are rejected
  a_one_reached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steps_small |-> $onehot0(reached));

  // The mark falls on the first T at or after the switch time
  a_mark_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark && steps_small |-> crossing[next_index_r]);

  a_crossing_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (crossing != '0) && steps_small && ((armed_q3 & crossing) == crossing) |-> mark);

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_mask & armed_r) == '0);

  // Two APB writes complete two cycles apart, and an ARM fills one cycle after its pulse
  a_reject_not_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (reject_mask & mark_mask) == '0)
  else $error("entry rejected and marked in one cycle");

  a_cancel_not_on_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cancel_request & write_mask) == '0)
  else $error("CANCEL met the fill of an ARM");

  // In the load cycle every armed entry behind the new T is rejected, and one at T applies
  mask_t behind;
  mask_t at_t;

  always_comb begin
    for (int e = 0; e < SW_ENTRIES; e++) begin
      behind[e] = armed_r[e] && armed_q1[e] && armed_q2[e] &&
          ($signed(i_t - entry_cfg_r[e].apply_time) > 0);
      at_t[e] = armed_r[e] && armed_q1[e] && armed_q2[e] && (i_t == entry_cfg_r[e].apply_time);
    end
  end

  a_load_rejects_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_cycle && $past(
      i_rst_n, 4
  ) |-> reject_mask == ((behind | (armed_r & fresh_r)) & ~cancel_request))
  else $error("load rejected the wrong entries");

  // A fresh entry never outlives the load that it was judged against
  a_fresh_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fresh_r != '0) |-> preview && (i_load_ahead || load_cycle))
  else $error("fresh entry without a load");

  // No switch applies late: an armed entry that T has reached is marked,
  // rejected or cancelled in that cycle, across epoch loads as well
  logic [5:1] load_q;
  logic [5:1] step_fine;
  logic       steps_fine;

  always_ff @(posedge i_clk) begin
    load_q <= {load_q[4:1], load_cycle};
  end

  always_comb begin
    step_fine[1] = step_small[1] || load_cycle;
    for (int i = 2; i <= 5; i++) step_fine[i] = step_small[i] || load_q[i-1];
  end

  assign steps_fine = (&step_fine) && (&rst_n_q);

  a_never_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      steps_fine |-> (reached & ~mark_mask & ~reject_mask & ~cancel_mask) == '0)
  else $error("armed entry behind T neither applied nor rejected");

  a_load_marks_at_t :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_cycle && $past(
      i_rst_n, 4
  ) && (at_t != '0) |-> mark && at_t[next_index_r])
  else $error("entry at the loaded T not applied in the load cycle");

  // The lead on the loaded T counts for an ARM judged in or after the load cycle
  tstamp_t               t_due_q;
  logic signed [T_W-1:0] load_lead_exact;

  always_ff @(posedge i_clk) begin
    t_due_q <= t_due;
  end

  assign load_lead_exact = $signed(cfg_a_r.apply_time - t_due_q);

  a_load_short_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_a_r && $past(
      i_rst_n
  ) |-> load_short == (load_check_a_r && (load_lead_exact < $signed(
      LEAD_Q
  ))));

  a_late_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_a_r && $past(
      i_rst_n
  ) |-> arm_late == ((lead_exact < $signed(
      LEAD_Q
  )) || (load_short && load_taken)));

  a_conflict_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_a_r && $past(
      i_rst_n
  ) |-> conflict_mask == (armed_r & near_exact));

  // Every output of one switch changes at the edge after its mark and never otherwise
  a_apply_after_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_apply.apply == $past(
      mark
  ));

  a_switch_state_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && ($changed(
      sw_seg_r
  ) || $changed(
      sw_load_r
  ) || (applied_count_r != $past(
      applied_count_r
  ))) |-> o_apply.apply && ev_r.applied);

  a_applied_entry_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark |=> !armed_r[$past(next_index_r)]);
`endif

endmodule
