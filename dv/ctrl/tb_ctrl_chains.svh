  // RECEIVE CHAINS AND THE SHARED SWITCH TABLE
  localparam int OTHER_GROUP = 7;

  task automatic need_two_chains();
    if (CHAINS < 2) $fatal(1, "case %s runs on the two-chain build", test_case);
  endtask

  // T of the sample on which an entry with time when applies
  function automatic bit [63:0] landing_of(bit [63:0] when);
    return (when + 64'hFFFF) & ~64'hFFFF;
  endfunction

  function automatic int count_chain(event_t seen[$], int code, int chain);
    int total = 0;
    foreach (seen[n]) if (seen[n].code == code && seen[n].chain == chain) total++;
    return total;
  endfunction

  // Exactly one event of a code and chain, with its data, raised from first to last
  function automatic void chain_event(event_t seen[$], int code, int chain, bit [31:0] data,
                                      longint first, longint last, string what);
    event_t found;
    int total = 0;
    foreach (seen[n])
    if (seen[n].code == code && seen[n].chain == chain) begin
      found = seen[n];
      total++;
    end
    if (total != 1) begin
      fail($sformatf("%s: %0d events 0x%02x of chain %0d, expected one", what, total, code, chain));
      return;
    end
    if (found.data != data)
      fail($sformatf(
           "%s: event 0x%02x of chain %0d data 0x%08x, expected 0x%08x",
           what,
           code,
           chain,
           found.data,
           data
           ));
    if (cycle_of(found.stamp) < first || cycle_of(found.stamp) > last)
      fail($sformatf(
           "%s: event 0x%02x of chain %0d raised in cycle %0d, expected %0d to %0d",
           what,
           code,
           chain,
           cycle_of(
               found.stamp
           ),
           first,
           last
           ));
  endfunction

  function automatic void no_chain_event(event_t seen[$], int code, int chain, string what);
    int total = count_chain(seen, code, chain);
    if (total != 0)
      fail($sformatf("%s: %0d events 0x%02x of chain %0d, expected none", what, total, code, chain
           ));
  endfunction

  // The events of exactly one code raised in one cycle, in FIFO order, are those of the chains
  // listed, each with its data
  function automatic void events_in_cycle(event_t seen[$], longint at, int code, int chains[$],
                                          bit [31:0] data[$], string what);
    event_t found[$];
    foreach (seen[n])
    if (seen[n].code == code && cycle_of(seen[n].stamp) == at) found.push_back(seen[n]);
    if (found.size() != chains.size()) begin
      fail($sformatf(
           "%s: %0d events 0x%02x in cycle %0d, expected %0d",
           what,
           found.size(),
           code,
           at,
           chains.size()
           ));
      return;
    end
    foreach (found[n])
    if (found[n].chain != chains[n] || found[n].data != data[n])
      fail($sformatf(
           "%s: event %0d of code 0x%02x in cycle %0d names chain %0d with 0x%08x, expected chain %0d with 0x%08x",
           what,
           n,
           code,
           at,
           found[n].chain,
           found[n].data,
           chains[n],
           data[n]
           ));
  endfunction

  // SW_STATUS after an ARM that must be rejected for the reasons given, and its event
  task automatic arm_rejected(bit [63:0] when, bit [31:0] cfg, bit [31:0] reasons,
                              int conflict_index, string what, ref int rejected);
    bit [31:0] prior, later;
    longint done;
    event_t seen [$];
    read("SW_STATUS", prior);
    write64("SW_TIME", when);
    write("SW_CFG", cfg);
    write("SW_CMD", SW_ARM);
    done = last_done;
    tick(6);
    read("SW_STATUS", later);
    rejected++;
    if (armed_of(later) != armed_of(prior))
      fail($sformatf("%s changed ARMED from %b to %b", what, armed_of(prior), armed_of(later)));
    if (!later[SW_LAST_REJECTED] || later[SW_LAST_LATE] != reasons[0] ||
        later[SW_LAST_CONFLICT] != reasons[1] || later[SW_LAST_ABSENT] != reasons[3] ||
        last_index(
            later
        ) != conflict_index)
      fail($sformatf(
           "%s: SW_STATUS 0x%08x, expected reasons 0x%0x and LAST_INDEX %0d",
           what,
           later,
           reasons,
           conflict_index
           ));
    expect_value("SW_REJECTED_COUNT", 32'hFFFFFFFF, rejected, what);
    collect(what, seen);
    chain_event(seen, EV_SW_REJECTED, 0, reasons, done + 1, done + 1 + EVENT_SLACK, what);
    no_event(seen, EV_SW_APPLIED, what);
  endtask

  task automatic arm_accepted(bit [63:0] when, bit [31:0] cfg, string what, output int index);
    bit [31:0] prior, later;
    read("SW_STATUS", prior);
    write64("SW_TIME", when);
    write("SW_CFG", cfg);
    write("SW_CMD", SW_ARM);
    tick(6);
    read("SW_STATUS", later);
    check_accepted(prior, later, what, index);
  endtask

  // Each switch command below is judged by its own rules; all events are collected
  task automatic cancel_entry(int index, bit satellite, string what);
    event_t seen [$];
    longint done;
    write("SW_CMD", SW_CANCEL | (32'(index) << 4));
    done = last_done;
    tick(6);
    collect(what, seen);
    chain_event(seen, EV_SW_CANCELLED, 0, 32'h1 << index, done + 1, done + 1 + EVENT_SLACK, what);
    if (satellite)
      chain_event(seen, EV_SEG_DISCARDED, 0, 32'h1 << index, done + 1, done + 1 + EVENT_SLACK,
                  what);
    else no_event(seen, EV_SEG_DISCARDED, what);
  endtask

  // ENTRIES NAMING A CHAIN THAT THE BUILD DOES NOT HAVE
  task automatic case_switch_absent();
    bit [31:0] value;
    bit [63:0] far, when;
    int index;
    int rejected = 0;
    longint set_done, done;
    event_t seen[$];
    if (CHAINS != 1) $fatal(1, "case %s runs on the single-chain build", test_case);
    all_background();
    write64("SW_TX_EPOCH", 64'h0);
    far = t_of(cycle) + (64'(20 * FRAME) << 16);

    // a beam, a HANDOVER and a late satellite entry naming chain 1
    arm_rejected(far, switch_cfg(0, 1), SW_REASON_ABSENT, 0, "beam switch of chain 1", rejected);
    arm_rejected(far, switch_cfg(0, 1, 1), SW_REASON_ABSENT, 0, "HANDOVER to chain 1", rejected);
    arm_rejected(t_of(cycle + 30) + (64'(MIN_LEAD - 100) << 16), switch_cfg(1, 1),
                 SW_REASON_ABSENT | SW_REASON_LATE, 0, "late satellite switch of chain 1",
                 rejected);
    expect_bit("ERR_STATUS", ERR_SW_REJECTED, 1, "entries naming chain 1");
    expect_value("SEL_STATUS", 32'hFFFFFFFF, 32'h0, "HANDOVER to chain 1 rejected");
    expect_value("SEL_HANDOVER_COUNT", 32'hFFFFFFFF, 32'h0, "HANDOVER to chain 1 rejected");

    // absent together with a full table, and with a conflicting HANDOVER
    for (int n = 0; n < SW_TABLE; n++)
      arm_accepted(far + (64'(2 * n * FRAME) << 16), switch_cfg(n % 2), $sformatf(
                   "entry %0d of chain 0", n), index);
    arm_rejected(far + (64'(20 * FRAME) << 16), switch_cfg(0, 1), SW_REASON_ABSENT | SW_REASON_FULL,
                 0, "beam switch of chain 1 into a full table", rejected);
    write("SW_CMD", SW_CLEAR_ALL);
    tick(6);
    collect("clear-all", seen);
    arm_accepted(far, switch_cfg(0, 0, 1), "HANDOVER to chain 0", index);
    arm_rejected(far + (64'(FRAME / 2) << 16), switch_cfg(0, 1, 1),
                 SW_REASON_ABSENT | SW_REASON_CONFLICT, index,
                 "HANDOVER to chain 1 half a frame from another", rejected);

    // chain 0 in its datapath reset: an ARM naming chain 1 is judged, one naming chain 0 refused
    write("CTRL", CTRL_DP_RESET);
    set_done = last_done;
    write64("SW_TIME", far + (64'(10 * FRAME) << 16));
    write("SW_CFG", switch_cfg(0, 1));
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 0);
    done = last_done;
    tick(6);
    collect("ARM naming chain 1 in chain 0's datapath reset", seen);
    rejected++;
    chain_event(seen, EV_SW_REJECTED, 0, SW_REASON_ABSENT, done + 1, done + 1 + EVENT_SLACK,
                "ARM naming chain 1 in chain 0's datapath reset");
    write("SW_CFG", switch_cfg(0, 0));
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 1);
    write_offset(addr("SW_CMD"), SW_CLEAR_ALL, 4'hF, 1);
    tick(6);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h1 << index,
                 "HANDOVER kept through the datapath reset, commands refused");
    expect_value("SW_REJECTED_COUNT", 32'hFFFFFFFF, rejected, "refused commands");
    write("CTRL", 32'h0);
    collect("chain 0's datapath reset", seen);
    no_event(seen, EV_SW_REJECTED, "refused commands");
    no_event(seen, EV_SW_CANCELLED, "refused commands");
    write("SW_CMD", SW_CLEAR_ALL);
    tick(6);
    collect("clear-all", seen);
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 0, "nothing applied");

    // a HANDOVER to the serving chain applies and changes nothing else, T_h included
    when = t_of(cycle + 40) + (64'(MIN_LEAD + 500) << 16);
    arm_accepted(when, switch_cfg(0, 0, 1), "HANDOVER to serving chain 0", index);
    wait_until(cycle_of(when) + 20);
    collect("HANDOVER to serving chain 0", seen);
    chain_event(seen, EV_SW_APPLIED, 0, entry_word(EV_SW_APPLIED, index), cycle_of(when), cycle_of(
                when), "HANDOVER to serving chain 0");
    no_event(seen, EV_HANDOVER_NOT_READY, "HANDOVER to serving chain 0");
    expect_value("SEL_STATUS", 32'hFFFFFFFF, 32'h0, "HANDOVER to serving chain 0");
    expect_value("SEL_HANDOVER_T_LO", 32'hFFFFFFFF, 32'h0, "T_h kept");
    expect_value("SEL_HANDOVER_T_HI", 32'hFFFFFFFF, 32'h0, "T_h kept");
    expect_value("SEL_HANDOVER_COUNT", 32'hFFFFFFFF, 32'h1, "HANDOVER to serving chain 0");
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 32'h1, "HANDOVER to serving chain 0");
    expect_bit("STATUS", STATUS_SERVING, 1, "HANDOVER to serving chain 0");
    expect_bit("EVT_STATUS", EVT_SW_APPLIED, 1, "HANDOVER to serving chain 0");
    expect_bit("EVT_STATUS", EVT_HANDOVER_NOT_READY, 0, "HANDOVER to serving chain 0");
  endtask

  // ENTRIES OF BOTH CHAINS IN THE SHARED TABLE
  // Enables a chain with the bypass, into SYNC
  task automatic enable_bypass(int chain);
    write("CTRL", CTRL_ENABLE | CTRL_ACQ_BYPASS, chain);
  endtask

  // Two entries of different chains on one sample: both apply there, chain 0 first
  task automatic apply_pair(bit satellite0, bit satellite1, string what);
    bit [63:0] when;
    longint at;
    int index[2];
    bit sat[2] = '{satellite0, satellite1};
    bit [31:0] applied_before, value;
    event_t seen[$];
    int chains[$];
    bit [31:0] data[$];

    read("SW_APPLIED_COUNT", applied_before);
    for (int chain = 0; chain < 2; chain++) begin
      if (ctrl_value[chain] != 0) begin
        write("CTRL", 32'h0, chain);
        tick(4);
      end
      enable_bypass(chain);
      if (sat[chain]) stage_segment(64'h0, 64'(chain + 1) << 40, 0, chain);
    end
    when = t_of(cycle + 40) + (64'(MIN_LEAD + 2000) << 16);
    at   = cycle_of(when);
    write64("SW_TX_EPOCH", 64'h0);
    for (int chain = 0; chain < 2; chain++)
      arm_accepted(when, switch_cfg(sat[chain], chain), $sformatf("%s, chain %0d", what, chain),
                   index[chain]);
    wait_until(at + 40);

    collect(what, seen);
    chains = '{0, 1};
    data   = '{entry_word(EV_SW_APPLIED, index[0]), entry_word(EV_SW_APPLIED, index[1])};
    events_in_cycle(seen, at, EV_SW_APPLIED, chains, data, what);
    data = '{MODE_ACQUIRE, MODE_ACQUIRE};
    events_in_cycle(seen, at + 2, EV_MODE_CHANGE, chains, data, what);
    foreach (seen[n])
      if (seen[n].code == EV_MODE_CHANGE && seen[n].data == MODE_ACQUIRE && cycle_of(
              seen[n].stamp
          ) != at + 2)
        fail($sformatf(
             "%s: MODE_CHANGE to ACQUIRE of chain %0d in cycle %0d",
             what,
             seen[n].chain,
             cycle_of(
                 seen[n].stamp
             )
             ));
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, applied_before + 2, what);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, what);
    for (int chain = 0; chain < 2; chain++) begin
      expect_flagged(when, $sformatf("%s, chain %0d", what, chain), chain);
      expect_value("STATUS", 32'h7, MODE_ACQUIRE, what, chain);
      expect_bit("EVT_STATUS", EVT_SW_APPLIED, 1, what, chain);
      if (sat[chain])
        expect_value("EPH_STATUS", 32'h1, 32'h1, "satellite switch loads its chain", chain);
      write("EVT_STATUS", 32'h1 << EVT_SW_APPLIED, chain);
    end
  endtask

  task automatic case_switch2();
    int entry[8];
    bit [63:0] when[8];
    bit [63:0] t0;
    bit [31:0] value;
    int index, extra;
    int rejected = 0;
    longint done;
    event_t seen[$];
    need_two_chains();
    all_background();
    write64("SW_TX_EPOCH", 64'h0);

    // eight entries, both chains on each time, fill the table
    t0 = t_of(cycle) + (64'(20 * FRAME) << 16);
    for (int n = 0; n < 8; n++) begin
      int chain = n % 2;
      bit satellite = (n / 2) % 2;
      when[n] = t0 + (64'((n / 2) * 2 * FRAME) << 16);
      arm_accepted(when[n], switch_cfg(satellite, chain), $sformatf(
                   "entry %0d of chain %0d", n, chain), entry[n]);
    end
    expect_value("SW_STATUS", SW_ARMED_MASK, armed_bits(8'hFF), "eight entries");
    arm_rejected(when[7] + (64'(4 * FRAME) << 16), switch_cfg(0, 0), SW_REASON_FULL, 0,
                 "ninth entry", rejected);

    // cancel by the three-bit index, the lowest free entry taken again, clear-all
    cancel_entry(entry[6], 1, "satellite entry 6 cancelled");
    cancel_entry(entry[7], 1, "satellite entry 7 cancelled");
    expect_value("SW_STATUS", SW_ARMED_MASK, armed_bits(8'h3F), "entries 6 and 7 cancelled");
    arm_accepted(when[7] + (64'(4 * FRAME) << 16), switch_cfg(0, 1, 1), "HANDOVER to chain 1",
                 index);
    write("SW_CMD", SW_CLEAR_ALL);
    done = last_done;
    tick(6);
    collect("clear-all of both chains", seen);
    chain_event(seen, EV_SW_CANCELLED, 0, 32'h7F, done + 1, done + 1 + EVENT_SLACK,
                "clear-all of both chains");
    chain_event(seen, EV_SEG_DISCARDED, 0, 32'h0C, done + 1, done + 1 + EVENT_SLACK,
                "clear-all of both chains");
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, "clear-all");

    // conflicts: same chain, or two HANDOVER entries, within one frame
    t0 = t_of(cycle) + (64'(20 * FRAME) << 16);
    arm_accepted(t0, switch_cfg(0, 0), "beam entry of chain 0", entry[0]);
    arm_accepted(t0, switch_cfg(1, 1), "satellite entry of chain 1 on the same time", entry[1]);
    arm_accepted(t0 + (64'(2 * FRAME) << 16), switch_cfg(0, 1, 1), "HANDOVER to chain 1", entry[2]);
    arm_rejected(t0 + (64'(FRAME / 2) << 16), switch_cfg(0, 0), SW_REASON_CONFLICT, entry[0],
                 "chain 0 half a frame from its entry", rejected);
    arm_rejected(t0 - (64'(FRAME / 2) << 16), switch_cfg(0, 1), SW_REASON_CONFLICT, entry[1],
                 "chain 1 half a frame before its entry", rejected);
    arm_rejected(t0 + (64'(2 * FRAME + FRAME / 2) << 16), switch_cfg(0, 0, 1), SW_REASON_CONFLICT,
                 entry[2], "HANDOVER to chain 0 half a frame from a HANDOVER to chain 1", rejected);
    arm_rejected(t0 + (64'(2 * FRAME) << 16), switch_cfg(0, 1), SW_REASON_CONFLICT, entry[2],
                 "beam entry of chain 1 on a HANDOVER to chain 1", rejected);
    arm_rejected(t0, switch_cfg(0, 0, 1), SW_REASON_CONFLICT, entry[0],
                 "HANDOVER to chain 0 on a beam entry of chain 0", rejected);
    arm_rejected(t0 + (64'(FRAME) << 16) - 64'h1, switch_cfg(0, 1), SW_REASON_CONFLICT, entry[1],
                 "chain 1 one unit inside a frame of its entry", rejected);
    arm_accepted(t0 + (64'(FRAME) << 16), switch_cfg(0, 1), "chain 1 exactly one frame away",
                 entry[3]);
    arm_rejected(t0 + (64'(FRAME + FRAME / 2) << 16), switch_cfg(0, 1, 1), SW_REASON_CONFLICT,
                 (entry[2] < entry[3]) ? entry[2] : entry[3],
                 "HANDOVER to chain 1 conflicting with two entries", rejected);
    arm_accepted(t0 + (64'(2 * FRAME) << 16), switch_cfg(0, 0),
                 "beam entry of chain 0 on a HANDOVER to chain 1", extra);
    write("SW_CMD", SW_CLEAR_ALL);
    tick(6);
    collect("clear-all", seen);
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 0, "nothing applied");

    // entries of both kinds on both chains at one time
    apply_pair(1, 0, "satellite switch of chain 0 and beam switch of chain 1");
    expect_value("EPH_STATUS", 32'h1, 32'h0, "beam switch loads no segment", 1);
    apply_pair(0, 1, "beam switch of chain 0 and satellite switch of chain 1");
    write("CTRL", 32'h0, 0);
    write("CTRL", 32'h0, 1);
    tick(6);
    collect("chains disabled", seen);
  endtask

  // HANDOVER AT THE CONTROL LEVEL
  // Chain 1 receives the generated stream, chain 0 an idle input
  tb_ephem_fit handover_fit;
  longint segment_next;
  localparam longint SEGMENT_SPAN = 1048576;

  task automatic keep_segments(int chain);
    bit [31:0] status;
    read("EPH_STATUS", status, chain);
    if (!status[1] && cycle - channel_origin() + MIN_LEAD + 1000 < segment_next) begin
      handover_fit.fit(real'(segment_next), real'(SEGMENT_SPAN));
      arm_fitted(handover_fit, segment_next, chain);
      segment_next += SEGMENT_SPAN;
    end
  endtask

  task automatic wait_with_segments(longint end_cycle, int chain);
    while (cycle < end_cycle - 2000) begin
      tick(2000);
      keep_segments(chain);
    end
    wait_until(end_cycle);
  endtask

  // A HANDOVER at when, its events and the selector registers after it
  task automatic handover_at(bit [63:0] when, int chain, bit not_ready, int mode,
                             bit [63:0] last_time, int count, string what);
    int index;
    longint at = cycle_of(landing_of(when));
    event_t seen[$];
    bit [63:0] seen_time;
    bit [31:0] status;
    arm_accepted(when, switch_cfg(0, chain, 1), what, index);
    wait_with_segments(at + 20, 1);
    collect(what, seen);
    chain_event(seen, EV_SW_APPLIED, chain, entry_word(EV_SW_APPLIED, index), at, at, what);
    if (not_ready)
      chain_event(seen, EV_HANDOVER_NOT_READY, chain, 32'(mode), at, at + EVENT_SLACK, what);
    else no_event(seen, EV_HANDOVER_NOT_READY, what);
    no_event(seen, EV_FRAME_CUT, what);
    no_event(seen, EV_FRAME_REFUSED, what);
    read("SEL_STATUS", status);
    if (status[0] != chain)
      fail($sformatf("%s: SEL_STATUS 0x%08x, SERVING not %0d", what, status, chain));
    read64("SEL_HANDOVER_T", seen_time);
    if (seen_time != last_time)
      fail($sformatf("%s: SEL_HANDOVER_T 0x%016x, expected 0x%016x", what, seen_time, last_time));
    expect_value("SEL_HANDOVER_COUNT", 32'hFFFFFFFF, count, what);
    for (int c = 0; c < 2; c++) begin
      expect_bit("STATUS", STATUS_SERVING, c == chain, what, c);
      expect_bit("EVT_STATUS", EVT_SW_APPLIED, c == chain, what, c);
      expect_bit("EVT_STATUS", EVT_HANDOVER_NOT_READY, not_ready && c == chain, what, c);
      clear_sticky(c);
    end
  endtask

  task automatic case_handover();
    string dir;
    tb_case cfg;
    tb_orbit orbit;
    real carrier_hz;
    bit [63:0] first_time, when, predicted;
    bit [31:0] value;
    longint limit, at;
    int frame_in_flight = -1;
    int last_symbol = 0;
    int passed_frames[int];
    int applied = 0;
    event_t seen[$];
    need_two_chains();
    all_background();

    // the stream on chain 1, set up as after any release
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=<run folder> is required");
    cfg = new();
    if (!cfg.load({dir, "/case.cfg"})) $fatal(1, "cannot read %s/case.cfg", dir);
    carrier_hz = (cfg.text("carrier", "ka") == "ku") ? 12.0e9 : 20.0e9;
    orbit = new(
        cfg.number(
            "orbit_alt_km", 550.0
        ),
        cfg.number(
            "terminal_offset_km", 0.0
        ),
        cfg.number(
            "pass_time_s", 0.0
        )
    );
    channel = new(orbit, carrier_hz, real'(cfg.whole("tx_epoch", 0)), 0.0,
                  64'(cfg.whole("seed", 1)) + 101);
    if (!channel.load_tx({dir, "/tx.txt"})) $fatal(1, "cannot read %s/tx.txt", dir);
    channel.set_taps(cfg.text("taps", "0:0:0"));
    channel.set_blockage("");
    channel.set_impairments(cfg.number("snr_db", 0.0), cfg.has_value("snr_db"), 0.0);
    handover_fit = new(orbit, carrier_hz, 0.0, 0.0, 1);
    limit = channel_origin() +
        longint'(channel.arrival_cycle(real'(cfg.whole("frames", 6)) * FRAME));
    watchdog = limit + 400000;
    write("FRAME_CFG0", (32'd25 << 16), 1);
    write("FRAME_CFG1", (32'd128 << 16) | 32'd64, 1);
    write64("TX_EPOCH", t_of(channel_origin() + cfg.whole("tx_epoch", 0)), 1);
    segment_next = SEGMENT_LEAD;
    handover_fit.fit(real'(segment_next), real'(SEGMENT_SPAN));
    arm_fitted(handover_fit, segment_next, 1);
    segment_next += SEGMENT_SPAN;

    // HANDOVER to a disabled chain 1 on a fractional time: it applies, not ready; then back
    first_time = t_of(cycle + 40) + (64'(MIN_LEAD + 500) << 16) + 64'h4321;
    handover_at(first_time, 1, 1, MODE_DISABLED, first_time, 1, "HANDOVER to disabled chain 1");
    applied++;
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, applied, "HANDOVER to disabled chain 1");
    expect_value("STATUS", 32'h7, MODE_DISABLED, "a HANDOVER moves no mode", 1);
    when = t_of(cycle + 40) + (64'(MIN_LEAD + 600) << 16);
    handover_at(when, 0, 1, MODE_DISABLED, when, 2, "HANDOVER back to disabled chain 0");
    applied++;

    // chain 1 on the stream into TRACK; its frames are refused while chain 0 serves
    enable_bypass(1);
    do begin
      wait_with_segments(cycle + 4000, 1);
      read("STATUS", value, 1);
    end while (value[2:0] != MODE_TRACK && cycle < limit);
    if (value[2:0] != MODE_TRACK) $fatal(1, "chain 1 not in TRACK");
    wait_with_segments(cycle + FRAME / 2, 1);
    if (llr_log.size() != 0) fail("LLR symbols from chain 1 in TRACK while chain 0 serves");

    // HANDOVER to chain 1 in TRACK: no HANDOVER_NOT_READY, and whole frames from after T_h
    when = t_of(cycle + 40) + (64'(MIN_LEAD + 800) << 16);
    at   = cycle_of(when);
    handover_at(when, 1, 0, 0, when, 3, "HANDOVER to chain 1 in TRACK");
    applied++;
    wait_with_segments(cycle + FRAME, 1);
    if (llr_log.size() == 0) fail("no LLR symbol from chain 1 serving in TRACK");
    else if (llr_log[0].done <= at || llr_log[0].tuser[6:0] != 1)
      fail($sformatf(
           "first LLR symbol after the HANDOVER is symbol %0d, delivered in cycle %0d",
           llr_log[0].tuser[6:0],
           llr_log[0].done
           ));
    first_time = when;

    // HANDOVER to the serving chain in TRACK changes only the count
    handover_at(t_of(cycle + 40) + (64'(MIN_LEAD + 700) << 16), 1, 0, 0, first_time, 4,
                "HANDOVER to serving chain 1");
    applied++;

    // HANDOVER to disabled chain 0 in the middle of a frame of chain 1: that frame ends whole
    read64("RS_PREAMBLE_T", predicted, 1);
    when = predicted + (64'(FRAME / 2) << 16);
    if ($signed(when - t_of(cycle + 200)) < (longint'(MIN_LEAD) << 16)) when += 64'(FRAME) << 16;
    at = cycle_of(landing_of(when));
    handover_at(when, 0, 1, MODE_DISABLED, when, 5, "HANDOVER to disabled chain 0");
    applied++;
    read("SEL_STATUS", value);
    if (value != 32'h300)
      fail($sformatf("SEL_STATUS 0x%08x after the HANDOVER, chain 1's frame still passing", value));
    wait_with_segments(at + FRAME, 1);
    expect_value("SEL_STATUS", 32'hFFFFFFFF, 32'h0, "chain 1's last frame ended");

    // LLR symbols: all of chain 1; after the HANDOVER only the frame in flight, to its end
    foreach (llr_log[n]) begin
      bit [31:0] tuser = llr_log[n].tuser;
      int frame = int'(tuser[22:7]);
      int symbol = int'(tuser[6:0]);
      if (!tuser[29]) fail($sformatf("LLR symbol %0d of frame %0d carries chain 0", symbol, frame));
      passed_frames[frame] = 1;
      if (llr_log[n].done < at) begin
        frame_in_flight = frame;
        last_symbol = symbol;
      end else if (frame != frame_in_flight || symbol != last_symbol + 1)
        fail($sformatf(
             "LLR symbol %0d of frame %0d after the HANDOVER, after symbol %0d of frame %0d",
             symbol,
             frame,
             last_symbol,
             frame_in_flight
             ));
      else last_symbol = symbol;
    end
    if (last_symbol != 127)
      fail($sformatf(
           "frame %0d in flight at the HANDOVER ended at symbol %0d", frame_in_flight, last_symbol
           ));
    expect_value("SEL_PASSED_COUNT", 32'hFFFFFFFF, passed_frames.num(), "frames of chain 1", 1);
    for (int c = 0; c < 2; c++) begin
      expect_value("SEL_CUT_COUNT", 32'hFFFFFFFF, 0, "no frame cut", c);
      expect_value("SEL_REFUSED_COUNT", 32'hFFFFFFFF, 0, "no frame refused", c);
    end
    expect_value("SEL_PASSED_COUNT", 32'hFFFFFFFF, 0, "chain 0 never in TRACK", 0);

    // HANDOVER to the serving chain outside TRACK: no HANDOVER_NOT_READY, T_h kept
    handover_at(t_of(cycle + 40) + (64'(MIN_LEAD + 900) << 16), 0, 0, 0, when, 6,
                "HANDOVER to serving chain 0 outside TRACK");
    applied++;
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, applied, "HANDOVER entries counted");
    channel_on = 0;
    write("CTRL", 32'h0, 1);
    tick(10);
    collect("end", seen);
    no_chain_event(seen, EV_MODE_CHANGE, 0, "chain 0 stays disabled");
  endtask

  // A CHAIN'S DATAPATH RESET AND THE SHARED TABLE
  task automatic case_reset_clear();
    bit [63:0] t0;
    int beam[2], satellite[2], handover[2], again[2];
    bit [ 7:0] armed;
    bit [31:0] value;
    longint set_done, clear_done;
    event_t seen[$];
    need_two_chains();
    all_background();
    write64("SW_TX_EPOCH", 64'h0);
    write("WIENER_ADDR", 32'd5, 0);
    write("WIENER_ADDR", 32'd9, 1);

    // the HANDOVER to chain 1 applies first; each chain has a beam and a satellite entry
    t0 = t_of(cycle) + (64'(MIN_LEAD + 30000) << 16);
    arm_accepted(t0, switch_cfg(0, 1, 1), "HANDOVER to chain 1", handover[1]);
    arm_accepted(t0, switch_cfg(0, 0), "beam entry of chain 0", beam[0]);
    arm_accepted(t0 + (64'(2 * FRAME) << 16), switch_cfg(1, 0), "satellite entry of chain 0",
                 satellite[0]);
    arm_accepted(t0 + (64'(FRAME) << 16), switch_cfg(0, 1), "beam entry of chain 1", beam[1]);
    arm_accepted(t0 + (64'(3 * FRAME) << 16), switch_cfg(1, 1), "satellite entry of chain 1",
                 satellite[1]);
    arm_accepted(t0 + (64'(4 * FRAME) << 16), switch_cfg(0, 0, 1), "HANDOVER to chain 0",
                 handover[0]);
    read("SW_STATUS", value);
    armed = armed_of(value);

    // chain 1's datapath reset clears its own beam and satellite entries only
    write("CTRL", CTRL_DP_RESET, 1);
    set_done = last_done;
    armed &= ~(8'(1 << beam[1]) | 8'(1 << satellite[1]));

    // commands naming chain 1 are refused, whatever they ask; chain 0's are judged
    write("SW_CFG", switch_cfg(0, 1));
    write64("SW_TIME", t0 + (64'(8 * FRAME) << 16));
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 1);
    write_offset(addr("SW_CMD"), SW_CANCEL | (32'(beam[0]) << 4), 4'hF, 1);
    write_offset(addr("SW_CMD"), SW_CLEAR_ALL, 4'hF, 1);
    write("SW_CFG", switch_cfg(0, 1, 1));
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 1);
    expect_value("SW_STATUS", SW_ARMED_MASK, armed_bits(armed),
                 "chain 1's entries cleared, its commands refused");
    arm_accepted(t0 + (64'(8 * FRAME) << 16), switch_cfg(0, 0), "chain 0 entry in chain 1's reset",
                 again[0]);
    armed |= 8'(1 << again[0]);
    write_offset(addr("DEROT_CMD", 1), 32'h1, 4'hF, 1);
    write_offset(addr("DEROT_CMD", 0), 32'h1, 4'hF, 0);
    write_offset(addr("WIENER_DATA", 1), 32'h1234, 4'hF, 0);
    expect_value("WIENER_ADDR", 32'h3FF, 32'd10, "WIENER_DATA in chain 1's datapath reset", 1);
    expect_value("WIENER_ADDR", 32'h3FF, 32'd5, "WIENER_DATA of the other window", 0);
    expect_bit("STATUS", STATUS_DP_RESET_ACTIVE, 1, "chain 1 in its datapath reset", 1);
    expect_bit("STATUS", STATUS_DP_RESET_ACTIVE, 0, "chain 0 runs", 0);
    expect_value("SW_REJECTED_COUNT", 32'hFFFFFFFF, 0, "refused commands count nothing");

    // the first command after the reset names chain 1 and completes normally
    write("SW_CFG", switch_cfg(0, 1));
    write("CTRL", 32'h0, 1);
    clear_done = last_done;
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 0);
    if (last_done != clear_done + 2) fail("SW_CMD not written in the first cycle after the reset");
    tick(6);
    read("SW_STATUS", value);
    again[1] = last_index(value);
    armed |= 8'(1 << again[1]);
    if (armed_of(value) != armed || value[SW_LAST_REJECTED])
      fail($sformatf("SW_STATUS 0x%08x after the ARM in the first cycle out of the reset", value));
    collect("chain 1's datapath reset", seen);
    chain_event(seen, EV_SEG_DISCARDED, 0, 32'h1 << satellite[1], set_done + 1,
                set_done + 1 + EVENT_SLACK, "chain 1's datapath reset");
    foreach (seen[n])
      if (seen[n].code == EV_SW_CANCELLED && seen[n].data != ((32'h1 << beam[1]) | (32'h1 << satellite[1])))
        fail($sformatf("SW_CANCELLED 0x%08x for chain 1's cleared entries", seen[n].data));
    no_event(seen, EV_SW_REJECTED, "chain 1's datapath reset");

    // chain 0's datapath reset: its entries go, both HANDOVER entries and chain 1's stay
    datapath_reset(40, set_done, clear_done, 0);
    armed &= ~(8'(1 << beam[0]) | 8'(1 << satellite[0]) | 8'(1 << again[0]));
    tick(6);
    expect_value("SW_STATUS", SW_ARMED_MASK, armed_bits(armed),
                 "HANDOVER entries and chain 1's entry kept through chain 0's reset");
    collect("chain 0's datapath reset", seen);
    chain_event(seen, EV_SEG_DISCARDED, 0, 32'h1 << satellite[0], set_done + 1,
                set_done + 1 + EVENT_SLACK, "chain 0's datapath reset");

    // the HANDOVER to chain 1 applies although chain 1 was reset
    wait_until(cycle_of(t0) + 20);
    collect("HANDOVER after chain 1's datapath reset", seen);
    chain_event(seen, EV_SW_APPLIED, 1, entry_word(EV_SW_APPLIED, handover[1]), cycle_of(t0),
                cycle_of(t0), "HANDOVER after chain 1's datapath reset");
    chain_event(seen, EV_HANDOVER_NOT_READY, 1, MODE_DISABLED, cycle_of(t0), cycle_of(t0
                ) + EVENT_SLACK, "HANDOVER after chain 1's datapath reset");
    expect_value("SEL_STATUS", 32'h1, 32'h1, "HANDOVER after chain 1's datapath reset");
    armed &= ~8'(1 << handover[1]);
    expect_value("SW_STATUS", SW_ARMED_MASK, armed_bits(armed), "HANDOVER entry freed");
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 1, "one HANDOVER applied");
    write("SW_CFG", switch_cfg(0, 0));
    write("SW_CMD", SW_CLEAR_ALL);
    tick(6);
    collect("clear-all", seen);
  endtask

  // COLLISIONS OF THE RECEIVE CHAINS
  // A HANDOVER meeting a switch, a datapath reset or a disable on its sample
  task automatic handover_meets(int chain, int other_kind, int other_chain, int mode_at,
                                string what);
    bit [63:0] when;
    longint at;
    int index, switch_index;
    event_t seen[$];
    when = t_of(cycle + 40) + (64'(MIN_LEAD + 600) << 16);
    at   = cycle_of(when);
    arm_accepted(when, switch_cfg(0, chain, 1), what, index);
    if (other_kind == 0) arm_accepted(when, switch_cfg(1, other_chain), what, switch_index);
    else if (other_kind == 1)
      write_at(at - 1, "CTRL", ctrl_value[other_chain] | CTRL_DP_RESET, other_chain);
    else write_at(at - 1, "CTRL", 32'h0, other_chain);
    wait_until(at + 20);
    collect(what, seen);
    chain_event(seen, EV_SW_APPLIED, chain, entry_word(EV_SW_APPLIED, index), at, at, what);
    if (mode_at == MODE_TRACK) no_event(seen, EV_HANDOVER_NOT_READY, what);
    else chain_event(seen, EV_HANDOVER_NOT_READY, chain, 32'(mode_at), at, at + EVENT_SLACK, what);
    if (other_kind == 0)
      chain_event(seen, EV_SW_APPLIED, other_chain, entry_word(EV_SW_APPLIED, switch_index), at, at,
                  what);
    expect_value("SEL_STATUS", 32'h1, chain, what);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, what);
    if (other_kind == 1) begin
      expect_value("STATUS", 32'h207, 32'h200 | MODE_DISABLED, what, other_chain);
      write("CTRL", ctrl_value[other_chain] & ~CTRL_DP_RESET, other_chain);
    end
    tick(10);
    collect(what, seen);
  endtask

  task automatic case_collide2();
    bit [63:0] when;
    longint done, at;
    int index, keep;
    bit [31:0] value;
    event_t seen[$];
    need_two_chains();
    all_background();
    write64("SW_TX_EPOCH", 64'h0);
    stage_segment(64'h0, 64'h1 << 40, 0, 0);
    stage_segment(64'h0, 64'h2 << 40, 0, 1);

    // HANDOVER and a satellite switch of the other chain on one sample: both apply
    handover_meets(1, 0, 0, MODE_DISABLED,
                   "HANDOVER to chain 1 with a satellite switch of chain 0");
    expect_value("EPH_STATUS", 32'h1, 32'h1, "satellite switch of chain 0 applied", 0);
    handover_meets(0, 0, 1, MODE_DISABLED,
                   "HANDOVER to chain 0 with a satellite switch of chain 1");
    expect_value("EPH_STATUS", 32'h1, 32'h1, "satellite switch of chain 1 applied", 1);

    // HANDOVER and a datapath reset or a disable of either chain in its cycle; the chain in
    // ACQUIRE that meets its reset or disable is still in ACQUIRE in that cycle
    write("CTRL", CTRL_ENABLE, 0);
    write("CTRL", CTRL_ENABLE, 1);
    tick(10);
    handover_meets(1, 1, 1, MODE_ACQUIRE, "HANDOVER to chain 1 with chain 1's datapath reset");
    handover_meets(0, 2, 0, MODE_ACQUIRE, "HANDOVER to chain 0 with chain 0's disable");
    write("CTRL", 32'h0, 1);
    tick(10);
    handover_meets(1, 1, 0, MODE_DISABLED, "HANDOVER to chain 1 with chain 0's datapath reset");
    write("CTRL", CTRL_ENABLE, 0);
    write("CTRL", CTRL_ENABLE, 1);
    tick(10);
    handover_meets(0, 2, 1, MODE_ACQUIRE, "HANDOVER to chain 0 with chain 1's disable");
    write("CTRL", 32'h0, 0);
    tick(10);
    collect("chains disabled", seen);
    if (count_chain(seen, EV_MODE_CHANGE, 0) != 1) fail("chain 0 disabled without one MODE_CHANGE");

    // entries of chain 1 armed just before its datapath reset takes effect
    for (int kind = 0; kind < 3; kind++) begin
      string what = $sformatf(
          "%s entry of chain 1 armed two cycles before its datapath reset",
          (kind == 0) ? "beam" : (kind == 1) ? "satellite" : "HANDOVER"
      );
      when = t_of(cycle) + (64'(4 * FRAME) << 16);
      arm_accepted(when + (64'(FRAME) << 16), switch_cfg(0, 0), "chain 0 entry beside it", keep);
      write64("SW_TIME", when);
      write("SW_CFG", switch_cfg(kind == 1, 1, kind == 2));
      write("SW_CMD", SW_ARM);
      done = last_done;
      write("CTRL", CTRL_DP_RESET, 1);
      if (last_done != done + 2)
        fail($sformatf("%s: reset written %0d cycles after the ARM", what, last_done - done));
      tick(6);
      read("SW_STATUS", value);
      index = last_index(value);
      if (value[SW_LAST_REJECTED]) fail($sformatf("%s: rejected (SW_STATUS 0x%08x)", what, value));
      if (armed_of(value) != ((kind == 2) ? (8'(1 << keep) | 8'(1 << index)) : 8'(1 << keep)))
        fail($sformatf("%s: ARMED %b, entry %0d", what, armed_of(value), index));
      write("CTRL", 32'h0, 1);
      write("SW_CFG", switch_cfg(0, 0));
      write("SW_CMD", SW_CLEAR_ALL);
      tick(6);
      collect(what, seen);
      if (kind == 1)
        chain_event(seen, EV_SEG_DISCARDED, 0, 32'h1 << index, done + 3, done + 3 + EVENT_SLACK,
                    what);
      else
        foreach (seen[n])
        if (seen[n].code == EV_SEG_DISCARDED && cycle_of(seen[n].stamp) <= done + 3 + EVENT_SLACK)
          fail($sformatf("%s: SEG_DISCARDED in the reset", what));
      no_event(seen, EV_SW_REJECTED, what);
      no_event(seen, EV_SW_APPLIED, what);
    end
  endtask

  // EVENTS OF ONE CYCLE FROM BOTH CHAINS
  // Two segment starts, a beam switch of chain 0 and a HANDOVER to chain 1 on one sample:
  // SEG_ACTIVATED of chains 0 and 1 and SW_APPLIED of chains 0 and 1 in that cycle. The
  // HANDOVER_NOT_READY that follows has no cycle of its own in the specification, so it is
  // taken from the event model's window after the sample.
  task automatic one_cycle_burst(longint fire_latency, int room, string what);
    localparam int BURST = 4;
    bit [63:0] when;
    longint at;
    int beam, handover;
    int codes[BURST] = '{EV_SEG_ACTIVATED, EV_SEG_ACTIVATED, EV_SW_APPLIED, EV_SW_APPLIED};
    int chains[BURST] = '{0, 1, 0, 1};
    bit [31:0] data[BURST];
    bit [31:0] value, drops_before;
    int dropped;
    event_t seen[$];
    event_t burst[$];

    when = t_of(cycle + 40) + (64'(MIN_LEAD + 3000) << 16);
    at   = cycle_of(when);
    for (int chain = 0; chain < 2; chain++) begin
      stage_segment(t_of(at - fire_latency), 0, 0, chain);
      write("EPH_CMD", EPH_ARM, chain);
    end
    arm_accepted(when, switch_cfg(0, 0), what, beam);
    arm_accepted(when, switch_cfg(0, 1, 1), what, handover);
    data = '{0, 0, entry_word(EV_SW_APPLIED, beam), entry_word(EV_SW_APPLIED, handover)};

    // fill the FIFO up to the room wanted with late ephemeris ARMs of chain 0
    stage_segment(64'h0, 0, 0, 0);
    read("EVQ_STATUS", value);
    for (int n = int'(value[5:0]); n < EVQ_DEPTH - room; n++) write("EPH_CMD", EPH_ARM, 0);
    read("EVQ_DROP_COUNT", drops_before);
    wait_until(at + 20);
    collect(what, seen);
    foreach (seen[n]) if (cycle_of(seen[n].stamp) == at) burst.push_back(seen[n]);
    if (burst.size() != ((room < BURST) ? room : BURST))
      fail($sformatf(
           "%s: %0d events in the cycle of the burst with room for %0d", what, burst.size(), room));
    foreach (burst[n])
      if (n < BURST && (burst[n].code != codes[n] || burst[n].chain != chains[n] ||
                        burst[n].data != data[n]))
        fail($sformatf(
             "%s: entry %0d of the cycle is 0x%02x of chain %0d data 0x%08x, expected 0x%02x of chain %0d data 0x%08x",
             what,
             n,
             burst[n].code,
             burst[n].chain,
             burst[n].data,
             codes[n],
             chains[n],
             data[n]
             ));

    // the FIFO is full after a burst larger than its room, so HANDOVER_NOT_READY is dropped too
    if (room >= BURST)
      chain_event(seen, EV_HANDOVER_NOT_READY, 1, MODE_DISABLED, at, at + EVENT_SLACK, what);
    else no_event(seen, EV_HANDOVER_NOT_READY, what);
    dropped = (room < BURST) ? BURST - room + 1 : 0;
    expect_value("EVQ_DROP_COUNT", 32'hFFFFFFFF, drops_before + dropped, what);
    expect_bit("ERR_STATUS", ERR_EVQ_OVERFLOW, room < BURST, what);
    write("ERR_STATUS", 32'h1 << ERR_EVQ_OVERFLOW);

    // dropped events leave their causes: the HANDOVER applied, its bits set
    expect_value("SEL_STATUS", 32'h1, 32'h1, what);
    expect_bit("EVT_STATUS", EVT_HANDOVER_NOT_READY, 1, what, 1);
    expect_bit("EVT_STATUS", EVT_SW_APPLIED, 1, what, 1);
    expect_bit("EVT_STATUS", EVT_SW_APPLIED, 1, what, 0);
    expect_bit("EVT_STATUS", EVT_SEG_ACTIVATED, 1, what, 0);
    expect_bit("EVT_STATUS", EVT_SEG_ACTIVATED, 1, what, 1);
    for (int chain = 0; chain < 2; chain++) clear_sticky(chain);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, what);
  endtask

  task automatic case_order2();
    longint start_cycle, fire_latency;
    bit [63:0] when;
    longint at;
    int index[2];
    event_t seen[$];
    event_t found;
    int chains[$];
    bit [31:0] data[$];
    need_two_chains();
    all_background();
    write64("SW_TX_EPOCH", 64'h0);

    // the cycle in which a segment becomes active, from its T
    start_cycle = cycle + MIN_LEAD + 300;
    stage_segment(t_of(start_cycle), 0, 0, 1);
    write("EPH_CMD", EPH_ARM, 1);
    wait_until(start_cycle + 40);
    collect("segment alone", seen);
    if (!one_event(seen, EV_SEG_ACTIVATED, "segment alone", found)) $fatal(1, "no SEG_ACTIVATED");
    if (found.chain != 1) fail($sformatf("SEG_ACTIVATED of window 1 names chain %0d", found.chain));
    fire_latency = cycle_of(found.stamp) - start_cycle;

    // four events in one cycle, then the same with room for three
    one_cycle_burst(fire_latency, EVQ_DEPTH, "four events of one cycle");
    write("SW_CFG", switch_cfg(0, 0, 1));
    write64("SW_TIME", t_of(cycle + 40) + (64'(MIN_LEAD + 500) << 16));
    write("SW_CMD", SW_ARM);
    wait_until(cycle + MIN_LEAD + 600);
    collect("HANDOVER back to chain 0", seen);
    one_cycle_burst(fire_latency, 3, "four events of one cycle with room for three");
    model_drops = 0;

    // MODE_CHANGE of both chains in one cycle, two cycles after both switches
    for (int chain = 0; chain < 2; chain++) enable_bypass(chain);
    when = t_of(cycle + 40) + (64'(MIN_LEAD + 800) << 16);
    at   = cycle_of(when);
    for (int chain = 0; chain < 2; chain++)
      arm_accepted(when, switch_cfg(0, chain), "beam switch of both chains", index[chain]);
    wait_until(at + 20);
    collect("beam switches of both chains", seen);
    chains = '{0, 1};
    data   = '{MODE_ACQUIRE, MODE_ACQUIRE};
    events_in_cycle(seen, at + 2, EV_MODE_CHANGE, chains, data, "beam switches of both chains");
    data = '{entry_word(EV_SW_APPLIED, index[0]), entry_word(EV_SW_APPLIED, index[1])};
    events_in_cycle(seen, at, EV_SW_APPLIED, chains, data, "beam switches of both chains");
    for (int chain = 0; chain < 2; chain++) write("CTRL", 32'h0, chain);
    tick(10);
    collect("chains disabled", seen);
  endtask

  // INTERRUPTS FROM CHAIN 1'S WINDOW
  task automatic case_irq2();
    bit [63:0] when;
    longint at, done;
    int index;
    event_t seen[$];
    need_two_chains();
    case_irq_window(1);
    all_background();
    irq_watch = 1;
    write64("SW_TX_EPOCH", 64'h0);

    // SW_APPLIED and HANDOVER_NOT_READY of chain 1 set window 1's bits two cycles after their
    // events, and o_irq follows one cycle later
    for (int handover = 0; handover < 2; handover++) begin
      string what = handover ? "HANDOVER to chain 1" : "beam switch of chain 1";
      int position = handover ? EVT_HANDOVER_NOT_READY : EVT_SW_APPLIED;
      int code = handover ? EV_HANDOVER_NOT_READY : EV_SW_APPLIED;
      longint raised = -1;
      for (int c = 0; c < 2; c++) clear_sticky(c);
      write("EVT_ENABLE", 32'h1 << position, 1);
      write("EVT_ENABLE", 32'h1 << position, 0);
      when = t_of(cycle + 40) + (64'(MIN_LEAD + 400) << 16);
      at   = cycle_of(when);
      arm_accepted(when, switch_cfg(0, 1, handover), what, index);
      wait_until(at + 2 * EVENT_SLACK);
      collect(what, seen);
      chain_event(seen, EV_SW_APPLIED, 1, entry_word(EV_SW_APPLIED, index), at, at, what);
      foreach (seen[n])
      if (seen[n].code == code && seen[n].chain == 1) raised = cycle_of(seen[n].stamp);
      if (raised < at || raised > at + EVENT_SLACK) begin
        fail($sformatf(
             "%s: event 0x%02x of chain 1 raised in cycle %0d, applied in %0d",
             what,
             code,
             raised,
             at
             ));
        raised = at;
      end
      for (longint c = at - 2; c <= raised + 6; c++)
      if (irq_log.exists(c) && irq_log[c] != (c >= raised + 3))
        fail($sformatf("%s: o_irq %b in cycle %0d, bit due in %0d", what, irq_log[c], c, raised + 2
             ));
      expect_bit("EVT_STATUS", position, 1, what, 1);
      expect_bit("EVT_STATUS", EVT_SW_APPLIED, 1, what, 1);
      expect_value("EVT_STATUS", 32'hFFF & ~(32'h3 << EVT_EVQ_NOT_EMPTY), 32'h0, $sformatf(
                   "%s seen from window 0", what), 0);

      // o_irq is the OR of the windows: window 1's bit cleared ends it
      done = cycle + 4;
      write_at(done, "EVT_STATUS", 32'h1 << position, 1);
      tick(6);
      for (longint c = done; c <= done + 5; c++)
      if (irq_log.exists(c) && irq_log[c] != (c < done + 2))
        fail($sformatf("%s: o_irq %b in cycle %0d after the W1C in %0d", what, irq_log[c], c, done
             ));
      write("EVT_ENABLE", 32'h0, 1);
      write("EVT_ENABLE", 32'h0, 0);
    end

    // the common level bits read zero in window 1 and enabled there raise nothing
    for (int c = 0; c < 2; c++) clear_sticky(c);
    stage_segment(64'h0, 0, 0, 0);
    write("EPH_CMD", EPH_ARM, 0);
    done = last_done;
    write("EVT_ENABLE", (32'h1 << EVT_EVQ_NOT_EMPTY) | (32'h1 << EVT_EVQ_LEVEL), 1);
    write("EVQ_LEVEL", 32'd1);
    tick(10);
    expect_bit("EVT_STATUS", EVT_EVQ_NOT_EMPTY, 1, "one entry queued", 0);
    expect_value("EVT_STATUS", 32'hFFF, 32'h0, "common bits in window 1", 1);
    expect_value("ERR_STATUS", 32'hFFFF, 32'h0, "common bits in window 1", 1);
    expect_irq_low(done, "common bits enabled in window 1");

    // both windows enabled: o_irq stays until the last enabled bit of either is cleared
    write("EVT_ENABLE", 32'h1 << EVT_EVQ_NOT_EMPTY, 0);
    write("ERR_ENABLE", 32'h1 << ERR_SEG_REJECTED, 1);
    write("EPH_CMD", EPH_ARM, 1);
    tick(10);
    if (irq !== 1'b1) fail("o_irq low with enabled bits in both windows");
    write("ERR_STATUS", 32'h1 << ERR_SEG_REJECTED, 1);
    tick(4);
    if (irq !== 1'b1) fail("o_irq low with window 0's level bit enabled");
    collect("levels", seen);
    tick(4);
    if (irq !== 1'b0) fail("o_irq high after the FIFO was emptied");
    write("EVQ_LEVEL", 32'd0);
    for (int c = 0; c < 2; c++) begin
      write("EVT_ENABLE", 32'h0, c);
      write("ERR_ENABLE", 32'h0, c);
      clear_sticky(c);
    end
    irq_watch = 0;
  endtask

  // EACH RESET ALONE IN MID-TRAFFIC
  // Both chains acquire on noise; the APB port and the event FIFO stay busy
  task automatic chain_reset_alone(int chain, string what);
    int other = 1 - chain;
    bit [31:0] drops_before, other_drops, other_fails, fails, value;
    bit [31:0] head_before, head_after, stamp_before, stamp_after;
    int entry_chain, entry_other, entry_handover, entry_after;
    longint set_done, clear_done, dropped;
    bit [7:0] armed;
    event_t seen[$];

    // entries of both chains and a HANDOVER, far ahead, and an event queued
    arm_accepted(t_of(cycle) + (64'(30 * FRAME) << 16), switch_cfg(1, chain), what, entry_chain);
    arm_accepted(t_of(cycle) + (64'(30 * FRAME) << 16), switch_cfg(0, other), what, entry_other);
    arm_accepted(t_of(cycle) + (64'(32 * FRAME) << 16), switch_cfg(0, chain, 1), what,
                 entry_handover);
    armed = 8'(1 << entry_chain) | 8'(1 << entry_other) | 8'(1 << entry_handover);
    read("ACQ_FAIL_COUNT", fails, chain);
    read("ACQ_FAIL_COUNT", other_fails, other);
    if (fails == 0) fail($sformatf("%s: no acquisition failure of chain %0d yet", what, chain));
    read("IN_DROP_COUNT", drops_before, chain);
    read("IN_DROP_COUNT", other_drops, other);
    stage_segment(64'h0, 0, 0, other);
    write("EPH_CMD", EPH_ARM, other);
    tick(6);
    read("EVQ_CODE", head_before);
    read("EVQ_T_LO", stamp_before);
    if (!head_before[31]) fail($sformatf("%s: no event queued before the reset", what));
    write64("SW_TIME", t_of(cycle) + (64'(34 * FRAME) << 16));
    write("SW_CFG", switch_cfg(0, chain));

    // in the reset: the chain's entry and acquisition counts cleared, the other chain untouched
    write("CTRL", ctrl_value[chain] | CTRL_DP_RESET, chain);
    set_done = last_done;
    expect_value("STATUS", 32'h207, 32'h200 | MODE_DISABLED, what, chain);
    expect_value("STATUS", 32'h207, MODE_ACQUIRE, "the other chain acquires on", other);
    expect_value("ACQ_FAIL_COUNT", 32'hFFFFFFFF, 0, "counts cleared by the datapath reset", chain);
    read("ACQ_FAIL_COUNT", value, other);
    if (value < other_fails)
      fail($sformatf(
           "%s: ACQ_FAIL_COUNT of chain %0d went from %0d to %0d", what, other, other_fails, value
           ));
    armed &= ~8'(1 << entry_chain);
    expect_value("SW_STATUS", SW_ARMED_MASK, armed_bits(armed), "the chain's entry cleared");
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 1);
    wait_until(set_done + 3000);
    write("CTRL", ctrl_value[chain] & ~CTRL_DP_RESET, chain);
    clear_done = last_done;

    // the first access after the reset: an ARM naming the chain, taken into the freed entry
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 0);
    if (last_done != clear_done + 2)
      fail($sformatf("%s: no write in the first cycle after it", what));
    read("IN_DROP_COUNT", value, chain);
    dropped = longint'(value - drops_before);
    if (dropped < clear_done - set_done - 4 || dropped > clear_done - set_done + 4)
      fail($sformatf(
           "%s: %0d input samples dropped in a reset written %0d cycles apart",
           what,
           dropped,
           clear_done - set_done
           ));
    expect_value("IN_DROP_COUNT", 32'hFFFFFFFF, other_drops, "the other chain drops nothing",
                 other);
    read("EVQ_CODE", head_after);
    read("EVQ_T_LO", stamp_after);
    if (head_after != head_before || stamp_after != stamp_before)
      fail($sformatf("%s: FIFO head changed from 0x%08x to 0x%08x", what, head_before, head_after));
    read("SW_STATUS", value);
    entry_after = last_index(value);
    if (entry_after != entry_chain || armed_of(
            value
        ) != (armed | 8'(1 << entry_after)) || value[SW_LAST_REJECTED])
      fail($sformatf("%s: SW_STATUS 0x%08x after the ARM out of the reset", what, value));
    write("SW_CFG", switch_cfg(0, 0));
    write("SW_CMD", SW_CLEAR_ALL);
    tick(10);
    expect_value("STATUS", 32'h207, MODE_ACQUIRE, "restart as after an enable", chain);
    collect(what, seen);
    chain_event(seen, EV_MODE_CHANGE, chain, MODE_ACQUIRE, clear_done + 2,
                clear_done + 2 + EVENT_SLACK, what);
    no_chain_event(seen, EV_MODE_CHANGE, other, what);
    chain_event(seen, EV_SEG_DISCARDED, 0, 32'h1 << entry_chain, set_done + 1,
                set_done + 1 + EVENT_SLACK, what);
  endtask

  task automatic case_resets2();
    bit [31:0] value, fails;
    bit [63:0] when, tx_epoch = t_of(origin + 2 * SEGMENT_LEAD);
    longint done;
    int index;
    event_t seen[$];
    need_two_chains();
    all_background();
    noise_sigma = 0.25 * FULL_SCALE / $sqrt(2.0);
    write64("SW_TX_EPOCH", 64'h0);
    for (int chain = 0; chain < 2; chain++) begin
      source_kind[chain] = 1;
      write64("TX_EPOCH", tx_epoch, chain);
      stage_segment(t_of(origin + SEGMENT_LEAD), 0, 0, chain);
      write("EPH_CMD", EPH_ARM, chain);
    end
    wait_until(origin + SEGMENT_LEAD + 20);
    for (int chain = 0; chain < 2; chain++) write("CTRL", CTRL_ENABLE, chain);
    wait_until(cycle_of(tx_epoch) + FRAME + 1000);
    collect("acquisition on noise", seen);

    chain_reset_alone(1, "chain 1's datapath reset alone");
    chain_reset_alone(0, "chain 0's datapath reset alone");

    // the block reset with a HANDOVER applied, entries queued and o_irq high
    when = t_of(cycle + 40) + (64'(MIN_LEAD + 400) << 16);
    arm_accepted(when, switch_cfg(0, 1, 1), "HANDOVER before the block reset", index);
    wait_until(cycle_of(when) + 20);
    expect_value("SEL_STATUS", 32'h1, 32'h1, "HANDOVER before the block reset");
    write("ERR_ENABLE", 32'h1 << ERR_SEG_REJECTED, 1);
    stage_segment(64'h0, 0, 0, 1);
    write("EPH_CMD", EPH_ARM, 1);
    tick(10);
    if (irq !== 1'b1) fail("o_irq low before the block reset");

    // a transfer whose setup phase lies inside the reset never completes
    noise_until = cycle + 8;
    rst_n <= 0;
    tick(2);
    bus_busy = 1;
    psel   <= 1;
    paddr  <= 16'(addr("SEL_STATUS"));
    pwrite <= 0;
    pprot  <= 3'(rng.below(8));
    tick(1);
    penable <= 1;
    repeat (3) begin
      tick(1);
      if (pready !== 1'b0) fail("PREADY high for a transfer inside the block reset");
    end
    bus_idle();
    bus_busy = 0;
    tick(2);
    block_reset(0);
    read("SEL_STATUS", value);
    if (last_done != origin + 2) fail("no setup phase in the first cycle after the block reset");
    if (value != 0) fail($sformatf("SEL_STATUS 0x%08x after the block reset", value));
    if (irq !== 1'b0) fail("o_irq high after the block reset");
    foreach (source_kind[c]) source_kind[c] = 0;
    noise_until = -1;
    check_reset_values("after the block reset in mid-traffic");

    // T restarts at the release
    stage_segment(64'h0, 0, 0, 1);
    write("EPH_CMD", EPH_ARM, 1);
    done = last_done;
    tick(10);
    collect("after the block reset", seen);
    chain_event(seen, EV_SEG_REJECTED, 1, 0, done + 1, done + 1 + EVENT_SLACK,
                "late ARM after the block reset");
  endtask

  // RANDOM ACCESSES OVER EVERY WINDOW
  // A model of every register of every window, with the chains disabled, so
  // that only the host moves the registers. Live values are read but not
  // compared: the time base and the resampler's prediction.
  function automatic bit is_live(string name);
    return name == "TB_T_LO" || name == "TB_T_HI" || name == "RS_PREAMBLE_T_LO" ||
        name == "RS_PREAMBLE_T_HI";
  endfunction

  // A disabled chain's frame table follows its shadow
  function automatic bit [31:0] modelled(int n, int chain, ref bit [31:0] model[$]);
    string name = registers[n].name;
    if (name.len() == 15 && name.substr(0, 8) == "FRAME_TAB")
      return model[register_index[{"FRAME_CFG", name.substr(
          14, 14
      )}]*CHAINS+chain] & registers[n].mask;
    return model[n*CHAINS+chain];
  endfunction

  task automatic case_windows_random(int accesses);
    bit [31:0] model[$];
    bit [31:0] value, expected_value;
    int writes = 0, reads = 0, refused = 0;
    foreach (registers[n])
      for (int chain = 0; chain < CHAINS; chain++) model.push_back(value_after_reset(n, chain));

    repeat (accesses) begin
      int n = int'(rng.below(registers.size()));
      int chain = registers[n].per_chain ? int'(rng.below(CHAINS)) : 0;
      string name = registers[n].name;
      int unsigned offset = addr(name, chain);
      bit write_access = rng.below(2) == 1;
      if (write_access && registers[n].access == ACCESS_RW && name != "CTRL") begin
        bit [31:0] data = rng.next();
        bit [ 3:0] strobe = 4'(rng.below(16));
        bit [31:0] lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
        write_offset(offset, data, strobe, 0);
        model[n*CHAINS+chain] = ((model[n*CHAINS+chain] & ~lanes) | (data & lanes)) &
            registers[n].mask;
        writes++;
      end else if (write_access && name == "WIENER_DATA") begin
        int address = register_index["WIENER_ADDR"] * CHAINS + chain;
        write_offset(offset, rng.next(), 4'hF, 0);
        model[address] = (model[address] + 1) & registers[register_index["WIENER_ADDR"]].mask;
        writes++;
      end else if (write_access && registers[n].access == ACCESS_RO) begin
        write_offset(offset, rng.next(), 4'hF, 1);
        refused++;
      end else begin
        read_offset(offset, value, 0);
        expected_value = modelled(n, chain, model);
        if (!is_live(name) && value != expected_value)
          fail($sformatf(
               "random access: %s of window %0d reads 0x%08x, model 0x%08x",
               name,
               chain,
               value,
               expected_value
               ));
        reads++;
      end
    end

    // every register of every window once more, for a write that landed elsewhere
    foreach (registers[n])
      for (int chain = 0; chain < (registers[n].per_chain ? CHAINS : 1); chain++) begin
        if (is_live(registers[n].name)) continue;
        read_offset(addr(registers[n].name, chain), value, 0);
        expected_value = modelled(n, chain, model);
        if (value != expected_value)
          fail($sformatf(
               "after the random accesses: %s of window %0d reads 0x%08x, model 0x%08x",
               registers[n].name,
               chain,
               value,
               expected_value
               ));
      end
    $display("%0d random writes, %0d reads and %0d refused writes over %0d windows", writes, reads,
             refused, CHAINS);
  endtask
