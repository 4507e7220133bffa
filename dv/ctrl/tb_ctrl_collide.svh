  // COLLISIONS AT THE PORTS
  localparam bit [31:0] SW_NEW_EPOCH = 32'h2;
  localparam bit [31:0] SW_NEW_ROOT = 32'h4;
  localparam bit [31:0] FRAME_CFG0_MASK = 32'h07FF_0013;
  localparam int EV_LAST_CODE = 'h14;

  // Every code goes to background_seen, and each case judges what it popped
  function automatic void all_background();
    for (int code = 1; code <= EV_LAST_CODE; code++) background[code] = 1;
  endfunction

  task automatic collect(string where, output event_t seen[$]);
    background_seen.delete();
    drain(where, 0);
    seen = background_seen;
    background_seen.delete();
  endtask

  function automatic int count_code(event_t seen[$], int code);
    int total = 0;
    foreach (seen[n]) if (seen[n].code == code) total++;
    return total;
  endfunction

  function automatic bit one_event(event_t seen[$], int code, string what, output event_t found);
    int total = 0;
    foreach (seen[n])
    if (seen[n].code == code) begin
      found = seen[n];
      total++;
    end
    if (total != 1) begin
      fail($sformatf("%s: %0d events 0x%02x, expected one", what, total, code));
      return 0;
    end
    return 1;
  endfunction

  function automatic void no_event(event_t seen[$], int code, string what);
    int total = count_code(seen, code);
    if (total != 0) fail($sformatf("%s: %0d events 0x%02x, expected none", what, total, code));
  endfunction

  function automatic void event_in(event_t seen[$], int code, bit [31:0] data, longint first,
                                   longint last, string what);
    event_t found;
    if (!one_event(seen, code, what, found)) return;
    if (found.data != data)
      fail($sformatf("%s: event 0x%02x data 0x%08x, expected 0x%08x", what, code, found.data, data));
    if (cycle_of(found.stamp) < first || cycle_of(found.stamp) > last)
      fail($sformatf(
           "%s: event 0x%02x raised in cycle %0d, expected %0d to %0d",
           what,
           code,
           cycle_of(
               found.stamp
           ),
           first,
           last
           ));
  endfunction

  function automatic bit [31:0] cfg_word(int root, int modulation);
    return (32'(root) << 16) | 32'(modulation);
  endfunction

  task automatic arm_raw(longint done, bit [63:0] when, bit [31:0] cfg, bit [31:0] command,
                         bit [63:0] epoch = 64'h0);
    write64("SW_TIME", when);
    write64("SW_TX_EPOCH", epoch);
    write("SW_CFG", cfg);
    write_at(done, "SW_CMD", command);
  endtask

  task automatic expect_switch_status(bit [31:0] mask, bit [31:0] value, string what);
    expect_value("SW_STATUS", mask, value, what);
  endtask

  // EPHEMERIS COMMANDS IN THE FIRE CYCLE
  // The judge latency of EPH_CMD comes from the stamp of a rejected ARM and
  // the fire cycle from the stamp of SEG_ACTIVATED, so each command below is
  // placed on the cycle in which the ephemeris sees it.
  task automatic case_eph_fire();
    int offsets[4] = '{-2, -1, 0, 1};
    longint judge_latency, fire_latency, start_cycle, fire, done;
    event_t seen[$];
    event_t found;
    all_background();

    stage_segment(64'h0, 0, 0);
    write("EPH_CMD", EPH_ARM);
    done = last_done;
    tick(10);
    collect("late ARM", seen);
    if (!one_event(seen, EV_SEG_REJECTED, "late ARM", found)) $fatal(1, "no SEG_REJECTED");
    judge_latency = cycle_of(found.stamp) - done;
    $display("an ephemeris ARM is judged %0d cycles after its write", judge_latency);

    // a segment alone, and an ARM that finds it armed well before its start
    start_cycle = cycle + MIN_LEAD + 200;
    stage_segment(t_of(start_cycle), 0, 0);
    write("EPH_CMD", EPH_ARM);
    stage_segment(t_of(start_cycle) + (64'(4 * MIN_LEAD) << 16), 0, 0);
    write("EPH_CMD", EPH_ARM);
    done = last_done;
    wait_until(start_cycle + 40);
    collect("segment alone", seen);
    event_in(seen, EV_SEG_REJECTED, 0, done + judge_latency, done + judge_latency,
             "ARM while a segment is armed");
    if (!one_event(seen, EV_SEG_ACTIVATED, "segment alone", found)) $fatal(1, "no SEG_ACTIVATED");
    fire_latency = cycle_of(found.stamp) - start_cycle;
    $display("a segment becomes active %0d cycles after the cycle whose T reaches its start",
             fire_latency);
    expect_value("EPH_STATUS", 32'h3, 32'h1, "segment alone");

    // ARM seen before, in and after the fire cycle
    foreach (offsets[k]) begin
      string what = $sformatf("ARM judged %0d cycles from the fire cycle", offsets[k]);
      start_cycle = cycle + MIN_LEAD + 300;
      fire = start_cycle + fire_latency;
      stage_segment(t_of(start_cycle), 0, 0);
      write("EPH_CMD", EPH_ARM);
      stage_segment(t_of(start_cycle) + (64'(4 * MIN_LEAD) << 16), 0, 0);
      write_at(fire - judge_latency + offsets[k], "EPH_CMD", EPH_ARM);
      wait_until(fire + 40);
      collect(what, seen);
      event_in(seen, EV_SEG_ACTIVATED, 0, fire, fire, what);
      if (offsets[k] < 0) begin
        event_in(seen, EV_SEG_REJECTED, 0, fire + offsets[k], fire + offsets[k], what);
        expect_value("EPH_STATUS", 32'h3, 32'h1, what);
      end else begin
        no_event(seen, EV_SEG_REJECTED, what);
        expect_value("EPH_STATUS", 32'h3, 32'h3, what);
      end
      if (seen.size() != ((offsets[k] < 0) ? 2 : 1))
        fail($sformatf("%s: %0d events", what, seen.size()));
      write("EPH_CMD", EPH_CANCEL);
      tick(6);
      expect_value("EPH_STATUS", 32'h3, 32'h1, "pending segment cancelled");
    end

    // CANCEL seen before, in and after the fire cycle
    foreach (offsets[k]) begin
      string what = $sformatf("CANCEL judged %0d cycles from the fire cycle", offsets[k]);
      start_cycle = cycle + MIN_LEAD + 300;
      fire = start_cycle + fire_latency;
      stage_segment(t_of(start_cycle), 0, 0);
      write("EPH_CMD", EPH_ARM);
      write_at(fire - judge_latency + offsets[k], "EPH_CMD", EPH_CANCEL);
      wait_until(fire + 40);
      collect(what, seen);
      if (offsets[k] < 0) begin
        no_event(seen, EV_SEG_ACTIVATED, what);
        if (seen.size() != 0) fail($sformatf("%s: %0d events", what, seen.size()));
      end else begin
        event_in(seen, EV_SEG_ACTIVATED, 0, fire, fire, what);
        if (seen.size() != 1) fail($sformatf("%s: %0d events", what, seen.size()));
      end
      expect_value("EPH_STATUS", 32'h3, 32'h1, what);
    end
  endtask

  // SWITCH COMMANDS AROUND AN APPLIED SAMPLE
  task automatic case_switch_apply();
    int far_index[3];
    bit [63:0] far_when[3];
    bit [31:0] far_mask = 0;
    bit [31:0] value;
    bit [63:0] when;
    longint applied_at, done;
    int index, spare;
    int root_offsets[7] = '{-2, -1, 0, 1, 2, 3, 8};
    int applied_count = 0;
    event_t seen[$];
    all_background();

    // three entries far ahead leave one free
    for (int n = 0; n < 3; n++) begin
      arm_and_learn(20 * FRAME + 2 * n * FRAME, 0, far_index[n], far_when[n], $sformatf(
                    "far entry %0d", n));
      far_mask |= 32'h1 << far_index[n];
    end
    collect("far entries", seen);
    spare = 0;
    while (far_mask[spare]) spare++;

    // A switch command acts from the cycle after its write completes: the
    // table judges an ARM two cycles after the write, as its load rules
    // state. The collision rules name that first cycle, so an ARM or CANCEL
    // "in the apply cycle" is a write that completes one cycle before it.

    // ARM of a switch that conflicts with the applying entry; from the apply
    // cycle on the entry is free
    for (int offset = -3; offset <= 0; offset++) begin
      string what = $sformatf("ARM written %0d cycles from another entry's applied sample", offset);
      bit [63:0] new_when;
      arm_and_learn(MIN_LEAD + 400, 0, index, when, "applying entry");
      applied_at = cycle_of(when);
      new_when = when + (64'(MIN_LEAD + 1000) << 16);
      arm_raw(applied_at + offset, new_when, 32'd1 << 16, SW_ARM);
      done = last_done;
      wait_until(applied_at + 40);
      collect(what, seen);
      event_in(seen, EV_SW_APPLIED, entry_word(EV_SW_APPLIED, index), applied_at, applied_at, what);
      applied_count++;
      read("SW_STATUS", value);
      if (offset < -1) begin
        event_in(seen, EV_SW_REJECTED, SW_REASON_CONFLICT | SW_REASON_FULL, done, done + EVENT_SLACK,
                 what);
        if (armed_of(value) != far_mask[7:0] || last_index(value) != index ||
            !value[SW_LAST_REJECTED] || value[SW_LAST_LATE] || !value[SW_LAST_CONFLICT])
          fail($sformatf("%s: SW_STATUS 0x%08x, expected a conflicting full-table reject", what,
                         value));
      end else begin
        no_event(seen, EV_SW_REJECTED, what);
        if (armed_of(value) != (far_mask[7:0] | (8'b1 << index)) || last_index(value) != index ||
            value[SW_LAST_REJECTED])
          fail($sformatf("%s: SW_STATUS 0x%08x, expected entry %0d taken", what, value, index));
      end
      for (int entry = 0; entry < SW_TABLE; entry++)
      if (value[(entry < 4) ? entry : entry + 8] && !far_mask[entry])
        write("SW_CMD", SW_CANCEL | (32'(entry) << 4));
      tick(6);
      collect("entries of the round cancelled", seen);
      expect_value("SW_STATUS", SW_ARMED_MASK, far_mask, "entries of the round cancelled");
    end
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, applied_count, "ARMs around an applied sample");

    // CANCEL of the applying entry before and in its apply cycle
    for (int offset = -3; offset <= -1; offset++) begin
      string what = $sformatf("CANCEL written %0d cycles from the entry's applied sample", offset);
      arm_and_learn(MIN_LEAD + 400, 0, index, when, "entry to cancel");
      applied_at = cycle_of(when);
      write_at(applied_at + offset, "SW_CMD", SW_CANCEL | (32'(index) << 4));
      done = last_done;
      wait_until(applied_at + 40);
      collect(what, seen);
      if (offset < -1) begin
        event_in(seen, EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, index), done,
                 done + EVENT_SLACK, what);
        no_event(seen, EV_SW_APPLIED, what);
      end else begin
        event_in(seen, EV_SW_APPLIED, entry_word(EV_SW_APPLIED, index), applied_at, applied_at,
                 what);
        no_event(seen, EV_SW_CANCELLED, what);
        applied_count++;
      end
      if (seen.size() != 1) fail($sformatf("%s: %0d events", what, seen.size()));
      expect_value("SW_STATUS", SW_ARMED_MASK, far_mask, what);
      expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, applied_count, what);
    end

    // NEW_ROOT applied around a FRAME_CFG0 write, chain disabled; a write in
    // the apply cycle or before it loses the root, a later one keeps it
    foreach (root_offsets[k]) begin
      int offset = root_offsets[k];
      string what = $sformatf("FRAME_CFG0 written %0d cycles from a NEW_ROOT switch", offset);
      bit [31:0] expected_cfg = (offset < 0) ? cfg_word(900, 2) : cfg_word(700, 2);
      write("FRAME_CFG0", cfg_word(5, 0));
      when = t_of(cycle + 40) + (64'(MIN_LEAD + 400) << 16);
      applied_at = cycle_of(when);
      arm_raw(cycle + 40, when, (32'd900 << 16) | SW_NEW_ROOT, SW_ARM);
      write_at(applied_at + offset, "FRAME_CFG0", cfg_word(700, 2));
      tick(10);
      if (offset >= 0 && offset < 8) begin
        read("FRAME_CFG0", value);
        $display("%s: ZC_ROOT %0d", what, value[26:16]);
      end else begin
        expect_value("FRAME_CFG0", FRAME_CFG0_MASK, expected_cfg, what);
        expect_value("FRAME_TAB0_CFG0", FRAME_CFG0_MASK, expected_cfg, what);
        expect_value("FRAME_TAB1_CFG0", FRAME_CFG0_MASK, expected_cfg, what);
      end
      collect(what, seen);
      event_in(seen, EV_SW_APPLIED, entry_word(EV_SW_APPLIED, spare), applied_at, applied_at,
               what);
      applied_count++;
    end

    // ARM together with CANCEL or CLEAR_ALL: the cancel acts first and stands
    arm_raw(cycle + 40, far_when[0] + (64'(FRAME / 2) << 16), 32'd1 << 16,
            SW_ARM | SW_CANCEL | (32'(far_index[0]) << 4));
    done = last_done;
    tick(6);
    collect("ARM with CANCEL of the entry it conflicts with", seen);
    event_in(seen, EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, far_index[0]), done,
             done + EVENT_SLACK, "ARM with CANCEL");
    no_event(seen, EV_SW_REJECTED, "ARM with CANCEL");
    index = (far_index[0] < spare) ? far_index[0] : spare;
    far_mask = (far_mask & ~(32'h1 << far_index[0])) | (32'h1 << index);
    expect_switch_status(SW_ARMED_MASK | SW_INDEX_MASK | 32'h100, far_mask | (32'(index) << 4),
                         "ARM with CANCEL");

    arm_raw(cycle + 40, t_of(cycle + 40), 32'd1 << 16, SW_ARM | SW_CANCEL | (32'(far_index[1]) << 4
            ));
    done = last_done;
    tick(6);
    collect("late ARM with CANCEL", seen);
    event_in(seen, EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, far_index[1]), done,
             done + EVENT_SLACK, "late ARM with CANCEL");
    event_in(seen, EV_SW_REJECTED, SW_REASON_LATE, done, done + EVENT_SLACK,
             "late ARM with CANCEL");
    far_mask &= ~(32'h1 << far_index[1]);
    expect_switch_status(SW_ARMED_MASK | SW_INDEX_MASK | 32'hF00, far_mask | 32'h300,
                         "late ARM with CANCEL");

    read("SW_STATUS", value);
    arm_raw(cycle + 40, far_when[2], 32'd1 << 16, SW_ARM | SW_CLEAR_ALL);
    done = last_done;
    tick(6);
    collect("ARM with CLEAR_ALL", seen);
    event_in(seen, EV_SW_CANCELLED, 32'(armed_of(value)), done, done + EVENT_SLACK,
             "ARM with CLEAR_ALL");
    no_event(seen, EV_SW_REJECTED, "ARM with CLEAR_ALL");
    expect_switch_status(SW_ARMED_MASK | SW_INDEX_MASK | 32'hF00, 32'h1, "ARM with CLEAR_ALL");
    write("SW_CMD", SW_CLEAR_ALL);
    tick(6);
    collect("clear-all", seen);

    // datapath reset set around an applied sample; the reset clears the table
    for (int offset = -3; offset <= 0; offset++) begin
      string what = $sformatf("DP_RESET written %0d cycles from an applied sample", offset);
      arm_and_learn(MIN_LEAD + 400, 0, index, when, "entry under a datapath reset");
      applied_at = cycle_of(when);
      write_at(applied_at + offset, "CTRL", CTRL_DP_RESET);
      wait_until(applied_at + 40);
      write("CTRL", 32'h0);
      tick(6);
      collect(what, seen);
      // In effect from the cycle after the write, so -1 puts it on the applied sample
      if (offset < 0) no_event(seen, EV_SW_APPLIED, what);
      else
        event_in(seen, EV_SW_APPLIED, entry_word(EV_SW_APPLIED, index), applied_at, applied_at,
                 what);
      expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, what);
    end

    // NEW_EPOCH applied while the chain is disabled: the working copy follows TX_EPOCH
    begin
      bit [63:0] epoch, predicted;
      longint remainder;
      stage_segment(t_of(cycle + MIN_LEAD + 200), 0, 0);
      write("EPH_CMD", EPH_ARM);
      epoch = t_of(cycle) + 64'(3 * FRAME) * 65536;
      write64("TX_EPOCH", epoch);
      when = t_of(cycle + 40) + (64'(MIN_LEAD + 400) << 16);
      applied_at = cycle_of(when);
      arm_raw(cycle + 40, when, (32'd1 << 16) | SW_NEW_EPOCH, SW_ARM,
              epoch + (64'(FRAME / 2) << 16));
      wait_until(applied_at + 40);
      expect_value("EPH_STATUS", 32'h1, 32'h1, "zero segment active");
      write("CTRL", CTRL_ENABLE);
      tick(3000);
      read64("RS_PREAMBLE_T", predicted);
      remainder = longint'(predicted - epoch) % (longint'(FRAME) << 16);
      if (remainder > (longint'(FRAME) << 15)) remainder -= longint'(FRAME) << 16;
      if (remainder < -(longint'(FRAME) << 15)) remainder += longint'(FRAME) << 16;
      $display("RS_PREAMBLE_T 0x%016x, %0d units from the TX_EPOCH grid", predicted, remainder);
      if (predicted == 0 || remainder >= 65536 || remainder <= -65536)
        fail($sformatf(
             "RS_PREAMBLE_T 0x%016x is not on the grid of TX_EPOCH 0x%016x after a NEW_EPOCH switch applied while disabled",
             predicted,
             epoch
             ));
      write("CTRL", 32'h0);
      tick(10);
      collect("NEW_EPOCH while disabled", seen);
      event_in(seen, EV_SW_APPLIED, entry_word(EV_SW_APPLIED, 0), applied_at, applied_at,
               "NEW_EPOCH while disabled");
    end
  endtask

  // EVENT FIFO, SPLIT REGISTERS AND EPOCH LOADS
  task automatic case_evq_collide();
    longint raise_latency, done, raised;
    bit [31:0] value, low, high, snapshot;
    bit [63:0] when, start, reference_start;
    int index;
    event_t seen[$];
    event_t found;
    all_background();

    // pop of an empty FIFO before, in and after the cycle in which an event enters
    stage_segment(64'h0, 0, 0);
    write("EPH_CMD", EPH_ARM);
    done = last_done;
    tick(10);
    collect("late ARM", seen);
    if (!one_event(seen, EV_SEG_REJECTED, "late ARM", found)) $fatal(1, "no SEG_REJECTED");
    raise_latency = cycle_of(found.stamp) - done;
    if (raise_latency < 1) $fatal(1, "SEG_REJECTED raised %0d cycles after its ARM", raise_latency);
    for (int offset = 1; offset <= 3; offset++) begin
      string what = $sformatf("pop %0d cycles after an event is raised into an empty FIFO", offset);
      done = cycle + 10;
      write_at(done, "EPH_CMD", EPH_ARM);
      raised = done + raise_latency;
      write_at(raised + offset, "EVQ_POP", 32'h1);
      tick(6);
      check_evq_status((offset <= 2) ? 1 : 0, what);
      collect(what, seen);
    end

    // two events of one cycle with room for one: the first in code order is kept
    for (int n = 0; n < EVQ_DEPTH - 1; n++) write("EPH_CMD", EPH_ARM);
    tick(10);
    check_evq_status(EVQ_DEPTH - 1, "one place left");
    read("EVQ_DROP_COUNT", value);
    write("ERR_STATUS", 32'hFFFF);
    arm_switch(4 * MIN_LEAD, 1, when);
    tick(6);
    read("SW_STATUS", snapshot);
    index = last_index(snapshot);
    write("SW_CMD", SW_CANCEL | (32'(index) << 4));
    tick(10);
    check_evq_status(EVQ_DEPTH, "SEG_DISCARDED and SW_CANCELLED into one place");
    expect_value("EVQ_DROP_COUNT", 32'hFFFFFFFF, value + 1, "second event of the cycle dropped");
    expect_bit("ERR_STATUS", ERR_EVQ_OVERFLOW, 1, "second event of the cycle dropped");
    collect("one place left", seen);
    if (seen.size() != EVQ_DEPTH || count_code(seen, EV_SEG_REJECTED) != EVQ_DEPTH - 1)
      fail($sformatf("%0d entries after the fill, %0d of them SEG_REJECTED", seen.size(),
                     count_code(seen, EV_SEG_REJECTED)));
    else if (seen[EVQ_DEPTH-1].code != EV_SEG_DISCARDED ||
             seen[EVQ_DEPTH-1].data != entry_word(EV_SEG_DISCARDED, index))
      fail($sformatf("last entry 0x%02x data 0x%08x, expected SEG_DISCARDED of entry %0d",
                     seen[EVQ_DEPTH-1].code, seen[EVQ_DEPTH-1].data, index));
    no_event(seen, EV_SW_CANCELLED, "one place left");

    // TB_T read in two halves across a change of the high half
    done = cycle + 10;
    read_at(done, "TB_T_LO", low);
    if (low != t_of(done) % (64'h1 << 32))
      fail($sformatf("TB_T_LO 0x%08x in cycle %0d, expected 0x%08x", low, done, t_of(done) % (64'h1 << 32)));
    wait_until(done + 65536 + 10);
    read("TB_T_HI", high);
    if (high != t_of(done) >> 32)
      fail($sformatf("TB_T_HI 0x%08x after the high half moved, snapshot 0x%08x", high,
                     t_of(done) >> 32));
    read("TB_T_HI", value);
    if (value != high) fail($sformatf("second TB_T_HI read 0x%08x, first 0x%08x", value, high));
    done = cycle + 10;
    read_at(done, "TB_T_LO", low);
    read("TB_T_HI", high);
    if ({high, low} != t_of(done))
      fail($sformatf("TB_T 0x%08x%08x in cycle %0d, expected 0x%016x", high, low, done, t_of(done)));

    // 64-bit values written high half first
    start = t_of(cycle + MIN_LEAD + 300);
    stage_segment(start, 0, 0);
    write("EPH_CMD", EPH_ARM);
    reference_start = start;
    wait_until(cycle_of(start) + 40);
    collect("segment written low half first", seen);
    if (!one_event(seen, EV_SEG_ACTIVATED, "segment written low half first", found))
      $fatal(1, "no SEG_ACTIVATED");
    start = t_of(cycle + MIN_LEAD + 300);
    stage_segment(~start, 0, 0);
    write("EPH_START_HI", start[63:32]);
    write("EPH_START_LO", start[31:0]);
    write("EPH_CMD", EPH_ARM);
    wait_until(cycle_of(start) + 40);
    collect("segment written high half first", seen);
    event_in(seen, EV_SEG_ACTIVATED, 0, cycle_of(found.stamp) - cycle_of(reference_start) +
             cycle_of(start), cycle_of(found.stamp) - cycle_of(reference_start) + cycle_of(start),
             "segment written high half first");

    when = t_of(cycle + 40) + (64'(MIN_LEAD + 500) << 16) + 64'h8000;
    write64("SW_TIME", ~when);
    write("SW_TIME_HI", when[63:32]);
    write("SW_TIME_LO", when[31:0]);
    write64("SW_TX_EPOCH", 64'h0);
    write("SW_CFG", 32'd1 << 16);
    write("SW_CMD", SW_ARM);
    wait_until(cycle_of(when) + 40);
    collect("switch time written high half first", seen);
    event_in(seen, EV_SW_APPLIED, entry_word(EV_SW_APPLIED, 0), cycle_of(when) + 1,
             cycle_of(when) + 1, "switch time written high half first");

    // LOAD_EPOCH twice, then TB_EPOCH written after the command
    begin
      longint reference_edge, load_edge, lo_done;
      bit [63:0] epoch[3];
      pps_pulse(reference_edge);
      tick(1000);
      epoch[1] = t_of(cycle) + 64'(40 * FRAME) * 65536;
      epoch[0] = epoch[1] + 64'(7 * FRAME) * 65536;
      epoch[2] = epoch[1] + 64'(13 * FRAME) * 65536;
      write64("TB_EPOCH", epoch[0]);
      write("TB_CMD", 32'h1);
      write("TB_EPOCH_HI", epoch[1][63:32]);
      write("TB_EPOCH_LO", epoch[1][31:0]);
      write("TB_CMD", 32'h1);
      write64("TB_EPOCH", epoch[2]);
      tick(20);
      pps_pulse(load_edge);
      origin = load_edge - longint'(epoch[1] >> 16);
      tick(100);
      read("TB_T_LO", low);
      lo_done = last_done;
      read("TB_T_HI", high);
      if ({high, low} != t_of(lo_done - 1))
        fail($sformatf("TB_T 0x%016x after two loads, expected 0x%016x from the second value",
                       {high, low}, t_of(lo_done - 1)));
      collect("two loads", seen);
      if (count_code(seen, EV_EPOCH_LOADED) != 1)
        fail($sformatf("%0d EPOCH_LOADED events", count_code(seen, EV_EPOCH_LOADED)));
    end
  endtask

  // SHADOW WRITES AND THE COMMIT PULSE
  // Without PPS and with a zero segment the TX grid is the receive grid, so
  // the commit of every frame comes exactly one frame after the last.
  task automatic case_frame_commit();
    bit [63:0] tx_epoch = t_of(origin + 2 * SEGMENT_LEAD);
    longint first_preamble, preamble, done, scan, commit_cycle;
    longint last_old[2];
    longint low, high;
    bit [31:0] value, shadow, previous;
    string entry_name[2] = '{"FRAME_TAB0_CFG0", "FRAME_TAB1_CFG0"};
    int generation = -1;
    int frame;
    event_t seen[$];
    all_background();

    // disabled: both entries follow the shadow
    write("FRAME_CFG0", cfg_word(11, 1));
    done = last_done;
    read_at(done + 2, "FRAME_TAB0_CFG0", value);
    if ((value & FRAME_CFG0_MASK) != cfg_word(11, 1))
      fail($sformatf("table entry 0 reads 0x%08x two cycles after a disabled shadow write", value));
    read("FRAME_TAB1_CFG0", value);
    if ((value & FRAME_CFG0_MASK) != cfg_word(11, 1))
      fail($sformatf("table entry 1 reads 0x%08x after a disabled shadow write", value));

    bring_up_segment(tx_epoch, 0);
    write("CTRL", CTRL_ENABLE);
    first_preamble = cycle_of(tx_epoch);

    // coarse: both entries read in turn around the first commit
    previous = cfg_word(11, 1);
    shadow = cfg_word(21, 1);
    frame = 0;
    preamble = first_preamble;
    wait_until(preamble - 2000);
    write("FRAME_CFG0", shadow);
    last_old[0] = -1;
    last_old[1] = -1;
    scan = preamble - 300;
    while (generation < 0 && scan < preamble + 5000) begin
      for (int entry = 0; entry < 2 && generation < 0; entry++) begin
        read_at(scan + 3 * entry, entry_name[entry], value);
        if ((value & FRAME_CFG0_MASK) == shadow) begin
          generation = entry;
          high = scan + 3 * entry - 1;
        end else last_old[entry] = scan + 3 * entry;
      end
      scan += 6;
    end
    if (generation < 0) $fatal(1, "no commit within 5,000 cycles of the first preamble");
    if (last_old[generation] < 0) $fatal(1, "commit before the scan window");
    low = last_old[generation];
    $display("frame 0 committed into entry %0d in cycle %0d to %0d", generation, low, high);
    low -= preamble;
    high -= preamble;

    // refine: each later frame commits into the other entry, read at chosen cycles
    while (high > low) begin
      longint threshold;
      frame++;
      if (frame > 5) $fatal(1, "commit cycle not found in five frames");
      generation ^= 1;
      preamble = first_preamble + frame * FRAME;
      previous = shadow;
      shadow = cfg_word(21 + frame, 1);
      wait_until(preamble - 2000);
      write("FRAME_CFG0", shadow);
      threshold = low + ((high - low == 1) ? 0 : 1);
      while (threshold < high) begin
        // a read whose access cycle is y shows the copy made in cycle y - 1 or before
        read_at(preamble + threshold + 1, entry_name[generation], value);
        if ((value & FRAME_CFG0_MASK) == shadow) begin
          high = threshold;
          break;
        end
        low = threshold + 1;
        threshold += 3;
      end
      tick(200);
      expect_value(entry_name[generation], FRAME_CFG0_MASK, shadow, $sformatf(
                   "frame %0d commit", frame));
      expect_value(entry_name[generation^1], FRAME_CFG0_MASK, previous, $sformatf(
                   "other entry in frame %0d", frame));
    end
    $display("commit %0d cycles after the preamble's receive cycle", low);

    // a write in the commit cycle lands after the copy
    frame++;
    generation ^= 1;
    preamble = first_preamble + frame * FRAME;
    commit_cycle = preamble + low;
    previous = cfg_word(40, 2);
    wait_until(preamble - 2000);
    write("FRAME_CFG0", previous);
    write_at(commit_cycle, "FRAME_CFG0", cfg_word(41, 3));
    tick(50);
    expect_value(entry_name[generation], FRAME_CFG0_MASK, previous, "shadow write in the commit cycle");
    expect_value("FRAME_CFG0", FRAME_CFG0_MASK, cfg_word(41, 3), "shadow write in the commit cycle");

    // and applies from the next frame
    frame++;
    generation ^= 1;
    preamble = first_preamble + frame * FRAME;
    wait_until(preamble + low + 50);
    expect_value(entry_name[generation], FRAME_CFG0_MASK, cfg_word(41, 3),
                 "frame after a shadow write in the commit cycle");

    // a write one cycle before the commit is copied
    frame++;
    generation ^= 1;
    preamble = first_preamble + frame * FRAME;
    write_at(preamble + low - 1, "FRAME_CFG0", cfg_word(42, 0));
    tick(50);
    expect_value(entry_name[generation], FRAME_CFG0_MASK, cfg_word(42, 0),
                 "shadow write one cycle before the commit");
    write("CTRL", 32'h0);
    tick(10);
    collect("frame commits", seen);
  endtask

  // STAGING COPIES
  // The predicted preamble time shows the active delay: with the loops idle
  // it lies that delay after the TX_EPOCH grid.
  function automatic bit [63:0] delay_word(real samples);
    return 64'(longint'(samples * 1099511627776.0));
  endfunction

  task automatic expect_predicted_delay(bit [63:0] epoch, real samples, string what);
    bit [63:0] predicted;
    longint remainder;
    longint expected = longint'(samples * 65536.0);
    // The prediction carries the delay to the frame start with a slope taken
    // over 4,096 running slots, which a delay step while disabled upsets for
    // two such spans after the enable.
    write("CTRL", CTRL_ENABLE);
    tick(12000);
    read64("RS_PREAMBLE_T", predicted);
    remainder = longint'(predicted - epoch) % (longint'(FRAME) << 16);
    if (remainder > (longint'(FRAME) << 15)) remainder -= longint'(FRAME) << 16;
    if (remainder < -(longint'(FRAME) << 15)) remainder += longint'(FRAME) << 16;
    $display("%s: RS_PREAMBLE_T 0x%016x, %0d units after the TX_EPOCH grid", what, predicted,
             remainder);
    if (predicted == 0 || remainder - expected > 256 || expected - remainder > 256)
      fail($sformatf(
           "%s: RS_PREAMBLE_T 0x%016x lies %0d units after the TX_EPOCH grid, expected %0d",
           what,
           predicted,
           remainder,
           expected
           ));
    write("CTRL", 32'h0);
    tick(10);
  endtask

  task automatic case_eph_copy();
    bit [63:0] epoch, start, when;
    event_t seen[$];
    all_background();
    epoch = t_of(cycle) + (64'(3 * FRAME) << 16);
    write64("TX_EPOCH", epoch);

    // staging rewritten while a segment is armed
    start = t_of(cycle + MIN_LEAD + 300);
    stage_segment(start, 0, delay_word(100.25));
    write("EPH_CMD", EPH_ARM);
    write64("EPH_DELAY0", delay_word(300.0));
    write64("EPH_START", start + (64'(FRAME) << 16));
    wait_until(cycle_of(start) + 40);
    expect_value("EPH_STATUS", 32'h3, 32'h1, "armed segment active");
    expect_predicted_delay(epoch, 100.25, "staging rewritten after the ARM");

    // a satellite entry keeps its own copy, beside a pending segment that its apply discards
    stage_segment(64'h0, 0, delay_word(200.5));
    arm_switch(MIN_LEAD + 400, 1, when);
    stage_segment(t_of(cycle) + (64'(10 * MIN_LEAD) << 16), 0, delay_word(50.0));
    write("EPH_CMD", EPH_ARM);
    tick(6);
    expect_value("EPH_STATUS", 32'h3, 32'h3, "segment armed beside a satellite switch");
    wait_until(cycle_of(when) + 40);
    expect_value("EPH_STATUS", 32'h3, 32'h1, "pending segment discarded by the satellite switch");
    expect_predicted_delay(epoch, 200.5, "satellite switch applied");
    collect("staging copies", seen);
    if (count_code(seen, EV_SW_APPLIED) != 1 || count_code(seen, EV_SEG_ACTIVATED) != 1 ||
        count_code(seen, EV_SEG_REJECTED) != 0)
      fail($sformatf("%0d SW_APPLIED, %0d SEG_ACTIVATED and %0d SEG_REJECTED events",
                     count_code(seen, EV_SW_APPLIED), count_code(seen, EV_SEG_ACTIVATED),
                     count_code(seen, EV_SEG_REJECTED)));
  endtask

  // COMMANDS REFUSED IN THE DATAPATH RESET
  task automatic case_reset_access();
    bit [63:0] when;
    longint set_done, clear_done;
    event_t seen[$];
    all_background();
    write("WIENER_ADDR", 32'd5);
    when = t_of(cycle) + (64'(4 * MIN_LEAD) << 16);
    write64("SW_TIME", when);
    write64("SW_TX_EPOCH", 64'h0);
    write("SW_CFG", 32'd1 << 16);

    // the first write after DP_RESET = 1 completes in n + 2, inside the reset; the
    // coefficient store is reset by i_rst_n only and takes WIENER_DATA
    write("CTRL", CTRL_DP_RESET);
    set_done = last_done;
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 1);
    if (last_done != set_done + 2) fail("SW_CMD not written in the second cycle of the reset");
    write_offset(addr("WIENER_DATA"), 32'h1234, 4'hF, 0);
    write_offset(addr("DEROT_CMD"), 32'h1, 4'hF, 1);
    expect_value("WIENER_ADDR", 32'h3FF, 32'd6, "WIENER_DATA taken in the datapath reset");
    expect_value("SW_STATUS", SW_ARMED_MASK | SW_INDEX_MASK | 32'hF00, 32'h0,
                 "SW_CMD refused in the datapath reset");

    // the first write after DP_RESET = 0 completes in m + 2, the first cycle out of it
    write("CTRL", 32'h0);
    clear_done = last_done;
    write_offset(addr("SW_CMD"), SW_ARM, 4'hF, 0);
    if (last_done != clear_done + 2) fail("SW_CMD not written in the first cycle after the reset");
    write_offset(addr("WIENER_DATA"), 32'h1234, 4'hF, 0);
    expect_value("WIENER_ADDR", 32'h3FF, 32'd7, "WIENER_DATA after the datapath reset");
    tick(6);
    expect_value("SW_STATUS", SW_ARMED_MASK | SW_INDEX_MASK | 32'hF00, 32'h1,
                 "SW_CMD in the first cycle after the reset");
    collect("commands around the datapath reset", seen);
    no_event(seen, EV_SW_REJECTED, "commands around the datapath reset");
    write("SW_CMD", SW_CLEAR_ALL);
    tick(6);
    collect("clear-all", seen);
  endtask

  // DISCRIMINATOR READ BANK
  // The metric test's stream with the bypass, so that the chain reaches TRACK
  task automatic case_disc_bank();
    string dir;
    tb_case cfg;
    tb_orbit orbit;
    tb_ephem_fit fit;
    real carrier_hz;
    longint segment_span = 1048576;
    longint limit;
    string names[4] = '{"CH_CPE", "CH_TIMING", "CH_NVAR", "CH_PILOT_POWER"};
    bit [31:0] tag, later_tag, value;
    bit [31:0] first[4], again[4], next[4];
    int changed = 0;
    event_t seen[$];
    all_background();

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=<run folder> is required");
    cfg = new();
    if (!cfg.load({dir, "/case.cfg"})) $fatal(1, "cannot read %s/case.cfg", dir);
    carrier_hz = (cfg.text("carrier", "ka") == "ku") ? 12.0e9 : 20.0e9;
    orbit = new(cfg.number("orbit_alt_km", 550.0), cfg.number("terminal_offset_km", 0.0),
                cfg.number("pass_time_s", 0.0));
    channel = new(orbit, carrier_hz, real'(cfg.whole("tx_epoch", 0)), 0.0,
                  64'(cfg.whole("seed", 1)) + 101);
    if (!channel.load_tx({dir, "/tx.txt"})) $fatal(1, "cannot read %s/tx.txt", dir);
    channel.set_taps(cfg.text("taps", "0:0:0"));
    channel.set_blockage("");
    channel.set_impairments(cfg.number("snr_db", 0.0), cfg.has_value("snr_db"), 0.0);
    fit = new(orbit, carrier_hz, 0.0, 0.0, 1);
    limit = channel_origin() + longint'(channel.arrival_cycle(2.0 * FRAME));
    watchdog = limit + 400000;

    write("FRAME_CFG0", (32'd25 << 16));
    write("FRAME_CFG1", (32'd128 << 16) | 32'd64);
    write64("TX_EPOCH", t_of(channel_origin() + cfg.whole("tx_epoch", 0)));
    fit.fit(real'(SEGMENT_LEAD), real'(segment_span));
    arm_fitted(fit, SEGMENT_LEAD);
    wait_until(channel_origin() + SEGMENT_LEAD + 20);
    fit.fit(real'(SEGMENT_LEAD + segment_span), real'(segment_span));
    arm_fitted(fit, SEGMENT_LEAD + segment_span);
    write("CTRL", CTRL_ENABLE | CTRL_ACQ_BYPASS);

    // a set of one symbol, the bank read across the next symbol end
    do begin
      tick(2000);
      read("STATUS", value);
    end while (value[2:0] != MODE_TRACK && cycle < limit);
    if (value[2:0] != MODE_TRACK) $fatal(1, "no TRACK within two frames");
    tick(3 * 4608);
    read("CH_DISC_TAG", tag);
    foreach (names[n]) read(names[n], first[n]);
    tick(2 * 4608);
    foreach (names[n]) read(names[n], again[n]);
    read("CH_DISC_TAG", later_tag);
    foreach (names[n]) read(names[n], next[n]);
    $display("CH_DISC_TAG 0x%08x, then 0x%08x two symbols later", tag, later_tag);
    if (!tag[31] || !later_tag[31]) fail("CH_DISC_TAG without VALID in TRACK");
    if (later_tag[22:0] == tag[22:0]) fail("no new discriminator set in two symbols");
    foreach (names[n]) begin
      if (again[n] != first[n])
        fail($sformatf("%s 0x%08x after a symbol end, 0x%08x when the tag was read", names[n],
                       again[n], first[n]));
      if (next[n] != first[n]) changed++;
    end
    if (changed == 0) fail("the read bank kept its set after a new CH_DISC_TAG read");
    channel_on = 0;
    write("CTRL", 32'h0);
    tick(10);
    collect("discriminator bank", seen);
  endtask
