  // ORDERING RULES OF THE INTERFACE SPECIFICATION
  localparam int EV_LOCK_LOST = 'h0E;
  localparam int EV_HOLDOVER_TIMEOUT = 'h0F;
  localparam int ERR_BIT_PPS_OUTLIER = 2;
  localparam int MODE_HOLDOVER = 4;
  localparam bit [63:0] SECOND_Q = 64'(PPS_PERIOD) << 16;

  // Expected entry with a window of its own, counted in the model
  function automatic void expect_window(int code, bit [31:0] data, longint first, longint span,
                                        string what, int group = 0,
                                        bit [31:0] care = 32'hFFFFFFFF);
    model_count++;
    expect_event(code, data, first, span, what, 0, group, care);
  endfunction

  // One-cycle PPS pulses; each cycle given is the one whose closing edge first samples a pulse
  task automatic pps_edges(longint edges[$]);
    foreach (edges[n]) begin
      wait_until(edges[n] - 1);
      pps <= 1;
      tick(1);
      pps <= 0;
    end
  endtask

  // Edge error as TB_LAST_ERROR and PPS_OUTLIER give it: signed Q16.16, clipped
  function automatic bit [31:0] clip_error(bit [63:0] stamp, bit [63:0] expected);
    longint difference = longint'(stamp - expected);
    if (difference > 64'sh7FFF_FFFF) return 32'h7FFF_FFFF;
    if (difference < -64'sh8000_0000) return 32'h8000_0000;
    return 32'(difference);
  endfunction

  task automatic expect_tb_status(bit locked, bit missing, bit holdover, string why);
    expect_value("TB_STATUS", 32'h7, {29'h0, holdover, missing, locked}, why);
  endtask

  // REGISTER MAP AGAINST THE C HEADER
  task automatic case_regmap_header();
    bit [31:0] value, expected_value;
    int checked_fields = 0;

    if (header_entries.size() != registers.size())
      fail($sformatf("%0d header registers for %0d in the map", header_entries.size(),
                     registers.size()));

    // reset values at the header's offsets
    foreach (registers[n]) begin
      string name = registers[n].name;
      if (!header_entries.exists(name)) begin
        fail($sformatf("%s has no header entry", name));
        continue;
      end
      if (header_entries[name].offset != registers[n].offset)
        fail($sformatf("%s: header offset 0x%03x, map 0x%03x", name, header_entries[name].offset,
                       registers[n].offset));
      if (name == "TB_T_LO") continue;
      read_offset(header_entries[name].offset, value, 0);
      expected_value = (registers[n].access == ACCESS_WO) ? 32'h0 : header_entries[name].reset;
      if (value != expected_value)
        fail($sformatf("%s reads 0x%08x after reset, header reset 0x%08x", name, value,
                       expected_value));
    end

    // every RW field of the header set and cleared alone, then all bits
    foreach (registers[n]) begin
      string name = registers[n].name;
      bit [31:0] reset = header_entries[name].reset;
      bit [31:0] fields[$];
      if (registers[n].access != ACCESS_RW) continue;
      fields = header_field_masks.exists(name) ? header_field_masks[name] : '{32'hFFFF_FFFF};
      fields.push_back(32'hFFFF_FFFF);
      foreach (fields[f]) begin
        for (int level = 0; level < 2; level++) begin
          bit [31:0] data = (level == 0) ? (reset | fields[f]) : (reset & ~fields[f]);
          write_offset(header_entries[name].offset, data, 4'hF, 0);
          read_offset(header_entries[name].offset, value, 0);
          expected_value = data & registers[n].mask;
          if (value != expected_value)
            fail($sformatf("%s field 0x%08x %s: reads 0x%08x, expected 0x%08x", name, fields[f],
                           (level == 0) ? "set" : "cleared", value, expected_value));
        end
        checked_fields++;
      end
      write_offset(header_entries[name].offset, reset, 4'hF, 0);
      read_offset(header_entries[name].offset, value, 0);
      if (value != reset)
        fail($sformatf("%s reads 0x%08x after its reset value was written back", name, value));
    end
    $display("%0d registers and %0d RW fields checked against the header", registers.size(),
             checked_fields);
  endtask

  // PPS EDGES THAT WAIT OR ARE DROPPED
  task automatic case_pps_burst();
    longint first[$];
    longint second[$];
    bit [31:0] error_wait, error_take, error_first, error_held, error_last;
    longint start;

    // the reference, an edge that waits, one that arrives as the waiting one
    // starts and waits in its place, and one that finds it waiting
    start = cycle + 40;
    first = '{start, start + 5, start + 13, start + 15};
    fork
      pps_edges(first);
    join_none
    error_wait = clip_error(t_of(start + 5), t_of(start) + SECOND_Q);
    error_take = clip_error(t_of(start + 13), t_of(start + 5) + SECOND_Q);
    expect_window(EV_PPS_OUTLIER, error_wait, start, 50, "edge that waited", 1);
    expect_window(EV_PPS_OUTLIER, 32'h0, start, 50, "edge dropped without evaluation", 1);
    expect_window(EV_PPS_OUTLIER, error_take, start, 50, "edge that waited in its place", 1);
    wait_until(start + 200);
    expect_value("TB_OUTLIER_COUNT", 32'hFFFFFFFF, 3, "three outliers, one of them dropped");
    expect_value("TB_PPS_COUNT", 32'hFFFFFFFF, 1, "the reference edge");
    expect_value("TB_LAST_ERROR", 32'hFFFFFFFF, error_take, "last evaluated edge");
    expect_bit("ERR_STATUS", ERR_BIT_PPS_OUTLIER, 1, "outliers");
    drain("first burst");

    // a dropped edge in the cycle in which a waiting edge is decided as an outlier
    start = cycle + 40;
    second = '{start, start + 5, start + 13, start + 16};
    fork
      pps_edges(second);
    join_none
    error_first = clip_error(t_of(start), t_of(first[2]) + SECOND_Q);
    error_held = clip_error(t_of(start + 5), t_of(start) + SECOND_Q);
    error_last = clip_error(t_of(start + 13), t_of(start + 5) + SECOND_Q);
    expect_window(EV_PPS_OUTLIER, error_first, start, 50, "first edge of the second burst", 2);
    expect_window(EV_PPS_OUTLIER, error_held, start, 50, "waiting edge and dropped edge together",
                  2);
    expect_window(EV_PPS_OUTLIER, error_last, start, 50, "last edge of the second burst", 2);
    wait_until(start + 200);
    expect_value("TB_OUTLIER_COUNT", 32'hFFFFFFFF, 7, "four more outliers, one event for two");
    expect_value("TB_PPS_COUNT", 32'hFFFFFFFF, 1, "no good edge");
    expect_value("TB_LAST_ERROR", 32'hFFFFFFFF, error_last, "last evaluated edge");
    drain("second burst");
  endtask

  // EPOCH LOAD IN HOLDOVER
  // A load edge clears PPS_MISSING and is the first of the good edges that end the holdover.
  task automatic case_holdover_load();
    longint second = longint'(PPS_PERIOD);
    longint edges[$];
    longint start, load_edge;
    int missing = 0;
    int accepted = 0;
    bit [63:0] epoch;
    bit [31:0] low, high;
    longint low_done;

    // reference, frequency step into lock, one good edge
    start = cycle + 1000;
    edges = '{start, start + second, start + 2 * second};
    fork
      pps_edges(edges);
    join_none
    wait_until(start + 2 * second + 100);
    accepted += 3;
    expect_tb_status(1, 0, 0, "locked");
    expect_value("TB_PPS_COUNT", 32'hFFFFFFFF, accepted, "three good edges");

    for (int round = 0; round < 2; round++) begin
      int good = (round == 0) ? 3 : 1;
      longint last = edges[$];
      write("TB_GOOD_EDGES", good);

      // one edge missing
      missing++;
      expect_window(EV_PPS_MISSING, missing, last + second + 64, 40, "edge missing");
      wait_until(last + second + 300);
      expect_tb_status(0, 1, 1, "holdover after a missing edge");
      expect_value("TB_MISSING_COUNT", 32'hFFFFFFFF, missing, "missing edges");
      drain($sformatf("missing edge, round %0d", round));

      // load edge far from the expected edge
      load_edge = last + second + 20_000 + 10_000 * round;
      epoch = t_of(cycle) + (64'(round + 1) << 44);
      write64("TB_EPOCH", epoch);
      write("TB_CMD", 32'h1);
      expect_window(EV_EPOCH_LOADED, 32'h0, load_edge, 10, "epoch loaded in holdover");
      edges = '{load_edge};
      fork
        pps_edges(edges);
      join_none
      wait_until(load_edge + 100);
      accepted++;
      if (good == 1) expect_tb_status(1, 0, 0, "the load edge alone ends the holdover");
      else expect_tb_status(0, 0, 1, "the load edge clears PPS_MISSING and counts as good");
      expect_value("TB_PPS_COUNT", 32'hFFFFFFFF, accepted, "load edge accepted");
      expect_value("TB_OUTLIER_COUNT", 32'hFFFFFFFF, 0, "load edge is no outlier");
      drain($sformatf("load edge, round %0d", round));
      origin = load_edge - longint'(epoch >> 16);
      read("TB_T_LO", low);
      low_done = last_done;
      read("TB_T_HI", high);
      if ({high, low} != t_of(low_done - 1))
        fail($sformatf("TB_T 0x%016x after the load, expected 0x%016x", {high, low},
                       t_of(low_done - 1)));

      // the good edges that remain, one second apart from the load edge
      for (int k = 1; k < good; k++) begin
        edges = '{load_edge + k * second};
        fork
          pps_edges(edges);
        join_none
        wait_until(load_edge + k * second + 100);
        accepted++;
        if (k + 1 < good) expect_tb_status(0, 0, 1, "holdover until the last good edge");
        else expect_tb_status(1, 0, 0, "holdover ended by the third good edge");
      end
      expect_value("TB_PPS_COUNT", 32'hFFFFFFFF, accepted, "good edges");
      expect_value("TB_OUTLIER_COUNT", 32'hFFFFFFFF, 0, "no outlier");
      if (good == 3) edges = '{load_edge + 2 * second};
    end
    drain("after the loads");
  endtask

  // LOAD_EPOCH WHILE A LOAD IS TAKEN
  // Edges a few hundred cycles apart stay in frequency acquisition, far outside
  // its range, so every edge takes a load. A lost command would leave the
  // follow-on load of the epoch plus one second in its place.

  // The edge in cycle edge_cycle loads epoch: one EPOCH_LOADED, the counts and T
  task automatic check_load_edge(longint edge_cycle, bit [63:0] epoch, int accepted, string what);
    bit [31:0] low, high;
    longint low_done;
    expect_window(EV_EPOCH_LOADED, 32'h0, edge_cycle, 10, what);
    wait_until(edge_cycle + 100);
    drain(what);
    origin = edge_cycle - longint'(epoch >> 16);
    read("TB_T_LO", low);
    low_done = last_done;
    read("TB_T_HI", high);
    if ({high, low} != t_of(low_done - 1)) begin
      fail($sformatf("%s: TB_T 0x%016x, expected 0x%016x", what, {high, low}, t_of(low_done - 1)));
      // follow the time line seen, so that the next edge is judged on its own
      origin = low_done - 1 - longint'({high, low} >> 16);
    end
    expect_value("TB_PPS_COUNT", 32'hFFFFFFFF, accepted, what);
    expect_value("TB_OUTLIER_COUNT", 32'hFFFFFFFF, 0, what);
    expect_value("TB_MISSING_COUNT", 32'hFFFFFFFF, 0, what);
    expect_tb_status(0, 0, 0, what);
  endtask

  task automatic case_load_in_flight();
    int late[14] = '{-1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 16, 20};
    int early[2] = '{-2, -3};
    longint edges[$];
    longint edge_cycle;
    bit [63:0] epoch, next;
    int accepted;
    string what;

    // reference, then the first command
    edges = '{cycle + 20};
    fork
      pps_edges(edges);
    join_none
    wait_until(edges[0] + 100);
    accepted = 1;
    epoch = t_of(cycle) + (64'h1 << 44);
    next = epoch;
    write64("TB_EPOCH", epoch);
    write("TB_CMD", 32'h1);

    // each edge loads the command written in the flight of the one before;
    // a write that completes in the cycle before an edge is after it
    for (int k = 0; k <= $size(late); k++) begin
      edge_cycle = cycle + 300;
      edges = '{edge_cycle};
      fork
        pps_edges(edges);
      join_none
      if (k < $size(late)) begin
        what = $sformatf("load edge with LOAD_EPOCH at edge %s %0d", (late[k] < 0) ? "-" : "+",
                         (late[k] < 0) ? -late[k] : late[k]);
        next = epoch + (64'(k + 1) << 40);
        write_at(edge_cycle + late[k] - 4, "TB_EPOCH_LO", next[31:0]);
        write_at(edge_cycle + late[k] - 2, "TB_EPOCH_HI", next[63:32]);
        write_at(edge_cycle + late[k], "TB_CMD", 32'h1);
      end else begin
        what = "load edge after the last command in flight";
      end
      accepted++;
      check_load_edge(edge_cycle, epoch, accepted, what);
      epoch = next;
    end

    // a second command written just before an edge replaces the first
    foreach (early[k]) begin
      what = $sformatf("load edge with a second LOAD_EPOCH at edge - %0d", -early[k]);
      edge_cycle = cycle + 300;
      edges = '{edge_cycle};
      fork
        pps_edges(edges);
      join_none
      next = epoch + (64'h1 << 44);
      write64("TB_EPOCH", next + (64'h1 << 36));
      write("TB_CMD", 32'h1);
      write_at(edge_cycle + early[k] - 4, "TB_EPOCH_LO", next[31:0]);
      write_at(edge_cycle + early[k] - 2, "TB_EPOCH_HI", next[63:32]);
      write_at(edge_cycle + early[k], "TB_CMD", 32'h1);
      epoch = next;
      accepted++;
      check_load_edge(edge_cycle, epoch, accepted, what);
    end
  endtask

  // ARMS AROUND AN EPOCH LOAD, EACH THE FIRST WRITE AFTER A DATAPATH RESET
  task automatic case_switch_load_reset();
    int offsets[5] = '{-5, -4, -3, -2, -1};
    longint edge_cycle, load_cycle, write_cycle;
    longint reference[$];
    bit [63:0] epoch, loaded;
    bit [31:0] value;
    int applied_total = 0;
    int rejected_total = 0;

    background[EV_PPS_OUTLIER]  = 1;
    background[EV_PPS_MISSING]  = 1;
    background[EV_EPOCH_LOADED] = 1;
    stage_segment(64'h0, 64'h0000_1000_0000_0000, 64'h0);

    // the first edge only sets the reference
    reference = '{cycle + 20};
    fork
      pps_edges(reference);
    join_none
    wait_until(reference[0] + 100);

    foreach (offsets[k]) begin
      bit satellite = (offsets[k] == -4);
      bit [31:0] flags;
      int index;
      string what = $sformatf("ARM written %0d cycles before the load", -offsets[k]);

      // the load edge and its load cycle, in which T takes the epoch plus eight samples
      edge_cycle = cycle + 300;
      load_cycle = edge_cycle + 8;
      write_cycle = load_cycle + offsets[k];
      epoch = t_of(cycle) + 64'(20 * FRAME) * 65536;
      loaded = epoch + 64'(8) * 65536;

      write("CTRL", ctrl_value[0] | CTRL_DP_RESET);
      write64("SW_TIME", loaded);
      write64("SW_TX_EPOCH", 64'h0);
      write("SW_CFG", switch_cfg(satellite));
      write64("TB_EPOCH", epoch);
      write("TB_CMD", 32'h1);
      reference = '{edge_cycle};
      fork
        pps_edges(reference);
      join_none
      write_at(write_cycle - 2, "CTRL", ctrl_value[0] & ~CTRL_DP_RESET);
      write_at(write_cycle, "SW_CMD", SW_ARM);
      wait_until(load_cycle + 100);

      origin = edge_cycle - longint'(epoch >> 16);
      if (offsets[k] == -5) begin
        // judged against the old T only: the entry applies in the load cycle
        read("SW_STATUS", flags);
        index = last_index(flags);
        expect_window(EV_SW_APPLIED, entry_word(EV_SW_APPLIED, index), load_cycle, 0, what);
        applied_total++;
        expect_flagged(loaded, what);
        if (armed_of(flags) != 0 || flags[SW_LAST_REJECTED])
          fail($sformatf("%s: SW_STATUS 0x%08x after it applied", what, flags));
      end else if (offsets[k] <= -3) begin
        // accepted before the load, then rejected by it although on the loaded T
        read("SW_STATUS", flags);
        index = last_index(flags);
        if (satellite)
          expect_window(EV_SEG_DISCARDED, 32'h1 << index, load_cycle + 1, 0, what, 3);
        expect_window(EV_SW_REJECTED, SW_REASON_LATE | (32'h1 << (4 + index)), load_cycle + 1, 0,
                      what, 3);
        rejected_total++;
        if (armed_of(flags) != 0 || flags[SW_LAST_REJECTED] || flags[SW_LAST_LATE])
          fail($sformatf("%s: SW_STATUS 0x%08x, expected the accepted ARM and no entry", what,
                         flags));
      end else begin
        // judged in or after the load cycle and rejected by itself
        read("SW_STATUS", flags);
        expect_window(EV_SW_REJECTED, SW_REASON_LATE, write_cycle + 3, 0, what);
        rejected_total++;
        if (armed_of(flags) != 0 || !flags[SW_LAST_REJECTED] || !flags[SW_LAST_LATE] ||
            flags[SW_LAST_CONFLICT])
          fail($sformatf("%s: SW_STATUS 0x%08x, expected a late ARM", what, flags));
      end

      // both counts are common and kept through the datapath resets of the rounds
      expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, applied_total, what);
      expect_value("SW_REJECTED_COUNT", 32'hFFFFFFFF, rejected_total, what);
      drain(what, 0);
      expect_value("EPH_STATUS", 32'h1, 32'h0, "no switch segment loaded");
    end
    if (flagged.size() != 1)
      fail($sformatf("%0d switch-flagged slots, expected 1", flagged.size()));
  endtask

  // MODE TABLE ORDERINGS
  // The mode machine's inputs are driven at its ports so that two conditions
  // meet in one cycle; every expectation is the mode table's.
  logic mode_commit;
  logic mode_comb_init;
  logic mode_acq_applied;
  logic mode_lol;

  task automatic mode_inputs(longint at, bit commit, bit comb_init, bit acq_applied, bit lol);
    wait_until(at - 1);
    mode_commit <= commit;
    mode_comb_init <= comb_init;
    mode_acq_applied <= acq_applied;
    mode_lol <= lol;
    tick(1);
    mode_commit <= 0;
    mode_comb_init <= 0;
    mode_acq_applied <= 0;
    mode_lol <= 0;
  endtask

  task automatic case_mode_order();
    longint at;

    background[EV_ACQ_FAIL] = 1;
    background[EV_ACQ_DONE] = 1;
    mode_commit = 0;
    mode_comb_init = 0;
    mode_acq_applied = 0;
    mode_lol = 0;
    force `CTRL_MODE_PATH(0).i_frame_start = mode_commit;
    force `CTRL_MODE_PATH(0).i_comb_init = mode_comb_init;
    force `CTRL_MODE_PATH(0).i_acq_applied = mode_acq_applied;
    force `CTRL_MODE_PATH(0).i_lol = mode_lol;
    write("HOLDOVER_TIMEOUT", 2);

    // SYNC, two frame starts, then a comb initialization with the third
    write("CTRL", CTRL_ENABLE | CTRL_ACQ_BYPASS);
    expect_window(EV_MODE_CHANGE, MODE_SYNC, last_done + 2, 0, "enable with the bypass");
    at = last_done + 20;
    mode_inputs(at, 1, 0, 0, 0);
    mode_inputs(at + 10, 1, 0, 0, 0);
    expect_value("STATUS", 32'h7, MODE_SYNC, "two frame starts in SYNC");
    at = cycle + 10;
    mode_inputs(at, 1, 1, 0, 0);
    expect_window(EV_MODE_CHANGE, MODE_TRACK, at + 1, 0, "comb init with the third frame start");
    tick(4);
    expect_value("STATUS", 32'h7, MODE_TRACK, "comb init wins over the SYNC bound");

    // HOLDOVER, one frame start, then the second one in the cycle that leaves it
    at = cycle + 10;
    mode_inputs(at, 0, 0, 0, 1);
    expect_window(EV_MODE_CHANGE, MODE_HOLDOVER, at + 1, 0, "loss of lock", 4);
    expect_window(EV_LOCK_LOST, 32'h0, at + 1, 0, "loss of lock", 4, 32'h0);
    mode_inputs(at + 20, 1, 0, 0, 0);
    at = at + 40;
    mode_inputs(at, 1, 0, 1, 0);
    expect_window(EV_MODE_CHANGE, MODE_SYNC, at + 1, 0, "acquisition result in HOLDOVER", 5);
    expect_window(EV_HOLDOVER_TIMEOUT, 32'h0, at + 1, 0,
                  "frame start of the cycle that leaves HOLDOVER", 5, 32'h0);

    // that frame start is not one of the three that SYNC allows
    at = cycle + 10;
    mode_inputs(at, 1, 0, 0, 0);
    mode_inputs(at + 10, 1, 0, 0, 0);
    expect_value("STATUS", 32'h7, MODE_SYNC, "two frame starts in SYNC after HOLDOVER");
    at = cycle + 10;
    mode_inputs(at, 1, 0, 0, 0);
    expect_window(EV_MODE_CHANGE, MODE_ACQUIRE, at + 1, 0, "third frame start in SYNC");
    tick(4);
    expect_value("STATUS", 32'h7, MODE_ACQUIRE, "SYNC bound");

    write("CTRL", 32'h0);
    expect_window(EV_MODE_CHANGE, MODE_DISABLED, last_done + 2, 0, "disable");
    tick(10);
    release `CTRL_MODE_PATH(0).i_frame_start;
    release `CTRL_MODE_PATH(0).i_comb_init;
    release `CTRL_MODE_PATH(0).i_acq_applied;
    release `CTRL_MODE_PATH(0).i_lol;
    drain("mode orderings");
  endtask
