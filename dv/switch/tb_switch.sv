// Testbench of the switch controller against a cycle model of the switch table and the mode machine.
module tb_switch;
  import cup_pkg::*;

  localparam tstamp_t SAMPLE = 64'h1_0000;
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam tstamp_t FRAME_Q = tstamp_t'(FRAME_LEN) << T_FRAC_W;
  localparam longint MAX_STEP = 64'sd1 <<< 19;
  localparam int unsigned SYNC_FRAMES = 3;

  typedef enum int {
    STEER_NOMINAL,
    STEER_FAST_PPM,
    STEER_SLOW_PPM,
    STEER_RANDOM,
    STEER_WILD
  } steer_e;

  // DUT PORTS
  logic               clk;
  logic               rst_n;
  logic               enable;
  logic               acq_bypass;
  logic               comb_init;
  tstamp_t            t;
  sw_cfg_t            cfg;
  eph_seg_t           eph_seg;
  sw_cmd_t            cmd;
  acq_result_t        acq;
  logic               acq_applied;
  logic               lol;
  logic               frame_start;
  logic        [15:0] holdover_timeout;
  mode_e              mode;
  logic               anchor;
  logic               ev_mode;
  logic               mark;
  logic               sw_load;
  eph_seg_t           sw_seg;
  sw_apply_t          apply;
  sw_status_t         status;
  sw_ev_t             ev;

  cup_switch dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_enable          (enable),
      .i_acq_bypass      (acq_bypass),
      .i_comb_init       (comb_init),
      .i_t               (t),
      .i_cfg             (cfg),
      .i_eph_seg         (eph_seg),
      .i_cmd             (cmd),
      .i_acq             (acq),
      .i_acq_applied     (acq_applied),
      .i_lol             (lol),
      .i_frame_start     (frame_start),
      .i_holdover_timeout(holdover_timeout),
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

  initial clk = 1'b0;
  always #5 clk = !clk;

  // MODEL STATE
  // Written from the unit note: cancels act in their command cycle, an ARM is
  // judged one cycle after its command against the entries armed then, and a
  // switch marks the first T at or after its time.
  logic        [SW_ENTRIES-1:0] m_armed;
  sw_cfg_t                      m_cfg               [SW_ENTRIES];
  eph_seg_t                     m_seg               [SW_ENTRIES];
  logic                         p_arm;
  sw_cfg_t                      p_cfg;
  eph_seg_t                     p_seg;
  tstamp_t                      p_t;
  tstamp_t                      t_hist              [       1:3];
  sw_apply_t                    m_apply;
  logic                         m_sw_load;
  eph_seg_t                     m_sw_seg;
  sw_ev_t                       m_ev;
  logic        [           1:0] m_last_index;
  logic                         m_last_rejected;
  logic                         m_last_late;
  logic                         m_last_conflict;
  count_t                       m_applied_count;
  count_t                       m_rejected_count;
  mode_e                        m_mode;
  logic                         m_anchor;
  logic                         m_ev_mode;
  int unsigned                  m_sync_frames;
  int unsigned                  m_holdover_frames;
  logic                         m_timeout_fired;

  // RUN STATE
  steer_e                       steer;
  int unsigned                  ppm_fraction;
  int unsigned                  errors;
  int unsigned                  checked_cycles;
  bit                           check_on;
  string                        test_case;
  int unsigned                  count_marks;
  int unsigned                  count_applied_sat;
  int unsigned                  count_reject_reason [         8];
  int unsigned                  count_cancelled;
  int unsigned                  count_discarded;
  int unsigned                  count_mode_change;
  int unsigned                  count_transition    [         8] [8];
  int unsigned                  count_anchor;
  int unsigned                  count_lock_lost;
  int unsigned                  count_timeout;
  int unsigned                  count_reset_discard;

  function automatic longint signed_diff(tstamp_t a, tstamp_t b);
    return longint'(a - b);
  endfunction

  function automatic logic [1:0] lowest(logic [SW_ENTRIES-1:0] mask);
    for (int e = 0; e < SW_ENTRIES; e++) begin
      if (mask[e]) return 2'(e);
    end
    return 2'd0;
  endfunction

  function automatic logic [SW_ENTRIES-1:0] sat_mask();
    logic [SW_ENTRIES-1:0] mask;
    for (int e = 0; e < SW_ENTRIES; e++) mask[e] = m_armed[e] && m_cfg[e].satellite;
    return mask;
  endfunction

  // A switch marks the first T at or after its time while T steps stay below
  // 2^19. After a larger forward step past the time it marks three cycles
  // after the first such T.
  function automatic logic [SW_ENTRIES-1:0] model_marks();
    logic [SW_ENTRIES-1:0] marks;
    logic                  steady;
    marks  = '0;
    steady = 1'b1;
    if (signed_diff(t, t_hist[1]) < 0 || signed_diff(t, t_hist[1]) >= MAX_STEP) steady = 1'b0;
    if (signed_diff(t_hist[1], t_hist[2]) < 0 || signed_diff(t_hist[1], t_hist[2]) >= MAX_STEP)
      steady = 1'b0;
    if (signed_diff(t_hist[2], t_hist[3]) < 0 || signed_diff(t_hist[2], t_hist[3]) >= MAX_STEP)
      steady = 1'b0;
    for (int e = 0; e < SW_ENTRIES; e++) begin
      if (m_armed[e]) begin
        if (steady && signed_diff(
                t, m_cfg[e].apply_time
            ) >= 0 && signed_diff(
                t_hist[1], m_cfg[e].apply_time
            ) < 0)
          marks[e] = 1'b1;
        if (signed_diff(t_hist[3], m_cfg[e].apply_time) >= 0) marks[e] = 1'b1;
      end
    end
    return rst_n ? marks : '0;
  endfunction

  // MODEL UPDATE
  always @(posedge clk) begin
    logic        [SW_ENTRIES-1:0] marks;
    logic        [SW_ENTRIES-1:0] cancel_request;
    logic        [SW_ENTRIES-1:0] cancel_mask;
    logic        [SW_ENTRIES-1:0] conflict_mask;
    logic        [SW_ENTRIES-1:0] write_mask;
    logic                         late;
    logic                         full;
    logic                         accept;
    logic        [           1:0] free;
    logic        [           1:0] mark_index;
    longint                       gap;
    mode_e                        next;
    logic                         next_anchor;
    logic                         timeout_now;
    int unsigned                  holdover_next;

    marks = model_marks();
    if (!rst_n) begin
      m_ev              = '0;
      m_ev.discard_mask = sat_mask();
      m_ev.discarded    = |sat_mask();
      m_armed           = '0;
      p_arm             = 1'b0;
      m_apply           = '0;
      m_sw_load         = 1'b0;
      m_sw_seg          = '0;
      m_last_index      = '0;
      m_last_rejected   = 1'b0;
      m_last_late       = 1'b0;
      m_last_conflict   = 1'b0;
      m_applied_count   = '0;
      m_rejected_count  = '0;
      m_mode            = MODE_DISABLED;
      m_anchor          = 1'b0;
      m_ev_mode         = 1'b0;
      m_sync_frames     = 0;
      m_holdover_frames = 0;
      m_timeout_fired   = 1'b0;
    end else begin
      // cancel and clear of this cycle
      cancel_request = '0;
      if (cmd.cancel) cancel_request[cmd.cancel_index] = 1'b1;
      if (cmd.clear_all) cancel_request = '1;
      cancel_mask = cancel_request & m_armed & ~marks;

      // decision on the ARM of the previous cycle
      late = 1'b0;
      full = 1'b0;
      accept = 1'b0;
      conflict_mask = '0;
      write_mask = '0;
      free = lowest(~m_armed);
      if (p_arm) begin
        late = signed_diff(p_cfg.apply_time, p_t) < longint'(LEAD_Q);
        for (int e = 0; e < SW_ENTRIES; e++) begin
          gap = signed_diff(p_cfg.apply_time, m_cfg[e].apply_time);
          if (m_armed[e] && gap < longint'(FRAME_Q) && gap > -longint'(FRAME_Q))
            conflict_mask[e] = 1'b1;
        end
        full   = &m_armed;
        accept = !late && (conflict_mask == '0) && !full;
        if (accept) write_mask[free] = 1'b1;
      end

      // mode, from the apply strobe of this cycle
      next = m_mode;
      next_anchor = 1'b0;
      if (!enable) begin
        next = MODE_DISABLED;
      end else if (m_apply.apply) begin
        next = MODE_ACQUIRE;
      end else begin
        case (m_mode)
          MODE_DISABLED: begin
            next = acq_bypass ? MODE_SYNC : MODE_ACQUIRE;
            next_anchor = acq_bypass;
          end
          MODE_ACQUIRE, MODE_HOLDOVER: begin
            if (acq_applied) begin
              next = MODE_SYNC;
              next_anchor = 1'b1;
            end
          end
          MODE_SYNC: begin
            if (comb_init) next = MODE_TRACK;
            else if (frame_start && m_sync_frames == SYNC_FRAMES - 1) next = MODE_ACQUIRE;
          end
          MODE_TRACK: if (lol) next = MODE_HOLDOVER;
          default: next = MODE_DISABLED;
        endcase
      end
      holdover_next = m_holdover_frames + ((frame_start && m_holdover_frames < 65535) ? 1 : 0);
      timeout_now = (m_mode == MODE_HOLDOVER) && frame_start && !m_timeout_fired &&
          (holdover_timeout != 0) && (holdover_next >= holdover_timeout);

      // registered outputs
      mark_index = lowest(marks);
      m_ev = '0;
      m_ev.applied = |marks;
      m_ev.applied_index = |marks ? mark_index : m_ev.applied_index;
      m_ev.rejected = p_arm && !accept;
      m_ev.reject_reason = p_arm ? {full, conflict_mask != '0, late} : 3'd0;
      m_ev.cancelled = |cancel_mask;
      m_ev.cancel_mask = cancel_mask;
      m_ev.discarded = |(cancel_mask & sat_mask());
      m_ev.discard_mask = cancel_mask & sat_mask();
      m_ev.lock_lost = (m_mode == MODE_TRACK) && (next == MODE_HOLDOVER);
      m_ev.holdover_timeout = timeout_now;

      m_apply = '0;
      if (|marks) begin
        m_apply.apply     = 1'b1;
        m_apply.new_epoch = m_cfg[mark_index].new_epoch;
        m_apply.tx_epoch  = m_cfg[mark_index].tx_epoch;
        m_apply.new_root  = m_cfg[mark_index].new_root;
        m_apply.zc_root   = m_cfg[mark_index].zc_root;
        m_sw_load         = m_cfg[mark_index].satellite;
        if (m_cfg[mark_index].satellite) begin
          m_sw_seg       = m_seg[mark_index];
          m_sw_seg.start = m_cfg[mark_index].apply_time;
        end
        if (m_applied_count != '1) m_applied_count++;
      end

      if (p_arm) begin
        m_last_index    = accept ? free : lowest(conflict_mask);
        m_last_rejected = !accept;
        m_last_late     = late;
        m_last_conflict = conflict_mask != '0;
        if (!accept && m_rejected_count != '1) m_rejected_count++;
      end

      m_sync_frames = (m_mode != MODE_SYNC) ? 0 : m_sync_frames + int'(frame_start);
      if (m_mode != MODE_HOLDOVER) begin
        m_holdover_frames = 0;
        m_timeout_fired   = 1'b0;
      end else begin
        m_holdover_frames = holdover_next;
        if (timeout_now) m_timeout_fired = 1'b1;
      end
      m_ev_mode = next != m_mode;
      m_anchor  = next_anchor;
      m_mode    = next;

      // table
      m_armed   = (m_armed & ~cancel_mask & ~marks) | write_mask;
      if (accept) begin
        m_cfg[free] = p_cfg;
        m_seg[free] = p_seg;
      end
      p_arm = cmd.arm;
      p_cfg = cfg;
      p_seg = eph_seg;
      p_t   = t_hist[1];
    end
    t_hist[3] = t_hist[2];
    t_hist[2] = t_hist[1];
    t_hist[1] = t;
  end

  // CHECK
  task automatic report(string what);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", checked_cycles, what);
  endtask

  always @(negedge clk) begin
    if (check_on) begin
      checked_cycles++;
      if (mark !== (model_marks() != '0))
        report($sformatf("mark %b, model %b at T %h", mark, model_marks(), t));
      if (apply !== m_apply) report($sformatf("apply %p, model %p", apply, m_apply));
      if (sw_load !== m_sw_load) report($sformatf("sw_load %b, model %b", sw_load, m_sw_load));
      if (sw_seg !== m_sw_seg) report("sw_seg differs from the model");
      if (ev !== m_ev) report($sformatf("event %p, model %p", ev, m_ev));
      if (status.armed !== m_armed || status.last_index !== m_last_index ||
          status.last_rejected !== m_last_rejected || status.last_late !== m_last_late ||
          status.last_conflict !== m_last_conflict || status.applied_count !== m_applied_count ||
          status.rejected_count !== m_rejected_count)
        report($sformatf(
               "status %p, model armed %b index %0d rej %b late %b conf %b counts %0d %0d",
               status,
               m_armed,
               m_last_index,
               m_last_rejected,
               m_last_late,
               m_last_conflict,
               m_applied_count,
               m_rejected_count
               ));
      if (mode !== m_mode || anchor !== m_anchor || ev_mode !== m_ev_mode)
        report($sformatf(
               "mode %s anchor %b event %b, model %s %b %b",
               mode.name(),
               anchor,
               ev_mode,
               m_mode.name(),
               m_anchor,
               m_ev_mode
               ));

      // coverage of the scenarios
      if (mark) count_marks++;
      if (ev.applied && sw_load) count_applied_sat++;
      if (ev.rejected) count_reject_reason[ev.reject_reason]++;
      if (ev.cancelled) count_cancelled++;
      if (ev.discarded && rst_n) count_discarded++;
      if (ev.discarded && !rst_n) count_reset_discard++;
      if (ev_mode) count_mode_change++;
      if (anchor) count_anchor++;
      if (ev.lock_lost) count_lock_lost++;
      if (ev.holdover_timeout) count_timeout++;
    end
  end

  mode_e mode_q;
  always @(posedge clk) begin
    if (check_on && rst_n && mode != mode_q) count_transition[int'(mode_q)][int'(mode)]++;
    mode_q <= mode;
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
      STEER_WILD: return tstamp_t'($urandom_range(1, 32'(MAX_STEP - 1)));
      default: return SAMPLE;
    endcase
  endfunction

  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cmd         = '0;
      comb_init   = 1'b0;
      acq_applied = 1'b0;
      acq         = '0;
      lol         = 1'b0;
      frame_start = 1'b0;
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

  // Stage one switch and write ARM, optionally with CANCEL or CLEAR_ALL
  task automatic arm(tstamp_t apply_time, bit satellite, bit with_cancel = 0, logic [1:0] index = 0,
                     bit with_clear = 0);
    cfg.apply_time   = apply_time;
    cfg.tx_epoch     = {$urandom, $urandom};
    cfg.satellite    = satellite;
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

  task automatic cancel(logic [1:0] index);
    cmd.cancel = 1'b1;
    cmd.cancel_index = index;
    tick();
  endtask

  task automatic clear_all();
    cmd.clear_all = 1'b1;
    tick();
  endtask

  // Outcome of the last ARM, two cycles after its command
  task automatic expect_arm(bit accepted, logic [2:0] reason, string what);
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

  task automatic wait_mode(mode_e wanted, string what);
    tick(2);
    settle();
    expect_true(mode == wanted, $sformatf(
                "%s: mode %s, expected %s", what, mode.name(), wanted.name()));
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  // CASES
  task automatic run_lead();
    tstamp_t t_before;
    enable = 1'b1;
    tick(4);
    for (int kind = 0; kind < 3; kind++) begin
      steer = steer_e'(kind);
      // The lead is measured from T of the cycle before the command pulse,
      // which is the cycle of the APB write at the top level.
      // one unit short of the lead: late
      t_before = t;
      tick();
      arm(t_before + LEAD_Q - 1, 1'b0);
      tick();
      expect_arm(1'b0, 3'b001, "arm one unit inside the lead");
      expect_true(status.last_late && !status.last_conflict, "LAST_LATE after a late arm");
      // the deadline of the previous cycle: one cycle late
      t_before = t;
      tick();
      tick();
      arm(t_before + LEAD_Q, 1'b1);
      tick();
      expect_arm(1'b0, 3'b001, "arm one cycle late");
      // exactly the lead: accepted, and applied on its sample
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
    for (int i = 0; i < SW_ENTRIES; i++) begin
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

    // back to back, one and two cycles apart, with times that no stale
    // entry holds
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

    // back to back on the frame edges, with the low halves equal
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

    // ARM one cycle before the mark conflicts, ARM in the mark or apply cycle does not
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
    arm(base + 2 * FRAME_Q, 1'b1);
    arm(base + 4 * FRAME_Q, 1'b0);
    arm(base + 6 * FRAME_Q, 1'b1);
    tick(2);
    settle();
    expect_true(status.armed == 4'b1111, "four entries armed");
    cancel(2'd1);
    settle();
    expect_true(
        ev.cancelled && ev.cancel_mask == 4'b0010 && ev.discarded && ev.discard_mask == 4'b0010,
        "cancel of a satellite entry");
    cancel(2'd2);
    settle();
    expect_true(ev.cancelled && ev.cancel_mask == 4'b0100 && !ev.discarded,
                "cancel of a beam entry discards nothing");
    cancel(2'd2);
    settle();
    expect_true(!ev.cancelled, "cancel of a free entry");
    clear_all();
    settle();
    expect_true(ev.cancel_mask == 4'b1001 && ev.discard_mask == 4'b1001, "clear-all");

    // ARM with CANCEL replaces, ARM with CLEAR_ALL starts a new table
    arm(base, 1'b1);
    tick();
    arm(base + SAMPLE, 1'b1, 1'b1, 2'd0);
    settle();
    expect_true(ev.cancel_mask == 4'b0001, "cancel part of ARM+CANCEL");
    tick();
    expect_arm(1'b1, 3'b000, "arm part of ARM+CANCEL");
    arm(base + 2 * FRAME_Q, 1'b0);
    tick();
    arm(base + 3 * SAMPLE, 1'b0, 1'b0, 2'd0, 1'b1);
    tick();
    expect_arm(1'b1, 3'b000, "ARM+CLEAR_ALL");
    expect_true(status.armed == 4'b0001, "one entry after ARM+CLEAR_ALL");

    // nothing reaches the predictor from the cancelled entries
    expect_true(!sw_load && count_applied_sat == 0, "no load before any switch");
    arm(base + 4 * FRAME_Q, 1'b1);
    tick();
    cancel(2'd1);
    clear_all();
    for (int i = 0; i < 1_000_000 && signed_diff(t, base + 5 * FRAME_Q) < 0; i++) tick();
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
    expect_true(ev.applied && !ev.cancelled && sw_load, "the mark wins over the cancel");
  endtask

  task automatic run_steer();
    for (int kind = 0; kind < 5; kind++) begin
      steer  = steer_e'(kind);
      enable = 1'b1;
      tick(4);
      for (int n = 0; n < 3; n++) begin
        arm(t + LEAD_Q + tstamp_t'($urandom_range(0, 32'hffff_ffff)), 1'($urandom));
        arm(t + LEAD_Q + 2 * FRAME_Q + tstamp_t'($urandom), 1'($urandom));
        wait_marks(2, 3 * FRAME_LEN);
      end
    end
    expect_true(count_marks == 30, "every steered switch marked");
  endtask

  task automatic run_jump();
    tstamp_t target;
    enable = 1'b1;
    steer  = STEER_NOMINAL;
    tick(4);
    target = t + 2 * LEAD_Q;
    arm(target, 1'b1);
    tick(100);
    t = target + 1000 * SAMPLE;
    tick();
    settle();
    expect_true(!mark, "no mark on the jump itself");
    tick(2);
    settle();
    expect_true(mark, "mark three cycles after the jump");
    tick();
    settle();
    expect_true(apply.apply && sw_seg.start == target, "apply after the jump");
    // a backward jump keeps the switch for the second pass
    target = t + 2 * LEAD_Q;
    arm(target, 1'b0);
    tick(1000);
    t = t - 1000 * LEAD_Q;
    tick(100);
    t = target - 10 * SAMPLE;
    wait_marks(1, 100);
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
    acq.valid = 1'b1;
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
    expect_true(mode == MODE_HOLDOVER && ev.lock_lost, "loss of lock");

    // holdover timeout after three frames, once, while attempts go on
    timeouts = count_timeout;
    for (int f = 0; f < 6; f++) begin
      frame_start = 1'b1;
      tick(50);
      expect_true(count_timeout - timeouts == (f >= 2 ? 1 : 0), "holdover timeout once");
    end
    acq_applied = 1'b1;
    tick();
    settle();
    expect_true(mode == MODE_SYNC && anchor, "holdover reacquired");

    // SYNC without a comb init falls back on the third frame start
    for (int f = 0; f < SYNC_FRAMES; f++) begin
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

    // bypass into SYNC, disable from every mode
    enable = 1'b0;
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
                    count_transition[MODE_HOLDOVER][MODE_DISABLED] > 0,
        "every transition seen");
  endtask

  task automatic run_reset();
    tstamp_t base;
    enable = 1'b1;
    steer  = STEER_WILD;
    tick(4);
    base = t + 2 * LEAD_Q;
    arm(base, 1'b1);
    arm(base + 2 * FRAME_Q, 1'b0);
    arm(base + 4 * FRAME_Q, 1'b1);
    tick(100);
    rst_n = 1'b0;
    tick();
    settle();
    expect_true(ev.discarded && ev.discard_mask == 4'b0101 && !ev.cancelled,
                "reset reports the satellite entries it clears");
    tick(2);
    settle();
    expect_true(!ev.discarded && status.armed == '0, "table empty in reset");
    rst_n = 1'b1;
    arm(base + SAMPLE, 1'b0);
    tick();
    expect_arm(1'b1, 3'b000, "arm in the first cycle after reset");
    wait_marks(1, 4 * MIN_LEAD);
    expect_true(!sw_load, "the cleared satellite entry never loads");
    for (int i = 0; i < 1_000_000 && signed_diff(t, base + 5 * FRAME_Q) < 0; i++) tick();
    expect_true(count_marks == 1, "cleared entries never mark");

    // reset in the mark cycle and in the apply cycle
    steer = STEER_NOMINAL;
    for (int delay = 0; delay < 2; delay++) begin
      base = t + LEAD_Q;
      arm(base, 1'b1);
      while (signed_diff(t, base) < 0) tick();
      tick(delay);
      do_reset(2);
      tick(5);
    end
    expect_true(count_reset_discard == 2 && count_marks == 2, "resets around the mark");
  endtask

  task automatic run_random(int unsigned cycles);
    int unsigned draw;
    tstamp_t     near;
    enable = 1'b1;
    holdover_timeout = 16'd2;
    for (int unsigned i = 0; i < cycles; i++) begin
      if (i % 200_000 == 0) steer = steer_e'($urandom_range(0, 4));
      draw = $urandom_range(0, 99_999);
      if (draw < 50) begin
        // times around the lead and around the armed entries
        near = t + LEAD_Q;
        case ($urandom_range(
            0, 3
        ))
          0: near = t + LEAD_Q - tstamp_t'($urandom_range(0, 2 * 65540)) + 65540;
          1: near = t + LEAD_Q + tstamp_t'($urandom_range(0, 8)) * FRAME_Q;
          2:
          near = status.armed != 0 ? m_cfg[lowest(status.armed)].apply_time + FRAME_Q -
              tstamp_t'($urandom_range(0, 2)) : t + LEAD_Q;
          default: near = t + LEAD_Q + tstamp_t'($urandom_range(0, 32'hffff_ffff)) * 16;
        endcase
        arm(near, 1'($urandom), $urandom_range(0, 49) == 0, 2'($urandom), $urandom_range(0, 199
            ) == 0);
      end else if (draw < 53) begin
        cancel(2'($urandom));
      end else if (draw < 54) begin
        clear_all();
      end else begin
        if (draw >= 100 && draw < 300) acq_applied = 1'b1;
        if (draw >= 300 && draw < 400) comb_init = 1'b1;
        if (draw >= 400 && draw < 430) lol = 1'b1;
        if (draw >= 500 && draw < 560) frame_start = 1'b1;
        if (draw >= 600 && draw < 605) enable = !enable;
        if (draw >= 700 && draw < 710) acq_bypass = !acq_bypass;
        if (draw == 900) do_reset($urandom_range(1, 3));
        else tick();
      end
    end
    $display("random run: %0d marks, rejections late %0d conflict %0d full %0d, %0d cancels",
             count_marks, count_reject_reason[3'b001], count_reject_reason[3'b010],
             count_reject_reason[3'b100], count_cancelled);
    expect_true(
        count_marks > 5 && count_reject_reason[3'b001] > 0 &&
                    count_reject_reason[3'b010] > 0 && count_cancelled > 0,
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
    expect_true(mode == MODE_SYNC, "SYNC in the first cycle after reset");
  endtask

  initial begin
    errors = 0;
    checked_cycles = 0;
    check_on = 1'b0;
    count_marks = 0;
    count_applied_sat = 0;
    count_cancelled = 0;
    count_discarded = 0;
    count_reset_discard = 0;
    count_mode_change = 0;
    count_anchor = 0;
    count_lock_lost = 0;
    count_timeout = 0;
    foreach (count_reject_reason[i]) count_reject_reason[i] = 0;
    foreach (count_transition[i, j]) count_transition[i][j] = 0;
    steer = STEER_NOMINAL;
    ppm_fraction = 0;
    m_armed = '0;
    p_arm = 1'b0;
    foreach (t_hist[i]) t_hist[i] = '0;
    rst_n = 1'b0;
    enable = 1'b0;
    acq_bypass = 1'b0;
    comb_init = 1'b0;
    acq_applied = 1'b0;
    acq = '0;
    lol = 1'b0;
    frame_start = 1'b0;
    holdover_timeout = 16'd68;
    cmd = '0;
    cfg = '0;
    eph_seg = '0;
    t = {16'h0123, $urandom, 16'h0000};
    if (!$value$plusargs("case=%s", test_case)) test_case = "bypass";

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
      "modes": run_modes();
      "reset": run_reset();
      "random": run_random(20_000_000);
      default: begin
        errors++;
        $error("unknown case %s", test_case);
      end
    endcase
    tick(4);
    if (checked_cycles < 10) begin
      errors++;
      $error("the model was not compared");
    end
    if (errors == 0)
      $display(
          "PASS tb_switch %s: %0d cycles, %0d marks, %0d mode changes",
          test_case,
          checked_cycles,
          count_marks,
          count_mode_change
      );
    else $error("FAIL tb_switch %s: %0d errors", test_case, errors);
    $finish;
  end

endmodule
