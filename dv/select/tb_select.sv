// Testbench of the output selector against a frame-level model of the selection rules.
module tb_select;
  timeunit 1ns; timeprecision 10ps;
  import cup_pkg::*;

  localparam int CHAINS = 2;
  localparam int LATENCY = 2;  // input cycle to output, in cycles
  localparam tstamp_t SAMPLE = 64'h1_0000;
  localparam int LAST = SYMS_PER_FRAME - 1;

  typedef enum int {
    FRAME_OPEN,
    FRAME_PASSED,
    FRAME_REFUSED
  } state_e;

  // DUT
  logic                     clk;
  logic                     rst_n;
  eqin_t       [CHAINS-1:0] eq;
  sel_frame_t  [CHAINS-1:0] frame;
  mode_e       [CHAINS-1:0] mode;
  handover_t                handover;
  seleq_t                   out;
  sel_status_t              status;
  sel_ev_t     [CHAINS-1:0] ev;
  count_t      [CHAINS-1:0] cut_count;
  count_t      [CHAINS-1:0] refused_count;
  count_t      [CHAINS-1:0] passed_count;

  cup_select #(
      .RX_CHAINS(CHAINS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_eq           (eq),
      .i_frame        (frame),
      .i_mode         (mode),
      .i_handover     (handover),
      .o_eq           (out),
      .o_status       (status),
      .o_ev           (ev),
      .o_cut_count    (cut_count),
      .o_refused_count(refused_count),
      .o_passed_count (passed_count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // SCHEDULE
  // Every input is planned per cycle before the run starts
  int cycles;
  eqin_t eq_plan[CHAINS][];
  sel_frame_t frame_plan[CHAINS][];
  mode_e mode_plan[CHAINS][];
  handover_t handover_plan[];
  bit reset_plan[];
  int errors;
  string test_case;

  function automatic void fail(string message);
    errors++;
    if (errors < 25) begin
      $error("tb_select: %s", message);
    end
  endfunction

  function automatic void plan_init(int length);
    cycles = length;
    for (int c = 0; c < CHAINS; c++) begin
      eq_plan[c] = new[length];
      frame_plan[c] = new[length];
      mode_plan[c] = new[length];
      for (int i = 0; i < length; i++) begin
        eq_plan[c][i] = '0;
        frame_plan[c][i] = '0;
        mode_plan[c][i] = MODE_TRACK;
      end
    end
    handover_plan = new[length];
    reset_plan = new[length];
    foreach (handover_plan[i]) begin
      handover_plan[i] = '0;
      reset_plan[i] = (i < 3);
    end
  endfunction

  tstamp_t t_base;

  function automatic tstamp_t t_of(int cycle);
    return t_base + tstamp_t'(cycle) * SAMPLE;
  endfunction

  // Mode of chain c from a cycle on
  function automatic void set_mode(int c, int from, mode_e value);
    for (int i = from; i < cycles; i++) begin
      mode_plan[c][i] = value;
    end
  endfunction

  function automatic void set_handover(int cycle, int chain, tstamp_t apply_time);
    handover_plan[cycle].apply = 1'b1;
    handover_plan[cycle].chain = chain_t'(chain);
    handover_plan[cycle].apply_time = apply_time;
  endfunction

  function automatic void pulse_cut(int c, int cycle, int length = 1);
    for (int i = cycle; i < cycle + length && i < cycles; i++) begin
      frame_plan[c][i].cut = 1'b1;
    end
  endfunction

  function automatic void commit_at(int c, int cycle, int number, tstamp_t t, bit reanchor = 0);
    if (cycle < 0 || cycle >= cycles) begin
      return;
    end
    frame_plan[c][cycle].commit = 1'b1;
    frame_plan[c][cycle].reanchor = reanchor;
    frame_plan[c][cycle].frame = FRAME_W'(number);
    frame_plan[c][cycle].t = t;
  endfunction

  // One symbol of `bin_count` bin_count from a cycle on; gaps are idle cycles inside it
  function automatic void symbol_at(int c, int cycle, int number, int symbol, int bin_count,
                                    bit demap, int gap_percent = 0, bit ends = 1);
    int at;
    logic [NVAR_W-1:0] nvar;
    nvar = NVAR_W'($urandom);
    at   = cycle;
    for (int b = 0; b < bin_count && at < cycles; b++) begin
      if (b > 0 && $urandom_range(99) < gap_percent) begin
        at++;
      end
      if (at >= cycles) begin
        break;
      end
      if (eq_plan[c][at].valid) begin
        $fatal(1, "tb_select: symbols of chain %0d overlap in cycle %0d", c, at);
      end
      eq_plan[c][at].valid = 1'b1;
      eq_plan[c][at].first = (b == 0);
      eq_plan[c][at].last = ends && (b == bin_count - 1);
      eq_plan[c][at].pilot = (b != bin_count - 1) && ($urandom_range(3) == 0);
      eq_plan[c][at].demap = demap;
      eq_plan[c][at].y = $urandom;
      eq_plan[c][at].h = $urandom;
      eq_plan[c][at].nvar = nvar;
      eq_plan[c][at].bin = BIN_W'(b);
      eq_plan[c][at].tag.frame_gen = number[0];
      eq_plan[c][at].tag.frame = FRAME_W'(number);
      eq_plan[c][at].tag.symbol = SYMBOL_W'(symbol);
      at++;
    end
  endfunction

  // Stream of one chain: frame f starts (first TX sample) at cycle start + k * period,
  // commits commit_lag cycles later, and symbol s reaches the selector at
  // start + first_lag + s * symbol_cycles.
  int symbol_cycles;
  int bins_per_symbol;
  int frame_cycles;
  int demap_off_percent;
  int gap_percent;

  function automatic void frame_at(int c, int number, int start, int commit_lag, int first_lag,
                                   int first_symbol = 1, int last_symbol = LAST);
    commit_at(c, start + commit_lag, number, t_of(start));
    for (int s = first_symbol; s <= last_symbol; s++) begin
      int at;
      at = start + first_lag + s * symbol_cycles;
      if (at >= 0 && at + bins_per_symbol < cycles) begin
        symbol_at(c, at, number, s, bins_per_symbol, $urandom_range(99) >= demap_off_percent,
                  gap_percent);
      end
    end
  endfunction

  function automatic void stream(int c, int first_number, int count, int start, int commit_lag,
                                 int first_lag);
    for (int k = 0; k < count; k++) begin
      frame_at(c, first_number + k, start + k * frame_cycles, commit_lag, first_lag);
    end
  endfunction

  // MODEL
  // Frames in flight per chain, oldest first, kept by the rules of the
  // specification with the selector note's order of the steps in one cycle.
  typedef struct {
    int      number;
    tstamp_t t;
    state_e  state;
    bit      fresh;   // committed in the current cycle
  } mframe_t;

  typedef struct {
    bit              valid;
    bit              cut;
    int              chain;
    eqin_t           eq;
    bit [CHAINS-1:0] ev_cut;
    bit [CHAINS-1:0] ev_refused;
    bit [CHAINS-1:0] ev_not_ready;
    int              ev_frame[CHAINS];
    mode_e           ev_mode[CHAINS];
    int              serving;
    bit              passing;
    int              passing_chain;
    tstamp_t         handover_time;
    longint          handover_count;
    longint          cuts[CHAINS];
    longint          refusals[CHAINS];
    longint          passes[CHAINS];
  } expect_t;

  mframe_t m_flight[CHAINS][$];
  int m_serving;
  int m_prior;
  tstamp_t m_th;
  longint m_handovers;
  bit m_open[CHAINS];
  bit m_last_symbol[CHAINS];
  bit m_was_track[CHAINS];
  longint m_cuts[CHAINS];
  longint m_refusals[CHAINS];
  longint m_passes[CHAINS];
  int passed_log[$];  // chain * 65536 + frame of every passed frame, in order
  int refused_log[$];
  int same_cycle_decisions;
  int total_passed;  // over the whole run, through resets
  int total_refused;
  int total_cut;

  function automatic void model_reset();
    for (int c = 0; c < CHAINS; c++) begin
      m_flight[c].delete();
      m_open[c] = 0;
      m_last_symbol[c] = 0;
      m_was_track[c] = 0;
      m_cuts[c] = 0;
      m_refusals[c] = 0;
      m_passes[c] = 0;
    end
    m_serving = 0;
    m_prior = 0;
    m_th = '0;
    m_handovers = 0;
  endfunction

  function automatic bit m_belongs(int c, tstamp_t t);
    if ($signed(t - m_th) >= 0) begin
      return c == m_serving;
    end
    return c == m_prior;
  endfunction

  // Frame x of chain c, given the other chain's frames as they stand now
  function automatic bit m_blocked(int c, mframe_t x);
    int o;
    o = 1 - c;
    for (int i = 0; i < m_flight[o].size(); i++) begin
      if (m_flight[o][i].state == FRAME_PASSED) begin
        return 1;
      end
      if (m_flight[o][i].state == FRAME_OPEN && m_belongs(
              o, m_flight[o][i].t
          ) && $signed(
              m_flight[o][i].t - x.t
          ) < 0) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic expect_t model_step(int n);
    expect_t e;
    bit cut_now[CHAINS];
    int deciding[$];
    e.valid = 0;
    e.cut = 0;
    e.chain = 0;
    e.eq = '0;
    e.ev_cut = '0;
    e.ev_refused = '0;
    e.ev_not_ready = '0;
    e.passing = 0;
    e.passing_chain = 0;
    for (int c = 0; c < CHAINS; c++) begin
      e.ev_mode[c]  = mode_plan[c][n];
      e.ev_frame[c] = 0;
    end

    // HANDOVER
    if (handover_plan[n].apply) begin
      int chain;
      chain = int'(handover_plan[n].chain);
      m_handovers++;
      if (chain != m_serving) begin
        m_prior = m_serving;
        m_serving = chain;
        m_th = handover_plan[n].apply_time;
        e.ev_not_ready[chain] = mode_plan[chain][n] != MODE_TRACK;
      end
    end

    // CUT
    for (int c = 0; c < CHAINS; c++) begin
      cut_now[c] = frame_plan[c][n].cut || (frame_plan[c][n].commit && frame_plan[c][n].reanchor) ||
          mode_plan[c][n] == MODE_DISABLED ||
          (m_was_track[c] && mode_plan[c][n] != MODE_TRACK);
      if (cut_now[c]) begin
        for (int i = 0; i < m_flight[c].size(); i++) begin
          if (m_flight[c][i].state == FRAME_PASSED) begin
            e.ev_cut[c]   = 1;
            e.ev_frame[c] = m_flight[c][i].number;
            m_cuts[c]++;
            total_cut++;
          end
        end
        if (m_open[c]) begin
          e.cut = 1;
        end
        m_flight[c].delete();
        m_open[c] = 0;
        m_last_symbol[c] = 0;
      end
    end

    // COMMIT
    for (int c = 0; c < CHAINS; c++) begin
      if (frame_plan[c][n].commit && !frame_plan[c][n].cut && mode_plan[c][n] != MODE_DISABLED) begin
        m_flight[c].push_back('{number: int'(frame_plan[c][n].frame), t: frame_plan[c][n].t,
                              state: FRAME_OPEN, fresh: 1});
        if (m_flight[c].size() > 2) begin
          void'(m_flight[c].pop_front());
          if (m_open[c]) begin
            e.cut = 1;
          end
          m_open[c] = 0;
          m_last_symbol[c] = 0;
        end
      end
    end

    // SYMBOL STARTS
    for (int c = 0; c < CHAINS; c++) begin
      eqin_t b;
      b = eq_plan[c][n];
      if (!b.valid || cut_now[c] || !b.first) begin
        continue;
      end
      if (m_open[c]) begin
        e.cut = 1;
      end
      m_open[c] = 0;
      m_last_symbol[c] = 0;
      for (int i = 0; i < m_flight[c].size(); i++) begin
        if (!m_flight[c][i].fresh && m_flight[c][i].number == int'(b.tag.frame)) begin
          // the frames before it have ended
          repeat (i) void'(m_flight[c].pop_front());
          m_last_symbol[c] = int'(b.tag.symbol) == LAST;
          if (b.tag.symbol != 0 && m_flight[c][0].state == FRAME_OPEN) begin
            deciding.push_back(c);
          end
          break;
        end
      end
    end

    // DECISIONS
    // Decided in order of C, so each one sees the other as decided first
    if (deciding.size() == 2) begin
      same_cycle_decisions++;
      if ($signed(m_flight[deciding[1]][0].t - m_flight[deciding[0]][0].t) < 0) begin
        deciding = '{deciding[1], deciding[0]};
      end
    end
    foreach (deciding[k]) begin
      int c;
      bit qualified;
      bit blocked;
      c = deciding[k];
      qualified = mode_plan[c][n] == MODE_TRACK && m_belongs(c, m_flight[c][0].t);
      blocked = m_blocked(c, m_flight[c][0]);
      if (qualified && !blocked) begin
        m_flight[c][0].state = FRAME_PASSED;
        m_passes[c]++;
        total_passed++;
        passed_log.push_back(c * 65536 + m_flight[c][0].number);
      end else begin
        m_flight[c][0].state = FRAME_REFUSED;
        if (qualified) begin
          m_refusals[c]++;
          total_refused++;
          e.ev_refused[c] = 1;
          e.ev_frame[c]   = m_flight[c][0].number;
          refused_log.push_back(c * 65536 + m_flight[c][0].number);
        end
      end
    end

    // FORWARDING
    for (int c = 0; c < CHAINS; c++) begin
      eqin_t b;
      b = eq_plan[c][n];
      if (!b.valid || cut_now[c]) begin
        continue;
      end
      if (b.first) begin
        m_open[c] = m_flight[c].size() != 0 && !m_flight[c][0].fresh &&
            m_flight[c][0].number == int'(b.tag.frame) && m_flight[c][0].state == FRAME_PASSED &&
            b.tag.symbol != 0 && b.demap;
      end
      if (m_open[c]) begin
        if (e.valid) begin
          fail($sformatf("model: both chains forward in input cycle %0d", n));
        end
        e.valid = 1;
        e.chain = c;
        e.eq = b;
      end
      if (b.last) begin
        m_open[c] = 0;
        if (m_last_symbol[c]) begin
          void'(m_flight[c].pop_front());
        end
        m_last_symbol[c] = 0;
      end
    end

    for (int c = 0; c < CHAINS; c++) begin
      for (int i = 0; i < m_flight[c].size(); i++) begin
        m_flight[c][i].fresh = 0;
      end
      m_was_track[c] = mode_plan[c][n] == MODE_TRACK;
    end

    // STATE SEEN AT THE PORTS
    e.serving = m_serving;
    e.handover_time = m_th;
    e.handover_count = m_handovers;
    for (int c = 0; c < CHAINS; c++) begin
      if (m_flight[c].size() != 0 && m_flight[c][0].state == FRAME_PASSED) begin
        e.passing = 1;
        e.passing_chain = c;
      end
      e.cuts[c] = m_cuts[c];
      e.refusals[c] = m_refusals[c];
      e.passes[c] = m_passes[c];
    end
    return e;
  endfunction

  // CHECK
  int forwarded_bins;
  int not_ready_seen;
  int open_cuts_seen;

  function automatic void compare(expect_t e, int n);
    if (out.eq.valid !== e.valid || out.cut !== e.cut) begin
      fail($sformatf(
           "input cycle %0d: valid %0b cut %0b, expected %0b %0b",
           n,
           out.eq.valid,
           out.cut,
           e.valid,
           e.cut
           ));
    end else if (e.valid && (out.eq !== e.eq || int'(out.chain) != e.chain)) begin
      fail($sformatf(
           "input cycle %0d: bin of chain %0d frame %0d symbol %0d, expected chain %0d",
           n,
           out.chain,
           out.eq.tag.frame,
           out.eq.tag.symbol,
           e.chain
           ));
    end
    forwarded_bins += int'(out.eq.valid);
    not_ready_seen += int'(ev[1].not_ready);
    open_cuts_seen += int'(out.cut);
    for (int c = 0; c < CHAINS; c++) begin
      if (ev[c].cut !== e.ev_cut[c] || ev[c].refused !== e.ev_refused[c] ||
          ev[c].not_ready !== e.ev_not_ready[c]) begin
        fail($sformatf(
             "input cycle %0d chain %0d: events cut %0b refused %0b not_ready %0b, expected %0b %0b %0b",
             n,
             c,
             ev[c].cut,
             ev[c].refused,
             ev[c].not_ready,
             e.ev_cut[c],
             e.ev_refused[c],
             e.ev_not_ready[c]
             ));
      end
      if ((e.ev_cut[c] || e.ev_refused[c]) && int'(ev[c].frame) != e.ev_frame[c]) begin
        fail($sformatf(
             "input cycle %0d chain %0d: event frame %0d, expected %0d",
             n,
             c,
             ev[c].frame,
             e.ev_frame[c]
             ));
      end
      if (e.ev_not_ready[c] && ev[c].mode != e.ev_mode[c]) begin
        fail($sformatf("input cycle %0d chain %0d: not-ready mode %0d", n, c, ev[c].mode));
      end
      if (longint'(cut_count[c]) != e.cuts[c] || longint'(refused_count[c]) != e.refusals[c] ||
          longint'(passed_count[c]) != e.passes[c]) begin
        fail($sformatf(
             "input cycle %0d chain %0d: counts %0d %0d %0d, expected %0d %0d %0d",
             n,
             c,
             cut_count[c],
             refused_count[c],
             passed_count[c],
             e.cuts[c],
             e.refusals[c],
             e.passes[c]
             ));
      end
    end
    if (int'(status.serving) != e.serving || status.passing !== e.passing ||
        (e.passing && int'(status.passing_chain) != e.passing_chain) ||
        status.handover_time !== e.handover_time ||
        longint'(status.handover_count) != e.handover_count) begin
      fail($sformatf(
           "input cycle %0d: status serving %0d passing %0b/%0d count %0d",
           n,
           status.serving,
           status.passing,
           status.passing_chain,
           status.handover_count
           ));
    end
  endfunction

  // RUN
  task automatic run_plan();
    expect_t pending[$];
    int input_cycle[$];
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      // outputs of the input cycle LATENCY cycles back are at the port now
      if (pending.size() == LATENCY) begin
        compare(pending.pop_front(), input_cycle.pop_front());
      end
      rst_n = !reset_plan[n];
      for (int c = 0; c < CHAINS; c++) begin
        eq[c] = eq_plan[c][n];
        frame[c] = frame_plan[c][n];
        mode[c] = mode_plan[c][n];
      end
      handover = handover_plan[n];
      if (reset_plan[n]) begin
        model_reset();
        pending.delete();
        input_cycle.delete();
      end else begin
        pending.push_back(model_step(n));
        input_cycle.push_back(n);
      end
    end
  endtask

  // EXPECTED FRAME LISTS
  function automatic void expect_logged(int logged[$], int wanted[$], string what);
    string text;
    text = "";
    foreach (logged[i]) begin
      text = {text, $sformatf(" %0d.%0d", logged[i] / 65536, logged[i] % 65536)};
    end
    if (logged.size() != wanted.size()) begin
      fail($sformatf("%s frames:%s (%0d), expected %0d", what, text, logged.size(), wanted.size()));
      return;
    end
    foreach (wanted[i]) begin
      if (logged[i] != wanted[i]) begin
        fail($sformatf(
             "%s frames:%s, expected %0d.%0d at %0d",
             what,
             text,
             wanted[i] / 65536,
             wanted[i] % 65536,
             i
             ));
      end
    end
  endfunction

  int none[$];

  function automatic int id(int c, int number);
    return c * 65536 + number;
  endfunction

  // CASES
  // Chain 0 serves frames 10.. and chain 1 runs frames 500.. with its own phase.
  // The handover sits at the start of chain 1's frame 503.
  int lag_commit;
  int random_start0;
  int lag_symbol[CHAINS];

  function automatic void two_streams(int phase1, int frames0, int frames1);
    stream(0, 10, frames0, 100, lag_commit, lag_symbol[0]);
    stream(1, 500, frames1, 100 + phase1, lag_commit, lag_symbol[1]);
  endfunction

  // Chain 1 runs 5 cycles behind chain 0 and T_h lies inside chain 0's frame 12,
  // so chain 1's first frame at or after T_h starts after frame 12 has ended
  task automatic case_gap();
    int h;
    int wanted[$];
    plan_init(10 * frame_cycles);
    two_streams(5, 7, 7);
    h = 100 + 2 * frame_cycles + frame_cycles / 2;
    set_handover(h, 1, t_of(h));
    wanted = '{id(0, 10), id(0, 11), id(0, 12), id(1, 503), id(1, 504), id(1, 505), id(1, 506)};
    run_plan();
    expect_logged(passed_log, wanted, "passed");
    expect_logged(refused_log, none, "refused");
  endtask

  // The new chain's first frame after T_h starts while the old one's is in flight
  task automatic case_overlap();
    int h;
    int wanted[$];
    plan_init(10 * frame_cycles);
    two_streams(frame_cycles / 2, 6, 6);
    h = 100 + frame_cycles / 2 + 2 * frame_cycles;
    set_handover(h, 1, t_of(h));
    // 10, 11 and 12 start before T_h, 502 at it, so 502 is refused whole
    wanted = '{id(0, 10), id(0, 11), id(0, 12), id(1, 503), id(1, 504), id(1, 505)};
    run_plan();
    expect_logged(passed_log, wanted, "passed");
    expect_logged(refused_log, '{id(1, 502)}, "refused");
  endtask

  // H1: the old chain is cut in mid-frame after T_h and the new chain goes on
  task automatic case_cut(string how);
    int h;
    int at;
    int wanted[$];
    plan_init(10 * frame_cycles);
    two_streams(frame_cycles / 2, 6, 6);
    h = 100 + frame_cycles / 2 + 2 * frame_cycles;
    set_handover(h, 1, t_of(h));
    // frame 12 of chain 0 is passed and in mid-frame; 502's first symbol is still to come
    at = h + lag_symbol[1] / 2;
    if (how == "switch") begin
      // a SATELLITE entry of chain 0 on the HANDOVER's sample
      at = h;
      pulse_cut(0, at);
      set_mode(0, at + 1, MODE_ACQUIRE);
    end else if (how == "dp_reset") begin
      pulse_cut(0, at, 200);
      set_mode(0, at + 1, MODE_DISABLED);
    end else if (how == "disable") begin
      set_mode(0, at, MODE_DISABLED);
    end else if (how == "reanchor") begin
      // chain 0 stays in TRACK, and its new frame starts after T_h, so it does not belong
      commit_at(0, at, 12, t_of(at - lag_commit), 1'b1);
    end else begin
      set_mode(0, at, MODE_HOLDOVER);
    end
    wanted = '{id(0, 10), id(0, 11), id(0, 12), id(1, 502), id(1, 503), id(1, 504), id(1, 505)};
    run_plan();
    expect_logged(passed_log, wanted, "passed");
    expect_logged(refused_log, none, "refused");
    if (m_cuts[0] != 1) begin
      fail($sformatf("%0d cuts of chain 0, expected 1", m_cuts[0]));
    end
  endtask

  // H2: backoffs of 16 and 200 samples, old frame at T_h - 100, new one at T_h
  task automatic case_backoff(bit old_first);
    int h;
    int b_old;
    int b_new;
    int wanted[$];
    // symbols long against the backoffs, as in the waveform
    symbol_cycles = 400;
    bins_per_symbol = 40;
    frame_cycles = SYMS_PER_FRAME * symbol_cycles;
    plan_init(5 * frame_cycles);
    b_old = old_first ? 200 : 16;
    b_new = old_first ? 16 : 200;
    lag_symbol[0] = 3 * symbol_cycles + 220 - b_old;
    lag_symbol[1] = 3 * symbol_cycles + 220 - b_new;
    h = 100 + 2 * frame_cycles + 100;
    stream(0, 10, 4, 100, lag_commit, lag_symbol[0]);
    stream(1, 500, 4, h - 2 * frame_cycles, lag_commit, lag_symbol[1]);
    set_handover(h, 1, t_of(h));
    // frame 502 starts at T_h while 12 is in flight, whichever first symbol comes first
    wanted = '{id(0, 10), id(0, 11), id(0, 12), id(1, 503)};
    run_plan();
    expect_logged(passed_log, wanted, "passed");
    expect_logged(refused_log, '{id(1, 502)}, "refused");
  endtask

  // HANDOVER to a chain in SYNC; it enters TRACK inside its second frame after T_h
  task automatic case_not_ready();
    int h;
    int wanted[$];
    plan_init(10 * frame_cycles);
    two_streams(frame_cycles / 2, 4, 6);
    h = 100 + frame_cycles / 2 + 2 * frame_cycles;
    set_handover(h, 1, t_of(h));
    set_mode(1, 0, MODE_SYNC);
    // TRACK after 503's first data symbol and before 504's
    set_mode(1, h + frame_cycles + lag_symbol[1] + 3 * symbol_cycles, MODE_TRACK);
    wanted = '{id(0, 10), id(0, 11), id(0, 12), id(1, 504), id(1, 505)};
    run_plan();
    expect_logged(passed_log, wanted, "passed");
    expect_logged(refused_log, none, "refused");
  endtask

  // A HANDOVER naming the serving chain changes only the count
  task automatic case_self();
    int h;
    int wanted[$];
    plan_init(9 * frame_cycles);
    two_streams(frame_cycles / 2, 6, 6);
    h = 100 + frame_cycles / 2 + 2 * frame_cycles;
    set_handover(h, 1, t_of(h));
    set_handover(h + frame_cycles, 1, t_of(h + frame_cycles));
    set_handover(h + frame_cycles + 7, 1, t_of(h - 3 * frame_cycles));
    wanted = '{id(0, 10), id(0, 11), id(0, 12), id(1, 503), id(1, 504), id(1, 505)};
    run_plan();
    expect_logged(passed_log, wanted, "passed");
    if (m_handovers != 3 || m_th != t_of(h)) begin
      fail("self HANDOVER changed the handover time");
    end
  endtask

  // First data symbols of both chains in one cycle. Variant 0: both belong and
  // the new chain's frame, with the later C, is refused. Variant 1: no HANDOVER,
  // and chain 1's frame with the earlier C does not belong. Variant 2: the old
  // chain is in SYNC, so its frame is refused and the new chain's passes.
  task automatic case_same_cycle(int variant);
    int h;
    int wanted[$];
    plan_init(8 * frame_cycles);
    lag_symbol[0] = 3 * symbol_cycles + 50;
    lag_symbol[1] = 3 * symbol_cycles + ((variant == 1) ? 100 : 0);
    h = 100 + 2 * frame_cycles + ((variant == 1) ? -50 : 50);
    stream(0, 10, 4, 100, lag_commit, lag_symbol[0]);
    stream(1, 500, 4, h - 2 * frame_cycles, lag_commit, lag_symbol[1]);
    if (variant != 1) begin
      set_handover(h, 1, t_of(h));
    end
    if (variant == 2) begin
      set_mode(0, 0, MODE_SYNC);
    end
    run_plan();
    if (same_cycle_decisions < 3) begin
      fail($sformatf("%0d first symbols met in one cycle", same_cycle_decisions));
    end
    case (variant)
      0: wanted = '{id(0, 10), id(0, 11), id(0, 12), id(1, 503)};
      1: wanted = '{id(0, 10), id(0, 11), id(0, 12), id(0, 13)};
      default: wanted = '{id(1, 502), id(1, 503)};
    endcase
    expect_logged(passed_log, wanted, "passed");
    if (variant == 0) begin
      expect_logged(refused_log, '{id(1, 502)}, "refused");
    end else begin
      expect_logged(refused_log, none, "refused");
    end
  endtask

  function automatic bit free(int c, int at, int length);
    for (int i = at; i < at + length; i++) begin
      if (i >= cycles || eq_plan[c][i].valid) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Frames that stop: 11 stops inside symbol 60 and 12 sends nothing, so 13's
  // commit pushes 11 out with its symbol open. 13 stops inside symbol 90 and
  // the first symbol of 14 ends it. Neither end is a cut of the frame.
  task automatic case_stale();
    int wanted[$];
    plan_init(7 * frame_cycles);
    frame_at(0, 10, 100, lag_commit, lag_symbol[0]);
    frame_at(0, 11, 100 + frame_cycles, lag_commit, lag_symbol[0], 1, 59);
    symbol_at(0, 100 + frame_cycles + lag_symbol[0] + 60 * symbol_cycles, 11, 60, 5, 1, 0, 0);
    commit_at(0, 100 + 2 * frame_cycles + lag_commit, 12, t_of(100 + 2 * frame_cycles));
    frame_at(0, 13, 100 + 3 * frame_cycles, lag_commit, lag_symbol[0], 1, 89);
    symbol_at(0, 100 + 3 * frame_cycles + lag_symbol[0] + 90 * symbol_cycles, 13, 90, 5, 1, 0, 0);
    frame_at(0, 14, 100 + 4 * frame_cycles, lag_commit, lag_symbol[0]);
    wanted = '{id(0, 10), id(0, 11), id(0, 13), id(0, 14)};
    run_plan();
    expect_logged(passed_log, wanted, "passed");
    if (open_cuts_seen != 2 || total_cut != 0) begin
      fail($sformatf(
           "%0d symbols cut at the output, %0d frames counted as cut, expected 2 and 0",
           open_cuts_seen,
           total_cut
           ));
    end
  endtask

  // Random schedules: handovers either way, modes, cuts, re-anchors and
  // unmatched symbols, checked against the model alone
  task automatic case_random(int rounds);
    int frames;
    plan_init(rounds * frame_cycles + 200);
    frames = rounds + 2;
    for (int c = 0; c < CHAINS; c++) begin
      int start;
      int number;
      number = 100 + 1000 * c;
      lag_symbol[c] = $urandom_range(2 * symbol_cycles + lag_commit + 4, 4 * symbol_cycles);
      // chain 1's first data symbols meet chain 0's in the same cycles
      start = (c == 0) ? 50 + $urandom_range(frame_cycles - 1) - frame_cycles :
          random_start0 + lag_symbol[0] - lag_symbol[1];
      random_start0 = start;
      for (int k = 0; k < frames; k++) begin
        int lag;
        lag = lag_symbol[c];
        // now and then a frame whose symbols come at another lag or stop early
        if ($urandom_range(9) == 0) begin
          lag += $urandom_range(0, 4) - 2;
        end
        // chain 1's frames move to another phase of the symbol grid halfway
        if (c == 1 && k == frames / 2) begin
          start += symbol_cycles * $urandom_range(20, 100);
        end
        frame_at(c, number + k, start + k * frame_cycles, lag_commit, lag, 1, ($urandom_range(9
                 ) == 0) ? $urandom_range(1, LAST) : LAST);
      end
    end
    // Every four frames a HANDOVER to the other chain, then one disturbance of
    // either chain in the next frames
    for (int e = 0; e < rounds / 4; e++) begin
      int at;
      int c;
      at = e * 4 * frame_cycles + $urandom_range(frame_cycles / 2, 2 * frame_cycles);
      c  = (e % 2 == 0) ? 1 : 0;
      case ($urandom_range(
          5
      ))
        // on the sample of T_h, which a commit of either chain may have passed
        0, 1, 2: set_handover(at, c, t_of(at));
        3: set_handover(at, c, t_of(at + $urandom_range(0, 2 * frame_cycles) - frame_cycles));
        4: set_handover(at, 1 - c, t_of(at));
        default: ;
      endcase
      at += $urandom_range(0, 2 * frame_cycles);
      c = $urandom_range(CHAINS - 1);
      case ($urandom_range(
          7
      ))
        0: pulse_cut(c, at, $urandom_range(1, 30));
        1:
        commit_at(c, at, $urandom_range(0, 3) + 100 + 1000 * c + (at / frame_cycles), t_of(at
                  ) - tstamp_t'($urandom_range(0, 9999)), 1'b1);
        2, 3: begin
          mode_e m;
          m = mode_e'($urandom_range(0, 4));
          set_mode(c, at, m);
          set_mode(c, at + $urandom_range(1, frame_cycles), MODE_TRACK);
        end
        4: begin
          set_mode(c, at, mode_e'($urandom_range(0, 4)));
          set_mode(c, at + $urandom_range(frame_cycles, 3 * frame_cycles), MODE_TRACK);
        end
        default: ;
      endcase
    end
    for (int i = 0; i < rounds; i++) begin
      int at;
      int c;
      at = $urandom_range(10, cycles - 1);
      c  = $urandom_range(CHAINS - 1);
      if (free(c, at, 3)) begin
        symbol_at(c, at, $urandom_range(0, 65535), $urandom_range(0, LAST), 3, 1);
      end
    end
    for (int i = 0; i < 2; i++) begin
      int at;
      at = $urandom_range(200, cycles - 20);
      reset_plan[at] = 1'b1;
      reset_plan[at+1] = ($urandom_range(1) == 0);
    end
    run_plan();
  endtask

  // WATCHDOG
  initial begin
    #100ms;
    $fatal(1, "tb_select: timeout");
  end

  // MAIN
  initial begin
    if (!$value$plusargs("case=%s", test_case)) begin
      $fatal(1, "tb_select: +case missing");
    end
    rst_n = 1'b0;
    eq = '0;
    frame = '0;
    mode = {CHAINS{MODE_DISABLED}};
    handover = '0;
    errors = 0;
    // the low word of T wraps inside every run
    t_base = 64'h0000_1234_FFE0_0000;
    symbol_cycles = 16;
    bins_per_symbol = 10;
    frame_cycles = SYMS_PER_FRAME * symbol_cycles;
    demap_off_percent = 0;
    gap_percent = 0;
    lag_commit = 4;
    lag_symbol = '{3 * symbol_cycles, 3 * symbol_cycles + 5};
    model_reset();
    case (test_case)
      "gap": case_gap();
      "overlap": case_overlap();
      "cut_switch": case_cut("switch");
      "cut_dp_reset": case_cut("dp_reset");
      "cut_disable": case_cut("disable");
      "cut_track": case_cut("track");
      "cut_reanchor": case_cut("reanchor");
      "backoff": begin
        case_backoff(1'b0);
        passed_log.delete();
        refused_log.delete();
        case_backoff(1'b1);
      end
      "not_ready": begin
        case_not_ready();
        if (not_ready_seen != 1) begin
          fail($sformatf("%0d not-ready events, expected 1", not_ready_seen));
        end
      end
      "self": case_self();
      "stale": case_stale();
      "same_cycle": begin
        for (int variant = 0; variant < 3; variant++) begin
          passed_log.delete();
          refused_log.delete();
          same_cycle_decisions = 0;
          case_same_cycle(variant);
        end
      end
      "random": begin
        demap_off_percent = 5;
        gap_percent = 10;
        bins_per_symbol = 8;
        // the sign of T wraps in the random run
        t_base = 64'h7FFF_FFFF_FFF0_0000;
        case_random(80);
        if (total_refused == 0 || total_cut == 0 || total_passed < 30 ||
            same_cycle_decisions == 0) begin
          fail($sformatf(
               "random run too tame: %0d passed, %0d refused, %0d cut, %0d same-cycle",
               total_passed,
               total_refused,
               total_cut,
               same_cycle_decisions
               ));
        end
        $display("tb_select random: %0d passed, %0d refused, %0d cut, %0d same-cycle decisions",
                 total_passed, total_refused, total_cut, same_cycle_decisions);
      end
      default: $fatal(1, "tb_select: unknown case %s", test_case);
    endcase
    if (forwarded_bins == 0) begin
      fail("nothing forwarded");
    end
    $display(
        "tb_select %s: %0d cycles, %0d bins forwarded, passed %0d/%0d, refused %0d/%0d, cut %0d/%0d, %0d errors",
        test_case, cycles, forwarded_bins, passed_count[0], passed_count[1], refused_count[0],
        refused_count[1], cut_count[0], cut_count[1], errors);
    if (errors != 0) begin
      $error("tb_select: %0d errors", errors);
    end
    $finish;
  end

endmodule
