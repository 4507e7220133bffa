// Top-level time-base testbench: PPS faults and epoch reloads on a shortened second.
`timescale 1ps / 1ps
module tb_top_pps #(
    parameter int RX_CHAINS = 1
);
  import tb_top_pkg::*;
  import tb_top_host_pkg::*;

  localparam int PERIOD_PS = 2500;

  // Shortened second and the gains that give the reset-value loop per edge
  localparam int unsigned PPS_PERIOD = 200_000;
  localparam int unsigned ACQ_WINDOW = 40;
  localparam int unsigned KP_SHIFT = 13;
  localparam int unsigned KI_SHIFT = 19;
  localparam int unsigned FREQ_SHIFT = 9;
  localparam bit [31:0] KP = 42950;  // Kp = 1/16 per edge
  localparam bit [31:0] KI = 42950;  // Ki = 1/1024 per edge
  localparam bit [31:0] WINDOW = 64;
  localparam bit [31:0] GOOD_EDGES = 3;

  localparam longint CHECK_DELAY = 300;  // cycles from an edge to its register reads
  localparam longint LINE_READ_LEAD = 300;  // cycles from the T read to the load edge after it
  localparam longint LOAD_SPACING = 12;  // cycles between the commands of two tb_load items
  localparam longint LOADED_EVENT_DELAY = 6;  // cycles from a load edge's stamp to EPOCH_LOADED
  localparam int SETTLE_EDGES = 100;  // edges after the frequency step before the bound holds
  localparam real BOUND = 5.0;  // samples, plus one per missing edge in holdover
  localparam real RATE_BOUND = 2.0e-6;
  localparam real STAMP_TOLERANCE = 0.05;  // samples, T at an edge's stamp cycle
  localparam real RACE_MARGIN_PS = 1.0;  // the PPS source moves on whole ps
  localparam int EVENT_DRAIN_LIMIT = 40;  // event FIFO entries read per snapshot at most
  localparam bit [7:0] CODE_PPS_MISSING = 8'h02;
  localparam bit [7:0] CODE_PPS_OUTLIER = 8'h03;
  localparam bit [7:0] CODE_EPOCH_LOADED = 8'h04;

  // CLOCK AND PORTS
  logic clk = 0;
  always #(PERIOD_PS / 2) clk = ~clk;

  tb_host_if bus (.clk(clk));

  logic pps;
  logic [RX_CHAINS-1:0] rx_tvalid;
  logic [RX_CHAINS-1:0][31:0] rx_tdata;
  logic llr_tvalid;
  logic [47:0] llr_tdata;
  logic llr_tlast;
  logic [31:0] llr_tuser;
  logic irq;
  logic obs_valid;
  logic [31:0] obs_data;
  logic [11:0] obs_bin;
  logic [23:0] obs_tag;
  logic obs_chain;

  cup_rx_top #(
      .RX_CHAINS (RX_CHAINS),
      .PPS_PERIOD(PPS_PERIOD),
      .ACQ_WINDOW(ACQ_WINDOW),
      .KP_SHIFT  (KP_SHIFT),
      .KI_SHIFT  (KI_SHIFT),
      .FREQ_SHIFT(FREQ_SHIFT)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (bus.rst_n),
      .i_pps        (pps),
      .i_rx_tvalid  (rx_tvalid),
      .i_rx_tdata   (rx_tdata),
      .o_llr_tvalid (llr_tvalid),
      .i_llr_tready (1'b1),
      .o_llr_tdata  (llr_tdata),
      .o_llr_tlast  (llr_tlast),
      .o_llr_tuser  (llr_tuser),
      .i_apb_psel   (bus.psel),
      .i_apb_penable(bus.penable),
      .i_apb_pwrite (bus.pwrite),
      .i_apb_paddr  (bus.paddr),
      .i_apb_pwdata (bus.pwdata),
      .i_apb_pstrb  (bus.pstrb),
      .i_apb_pprot  (bus.pprot),
      .o_apb_pready (bus.pready),
      .o_apb_prdata (bus.prdata),
      .o_apb_pslverr(bus.pslverr),
      .o_irq        (irq),
      .o_obs_valid  (obs_valid),
      .o_obs_data   (obs_data),
      .o_obs_bin    (obs_bin),
      .o_obs_tag    (obs_tag),
      .o_obs_chain  (obs_chain)
  );

  // CASE
  string dir;
  tb_case cfg;
  tb_pps_source pps_source;
  tb_rng sample_rng;
  tb_host host;
  int regs_fd, eph_fd, status_fd, pps_fd;
  real ppm;
  real pps_first;
  int edges;
  longint epoch;  // samples
  int failures;

  // Edge plan: true time in ps after the release (or -1), and glitch pulses
  real edge_ps[];
  bit glitch_after[];
  bit dropped[];

  // Epoch loads after the first, each placed against the stamp cycle of an edge
  typedef struct {
    int edge_index;  // edge whose stamp cycle places the command
    longint offset;  // TB_CMD completion cycle minus the edge's stamp cycle
    longint epoch;  // samples
    bit rewrite;  // TB_EPOCH written again right after the command
    longint rewrite_epoch;
    int take;  // edge expected to take the load
  } load_command_t;
  load_command_t commands[$];
  bit load_at[];  // edge k takes a load
  longint load_epoch_at[];
  bit event_check;  // drain the event FIFO at every snapshot

  // TICK
  // bus.cycle is the cycle that ends at the current clock edge, 0 for the
  // first cycle after the reset release.
  bit started;
  realtime release_time;
  bit input_on;
  longint driven[RX_CHAINS];

  always @(posedge clk) begin
    if (bus.rst_n === 1'b1) begin
      for (int c = 0; c < RX_CHAINS; c++) if (rx_tvalid[c]) driven[c]++;
      bus.cycle <= bus.cycle + 1;
    end
    for (int c = 0; c < RX_CHAINS; c++) begin
      rx_tvalid[c] <= bus.rst_n === 1'b1 && input_on;
      rx_tdata[c]  <= bus.rst_n === 1'b1 && input_on ? 32'(sample_rng.next()) : 32'h0;
    end
  end

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
  endfunction

  function automatic void build();
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=<run folder> is required");
    cfg = new();
    if (!cfg.load({dir, "/case.cfg"})) $fatal(1, "cannot read %s/case.cfg", dir);
    if (cfg.number("pps_period", 0.0) != real'(PPS_PERIOD))
      $fatal(1, "pps_period must be %0d for this testbench", PPS_PERIOD);
    ppm = cfg.number("clock_ppm", 0.0);
    pps_first = cfg.number("pps_first", 100000.0);
    edges = int'(cfg.whole("pps_edges", 120));
    epoch = cfg.whole("tb_epoch", 0);
    pps_source = new(
        pps_first,
        real'(PPS_PERIOD),
        cfg.number(
            "pps_jitter_ns", 0.0
        ),
        ppm,
        cfg.text(
            "pps_drop", ""
        ),
        0.0,
        64'(cfg.whole(
            "seed", 1
        )) + 303
    );
    sample_rng = new(64'(cfg.whole("seed", 1)) + 404);
    edge_ps = new[edges];
    dropped = new[edges];
    glitch_after = new[edges];
    foreach (edge_ps[k]) begin
      edge_ps[k] = pps_source.edge_time_ps(k);
      dropped[k] = edge_ps[k] < 0.0;
      glitch_after[k] = 0;
    end
    begin
      string items[$];
      split_list(cfg.text("pps_glitch", ""), items);
      foreach (items[n]) begin
        int k = int'(to_long(items[n]));
        glitch_after[k] = 1;
      end
    end
    event_check = cfg.is_set("event_check");
    plan_loads();
    regs_fd = $fopen({dir, "/regs.txt"}, "w");
    eph_fd = $fopen({dir, "/eph.txt"}, "w");
    status_fd = $fopen({dir, "/status.txt"}, "w");
    pps_fd = $fopen({dir, "/pps.txt"}, "w");
    host = new(bus, '{regs_fd, 0}, '{eph_fd, 0});
  endfunction

  // LOAD PLAN
  // Edge 1 takes the startup load, and each tb_load item goes to the edge that
  // the interface gives for the cycle of its TB_CMD write.
  function automatic void plan_loads();
    string items [$];
    real   fields[$];
    load_at = new[edges];
    load_epoch_at = new[edges];
    foreach (load_at[k]) begin
      load_at[k] = 0;
      load_epoch_at[k] = 0;
    end
    if (edges < 2 || dropped[0] || dropped[1])
      $fatal(1, "edges 0 and 1 must be present, because edge 1 takes the first load");
    load_at[1] = 1;
    load_epoch_at[1] = epoch;

    split_list(cfg.text("tb_load", ""), items);
    foreach (items[n]) begin
      load_command_t command;
      real placed;
      split_fields(items[n], fields);
      if (fields.size() != 3 && fields.size() != 4)
        $fatal(1, "tb_load item %s is not edge:offset:epoch[:rewrite]", items[n]);
      command.edge_index = int'(round_long(fields[0]));
      command.offset = round_long(fields[1]);
      command.epoch = round_long(fields[2]);
      command.rewrite = fields.size() == 4;
      command.rewrite_epoch = command.rewrite ? round_long(fields[3]) : 0;
      if (command.edge_index < 2 || command.edge_index >= edges || dropped[command.edge_index])
        $fatal(1, "tb_load item %s needs a present edge from 2 to %0d", items[n], edges - 1);
      if (command.offset > CHECK_DELAY - 100 ||
          command.offset < 2 * CHECK_DELAY - longint'(PPS_PERIOD))
        $fatal(1, "tb_load item %s overlaps a snapshot", items[n]);
      if (command.offset > -LINE_READ_LEAD - LOAD_SPACING &&
          command.offset < -LINE_READ_LEAD + LOAD_SPACING)
        $fatal(1, "tb_load item %s overlaps the T read before its edge", items[n]);
      if (n > 0 && (command.edge_index < commands[n-1].edge_index ||
                    (command.edge_index == commands[n-1].edge_index &&
                     command.offset < commands[n-1].offset + LOAD_SPACING)))
        $fatal(
            1,
            "tb_load item %s is not %0d or more cycles after the one before",
            items[n],
            LOAD_SPACING
        );

      command.take = (command.offset <= -2) ? command.edge_index : command.edge_index + 1;
      while (command.take < edges && dropped[command.take]) command.take++;
      if (command.take >= edges)
        $fatal(1, "tb_load item %s is taken after the last edge", items[n]);

      // A glitch while the command waits would take the load
      placed = pps_source.edge_cycle(command.edge_index) + command.offset;
      for (int k = command.edge_index - 1; k < command.take; k++)
      if (glitch_after[k] && pps_source.edge_cycle(k) + PPS_PERIOD / 2 > placed)
        $fatal(1, "tb_load item %s waits across the glitch after edge %0d", items[n], k);

      load_at[command.take] = 1;
      load_epoch_at[command.take] = command.epoch;
      commands.push_back(command);
    end

    // Every present edge places a check by its stamp cycle. The pulse rises on
    // the whole ps nearest its edge time, so an edge less than half a ps from
    // a clock edge lands in that clock edge's time step and makes it a race.
    foreach (edge_ps[k])
    if (!dropped[k]) begin
      real phase = edge_ps[k] - PERIOD_PS * $floor(edge_ps[k] / PERIOD_PS);
      if (phase < RACE_MARGIN_PS || phase > PERIOD_PS - RACE_MARGIN_PS)
        $fatal(1, "edge %0d falls %.1f ps from a clock edge, choose another seed", k, phase);
    end
  endfunction

  // PPS SOURCE
  // A glitch is a short pulse in the middle of the second after its edge.
  initial begin
    pps = 0;
    wait (started);
    for (int k = 0; k < edges; k++) begin
      if (!dropped[k]) begin
        if (release_time + edge_ps[k] > $realtime) #(release_time + edge_ps[k] - $realtime);
        pps = 1;
        #(PERIOD_PS * 40);
        pps = 0;
      end
      if (glitch_after[k]) begin
        automatic
        realtime
        glitch = release_time + pps_source.edge_cycle(
            k
        ) * PERIOD_PS + PPS_PERIOD * PERIOD_PS / 2 + 1100;
        #(glitch - $realtime);
        pps = 1;
        #(PERIOD_PS * 3);
        pps = 0;
      end
    end
  end

  // IDEAL TIME LINE
  // Edge k is the start of true second k. T must read the epoch at the load
  // edge and advance with true time from there, whatever the clock error.
  function automatic real true_edge(int k);
    return pps_first + real'(k) * PPS_PERIOD;
  endfunction

  function automatic real ideal_t(longint cycle, int k_load, longint load_epoch);
    return real'(load_epoch) + real'(cycle) / (1.0 + ppm * 1.0e-6) - true_edge(k_load);
  endfunction

  // T per cycle: 1.0 until the frequency edge sets the rate, then true time
  function automatic real line_rate(bit steered);
    return steered ? 1.0 / (1.0 + ppm * 1.0e-6) : 1.0;
  endfunction

  // Cycle whose closing edge first samples the pulse high
  function automatic longint stamp_cycle(int k);
    return longint'($ceil(edge_ps[k] / PERIOD_PS)) - 1;
  endfunction

  function automatic real signed_t(bit [63:0] value);
    return real'(signed'(value)) / T_ONE;
  endfunction

  // REGISTER SNAPSHOT
  typedef struct {
    longint done;
    bit [63:0] t;
    bit [31:0] status;
    bit [31:0] tb_status;
    bit [31:0] pps_count;
    bit [31:0] outliers;
    bit [31:0] missing;
    bit [31:0] last_error;
    bit [31:0] rate;
    bit [31:0] err_status;
    bit [31:0] evt_status;
  } snapshot_t;

  longint read_delay;  // cycles from a TB_T_LO completion to the T it returns

  task automatic snapshot(output snapshot_t s);
    bit [31:0] low, high;
    bit slverr;
    host.transfer(0, TB_T_LO, 0, 4'h0, low, slverr, s.done);
    host.read(TB_T_HI, high);
    s.t = {high, low};
    host.read(STATUS, s.status);
    host.read(TB_STATUS, s.tb_status);
    host.read(TB_PPS_COUNT, s.pps_count);
    host.read(TB_OUTLIER_COUNT, s.outliers);
    host.read(TB_MISSING_COUNT, s.missing);
    host.read(TB_LAST_ERROR, s.last_error);
    host.read(TB_RATE_OFFSET, s.rate);
    host.read(ERR_STATUS, s.err_status);
    host.read(EVT_STATUS, s.evt_status);
    // clear the sticky bits seen
    if (s.err_status != 0) host.write_quiet("ERR_STATUS", ERR_STATUS, s.err_status);
    if (s.evt_status != 0) host.write_quiet("EVT_STATUS", EVT_STATUS, s.evt_status);
    if (event_check) drain_events();
  endtask

  // T BEFORE A LOAD EDGE
  // The old time line at a load edge comes from a read just before it. The
  // loop's proportional step moves T by up to a tenth of a sample against
  // true time over a second, so the read after the last edge is too far away.
  longint line_cycle;  // cycle whose T the read returned
  real line_t;

  task automatic read_line();
    bit [63:0] value;
    longint done;
    host.read_t(value, done);
    line_cycle = done + read_delay;
    line_t = real'(value) / T_ONE;
  endtask

  // T of the old line in a cycle after that read
  function automatic real old_line_t(longint cycle, bit steered);
    return line_t + real'(cycle - line_cycle) * line_rate(steered);
  endfunction

  // EVENT FIFO
  typedef struct {
    bit [7:0]  code;
    bit [63:0] stamp;
    bit [31:0] data;
  } fifo_entry_t;
  fifo_entry_t entries[$];  // read at the last snapshot

  task automatic drain_events();
    bit [31:0] status;
    entries.delete();
    host.read(EVQ_STATUS, status);
    for (int n = 0; !status[8]; n++) begin
      bit [31:0] code, data;
      bit [63:0] stamp;
      if (n == EVENT_DRAIN_LIMIT) begin
        fail($sformatf("event FIFO not empty after %0d pops", n));
        break;
      end
      host.pop_event(code, stamp, data);
      $fdisplay(pps_fd, "# event 0x%02x chain %0d T %.4f data 0x%08x", code[7:0], code[9:8],
                real'(stamp) / T_ONE, data);
      if (!code[31]) fail($sformatf("EVQ_CODE 0x%08x without VALID", code));
      if (code[9:8] != 0) fail($sformatf("event 0x%02x names chain %0d", code[7:0], code[9:8]));
      entries.push_back('{code[7:0], stamp, data});
      host.read(EVQ_STATUS, status);
    end
  endtask

  // SEQUENCE
  // Expected loop state, kept by the testbench from the edge plan
  int k_first;  // edge of the first load
  int k_load;  // edge of the last load
  longint load_epoch;  // its epoch, samples
  real reference_t;  // T at the stamp of edge 0, the reference until the first load
  int loads;
  int missing_seen;  // expected counts at the last event drain
  int outliers_seen;
  int accepted;
  int outliers;
  int missing;
  int missing_run;  // missing edges in the current holdover
  int good_run;
  bit holdover;
  bit pps_missing;
  int since_holdover;
  real worst_error;
  real worst_settled;
  real worst_load_error;  // deviations at the load edges after the first
  real worst_load_stamp;
  real worst_loaded_event;
  bit [31:0] frozen_rate;

  // Expected stamp of edge k on the current time line
  function automatic real expected_time(int k);
    if (k_load < 0) return reference_t + real'(k) * PPS_PERIOD;
    return real'(load_epoch) + real'(k - k_load) * PPS_PERIOD;
  endfunction

  task automatic check_edge(int k, snapshot_t s);
    real t_read = real'(s.t) / T_ONE;
    longint read_cycle = s.done + read_delay;
    real t_error;
    real bound = BOUND + missing_run;
    real last_error = signed_t(64'(signed'(s.last_error)));
    real expect_last = 0.0;
    real loaded_t = 0.0;
    real t_at_stamp = t_read - real'(read_cycle - stamp_cycle(k)) * line_rate(1);
    bit settled;
    bit loaded = s.evt_status[1];

    if (k == 0) reference_t = t_read - real'(read_cycle - stamp_cycle(0));

    // Edge error. A load edge is evaluated on the time line that it leaves,
    // and edge 1 against the reference one second before it.
    if (!dropped[k] && k > 0) begin
      real t_stamp;
      t_stamp = load_at[k] ? old_line_t(stamp_cycle(k), k_load >= 0) : t_at_stamp;
      expect_last = t_stamp - expected_time(k);
      if (abs_real(last_error - expect_last) > STAMP_TOLERANCE)
        fail($sformatf(
             "edge %0d: TB_LAST_ERROR %.4f, T at the stamp cycle %0d minus target %.4f",
             k,
             last_error,
             stamp_cycle(
                 k
             ),
             expect_last
             ));
      if (load_at[k] && k > 1 && abs_real(last_error - expect_last) > worst_load_error)
        worst_load_error = abs_real(last_error - expect_last);
    end

    // epoch loads of the plan
    if (loaded && !load_at[k]) fail($sformatf("edge %0d: EPOCH_LOADED without a load due", k));
    if (!loaded && load_at[k])
      fail($sformatf("edge %0d: no EPOCH_LOADED, the edge takes epoch %0d", k, load_epoch_at[k]));
    if (load_at[k]) begin
      loaded_t = old_line_t(stamp_cycle(k) + LOADED_EVENT_DELAY, k_load >= 0);
      k_load = k;
      load_epoch = load_epoch_at[k];
      loads++;
      if (k_first < 0) k_first = k;

      // T of the stamp cycle is the loaded epoch
      if (abs_real(t_at_stamp - real'(load_epoch)) > STAMP_TOLERANCE)
        fail($sformatf(
             "edge %0d: T %.4f at the stamp cycle %0d of a load edge, loaded epoch %0d",
             k,
             t_at_stamp,
             stamp_cycle(
                 k
             ),
             load_epoch
             ));
      if (k > 1 && abs_real(t_at_stamp - real'(load_epoch)) > worst_load_stamp)
        worst_load_stamp = abs_real(t_at_stamp - real'(load_epoch));
    end
    t_error = t_read - ideal_t(read_cycle, k_load, load_epoch);
    settled = k_first >= 0 && k >= k_first + SETTLE_EDGES;

    // expected state after this edge
    if (dropped[k] && k_load >= 0) begin
      missing++;
      missing_run++;
      holdover = 1;
      pps_missing = 1;
      good_run = 0;
    end else if (!dropped[k]) begin
      accepted++;
      pps_missing = 0;
      if (holdover) begin
        good_run++;
        if (good_run >= GOOD_EDGES) begin
          holdover = 0;
          since_holdover = 0;
        end
      end
    end
    if (!holdover && since_holdover < 20) since_holdover++;
    if (!holdover && since_holdover >= 20) missing_run = 0;

    if (k_first >= 0 && k > k_first + 20 && abs_real(t_error) > worst_error)
      worst_error = abs_real(t_error);
    if (settled) begin
      if (abs_real(t_error) > worst_settled) worst_settled = abs_real(t_error);
      if (abs_real(t_error) > bound)
        fail($sformatf("edge %0d: T error %.3f samples, bound %.1f", k, t_error, bound));
      if (abs_real(last_error) > bound + 1.5)
        fail($sformatf("edge %0d: TB_LAST_ERROR %.3f samples", k, last_error));
    end

    // counts and flags
    if (s.pps_count != accepted)
      fail($sformatf("edge %0d: TB_PPS_COUNT %0d, accepted edges %0d", k, s.pps_count, accepted));
    if (s.missing != missing)
      fail($sformatf("edge %0d: TB_MISSING_COUNT %0d, missing edges %0d", k, s.missing, missing));
    if (s.outliers != outliers)
      fail($sformatf("edge %0d: TB_OUTLIER_COUNT %0d, outliers %0d", k, s.outliers, outliers));
    if (k_load >= 0) begin
      bit [2:0] expect_flags = {holdover, pps_missing, !holdover};
      if (s.tb_status[2:0] != expect_flags)
        fail($sformatf(
             "edge %0d: TB_STATUS %03b, expected holdover %0d, missing %0d, locked %0d",
             k,
             s.tb_status[2:0],
             holdover,
             pps_missing,
             !holdover
             ));
      if ({s.status[6:4]} != expect_flags)
        fail($sformatf("edge %0d: STATUS 0x%08x, time-base flags differ from TB_STATUS", k, s.status
             ));
    end
    if (s.err_status[1] != (dropped[k] && k_load >= 0))
      fail($sformatf("edge %0d: ERR_STATUS.PPS_MISSING %0d", k, s.err_status[1]));
    if (s.err_status[2]) fail($sformatf("edge %0d: ERR_STATUS.PPS_OUTLIER on a true edge", k));

    // rate frozen in holdover
    if (holdover && s.rate != frozen_rate)
      fail($sformatf(
           "edge %0d: TB_RATE_OFFSET %0d changed in holdover (%0d)",
           k,
           signed'(s.rate),
           signed'(frozen_rate)
           ));
    if (!holdover) frozen_rate = s.rate;

    if (event_check) check_events($sformatf("edge %0d", k), load_at[k], loaded_t);

    $fdisplay(pps_fd, "%0d %0d %0d %.4f %.4f %.4f %03b %0d %0d %0d %0d", k,
              dropped[k] ? -1 : stamp_cycle(k), s.done, t_read, t_error, last_error,
              s.tb_status[2:0], s.pps_count, s.outliers, s.missing, signed'(s.rate));
  endtask

  // Events read at a snapshot against the changes of the plan since the last
  // one; loaded_t is the expected EPOCH_LOADED stamp
  function automatic void check_events(string where, bit load, real loaded_t);
    expect_count(where, CODE_EPOCH_LOADED, "EPOCH_LOADED", int'(load));
    expect_count(where, CODE_PPS_MISSING, "PPS_MISSING", missing - missing_seen);
    expect_count(where, CODE_PPS_OUTLIER, "PPS_OUTLIER", outliers - outliers_seen);
    foreach (entries[n]) begin
      real stamp = real'(entries[n].stamp) / T_ONE;
      case (entries[n].code)
        CODE_PPS_MISSING:
        if (entries[n].data != 32'(missing))
          fail($sformatf(
               "%s: PPS_MISSING with data %0d, missing count %0d", where, entries[n].data, missing
               ));
        // Every outlier here is a glitch, evaluated and far outside the window
        CODE_PPS_OUTLIER:
        if (entries[n].data == 0) fail($sformatf("%s: PPS_OUTLIER with data zero", where));
        CODE_EPOCH_LOADED: begin
          if (entries[n].data != 0)
            fail($sformatf("%s: EPOCH_LOADED with data 0x%08x", where, entries[n].data));
          if (abs_real(stamp - loaded_t) > STAMP_TOLERANCE)
            fail($sformatf(
                 "%s: EPOCH_LOADED stamp %.4f, T of the old line %0d cycles after the stamp %.4f",
                 where,
                 stamp,
                 LOADED_EVENT_DELAY,
                 loaded_t
                 ));
          if (k_load > 1 && abs_real(stamp - loaded_t) > worst_loaded_event)
            worst_loaded_event = abs_real(stamp - loaded_t);
        end
        default:
        fail($sformatf("%s: event 0x%02x with the chain disabled", where, entries[n].code));
      endcase
    end
    missing_seen  = missing;
    outliers_seen = outliers;
  endfunction

  function automatic void expect_count(string where, bit [7:0] code, string name, int expected);
    int seen = 0;
    foreach (entries[n]) if (entries[n].code == code) seen++;
    if (seen != expected)
      fail($sformatf("%s: %0d %s events, expected %0d", where, seen, name, expected));
  endfunction

  // Commands of edge k that complete before the given offset from its stamp cycle
  int next_command;

  task automatic place_commands(int k, longint limit);
    while (next_command < commands.size() && commands[next_command].edge_index == k &&
           commands[next_command].offset < limit) begin
      place_load(commands[next_command]);
      next_command++;
    end
  endtask

  // A load command on its exact cycles, logged relative to the edge's stamp cycle
  task automatic place_load(load_command_t command);
    longint edge_cycle = stamp_cycle(command.edge_index);
    longint target = edge_cycle + command.offset;
    bit [63:0] value = 64'(command.epoch) << 16;
    bit [63:0] rewrite = 64'(command.rewrite_epoch) << 16;
    int writes = command.rewrite ? 5 : 3;
    longint done[5];
    string timing;

    // back to back, TB_CMD in the target cycle
    // The writes are spelled out, because a loop over a local array of register
    // names corrupts the heap of the Verilator model when the task resumes.
    host.wait_cycle(target - 6);
    host.write("TB_EPOCH_LO", TB_EPOCH_LO, value[31:0], done[0]);
    host.write("TB_EPOCH_HI", TB_EPOCH_HI, value[63:32], done[1]);
    host.write("TB_CMD", TB_CMD, 32'h1, done[2]);
    if (command.rewrite) begin
      host.write("TB_EPOCH_LO", TB_EPOCH_LO, rewrite[31:0], done[3]);
      host.write("TB_EPOCH_HI", TB_EPOCH_HI, rewrite[63:32], done[4]);
    end
    for (int n = 0; n < writes; n++)
      if (done[n] != target + 2 * (n - 2))
        fail($sformatf(
             "load command for edge %0d: write %0d completed in cycle %0d, placed for %0d",
             command.edge_index,
             n,
             done[n],
             target + 2 * (n - 2)
             ));

    timing = $sformatf(
        "edge %0d (stamp cycle %0d): TB_EPOCH %0d at %0d/%0d, LOAD_EPOCH at %0d",
        command.edge_index,
        edge_cycle,
        command.epoch,
        done[0] - edge_cycle,
        done[1] - edge_cycle,
        done[2] - edge_cycle
    );
    if (command.rewrite)
      timing = {
        timing,
        $sformatf(
            ", TB_EPOCH %0d at %0d/%0d",
            command.rewrite_epoch,
            done[3] - edge_cycle,
            done[4] - edge_cycle
        )
      };
    timing = {timing, $sformatf(", expected at edge %0d", command.take)};
    $display("load command %s", timing);
    $fdisplay(pps_fd, "# load command %s", timing);
  endtask

  task automatic check_glitch(int k);
    snapshot_t s;
    host.wait_cycle(longint'(pps_source.edge_cycle(k)) + PPS_PERIOD / 2 + CHECK_DELAY);
    snapshot(s);
    outliers++;
    good_run = 0;
    if (s.outliers != outliers)
      fail($sformatf(
           "glitch after edge %0d: TB_OUTLIER_COUNT %0d, expected %0d", k, s.outliers, outliers));
    if (!s.err_status[2])
      fail($sformatf("glitch after edge %0d: ERR_STATUS.PPS_OUTLIER not set", k));
    if (s.pps_count != accepted)
      fail($sformatf(
           "glitch after edge %0d: TB_PPS_COUNT %0d, accepted edges %0d", k, s.pps_count, accepted
           ));
    if (!holdover) frozen_rate = s.rate;
    if (event_check) check_events($sformatf("glitch after edge %0d", k), 0, 0.0);
    $fdisplay(pps_fd, "# glitch after edge %0d: outliers %0d", k, s.outliers);
  endtask

  initial begin
    bit [31:0] value;
    bit [31:0] drop_count;  // chain 0, for the status file
    bit [63:0] t0;
    snapshot_t s;
    bus.rst_n = 0;
    bus.cycle = -1;
    bus.sink_hold = 0;
    bus.mid_packet = 0;
    bus.busy = 0;
    bus.psel = 0;
    bus.penable = 0;
    bus.pwrite = 0;
    bus.paddr = 0;
    bus.pwdata = 0;
    bus.pstrb = 0;
    bus.pprot = 0;
    rx_tvalid = 0;
    rx_tdata = 0;
    failures = 0;
    started = 0;
    input_on = 1;
    foreach (driven[c]) driven[c] = 0;
    k_first = -1;
    k_load = -1;
    load_epoch = 0;
    reference_t = 0.0;
    line_cycle = 0;
    line_t = 0.0;
    loads = 0;
    missing_seen = 0;
    outliers_seen = 0;
    accepted = 0;
    outliers = 0;
    missing = 0;
    missing_run = 0;
    good_run = 0;
    holdover = 0;
    pps_missing = 0;
    since_holdover = 20;
    worst_error = 0.0;
    worst_settled = 0.0;
    worst_load_error = 0.0;
    worst_load_stamp = 0.0;
    worst_loaded_event = 0.0;
    build();
    load_epoch = epoch;

    repeat (16) @(posedge clk);
    bus.rst_n <= 1;
    bus.cycle <= 0;
    release_time = $realtime;
    started = 1;

    // T runs at exactly 1.0 per cycle until the first edge, which gives the
    // cycle that a TB_T_LO read returns
    host.transfer(0, TB_T_LO, 0, 4'h0, t0[31:0], value[0], s.done);
    host.read(TB_T_HI, t0[63:32]);
    read_delay = longint'(t0) / 65536 - s.done;
    if (t0[15:0] != 0) fail($sformatf("T 0x%016x before the first edge is not whole", t0));
    $display("TB_T_LO read completing in cycle %0d returns T of cycle %0d", s.done,
             s.done + read_delay);

    host.write_quiet("TB_KP", TB_KP, KP);
    host.write_quiet("TB_KI", TB_KI, KI);
    host.write_quiet("TB_PPS_WINDOW", TB_PPS_WINDOW, WINDOW);
    host.write_quiet("TB_GOOD_EDGES", TB_GOOD_EDGES, GOOD_EDGES);
    host.write64("TB_EPOCH", TB_EPOCH_LO, 64'(epoch) << 16);
    host.write_quiet("TB_CMD", TB_CMD, 32'h1);

    // commands of each edge around the T read before it
    next_command = 0;
    for (int k = 0; k < edges; k++) begin
      place_commands(k, -LINE_READ_LEAD);
      if (load_at[k]) begin
        host.wait_cycle(stamp_cycle(k) - LINE_READ_LEAD);
        read_line();
      end
      place_commands(k, CHECK_DELAY);
      host.wait_cycle(longint'(pps_source.edge_cycle(k)) + CHECK_DELAY);
      snapshot(s);
      check_edge(k, s);
      if (glitch_after[k]) check_glitch(k);
    end

    // final rate and input accounting
    if (abs_real(
            real'(signed'(s.rate)) / 1099511627776.0 - (1.0 / (1.0 + ppm * 1.0e-6) - 1.0)
        ) > RATE_BOUND)
      fail($sformatf("TB_RATE_OFFSET %0d, clock error %.2f ppm", signed'(s.rate), ppm));
    input_on = 0;
    repeat (64) @(posedge clk);
    drop_count = 0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      host.read(IN_DROP_COUNT, value, c);
      if (value != driven[c])
        fail($sformatf(
             "IN_DROP_COUNT %0d, samples driven to the disabled chain %0d: %0d", value, c, driven[c]
             ));
      if (c == 0) drop_count = value;
      else $fdisplay(status_fd, "IN_DROP_COUNT_CHAIN%0d %0d", c, value);
    end
    if (event_check) begin
      bit [31:0] dropped_events;
      host.read(EVQ_DROP_COUNT, dropped_events);
      if (dropped_events != 0) fail($sformatf("EVQ_DROP_COUNT %0d", dropped_events));
    end
    $fdisplay(status_fd, "TB_STATUS %0d", s.tb_status);
    $fdisplay(status_fd, "TB_PPS_COUNT %0d", s.pps_count);
    $fdisplay(status_fd, "TB_OUTLIER_COUNT %0d", s.outliers);
    $fdisplay(status_fd, "TB_MISSING_COUNT %0d", s.missing);
    $fdisplay(status_fd, "TB_LAST_ERROR %0d", signed'(s.last_error));
    $fdisplay(status_fd, "TB_RATE_OFFSET %0d", signed'(s.rate));
    $fdisplay(status_fd, "IN_DROP_COUNT %0d", drop_count);
    $fdisplay(status_fd, "TB_WORST_T_ERROR %.4f", worst_error);
    $fdisplay(status_fd, "TB_WORST_SETTLED_T_ERROR %.4f", worst_settled);
    $fdisplay(status_fd, "TB_CYCLES %0d", bus.cycle);
    failures += host.errors;
    $display(
        "edges %0d, %0d loads, the last at edge %0d, worst T error %.3f after 20 edges, %.3f after %0d",
        edges, loads, k_load, worst_error, worst_settled, SETTLE_EDGES);
    if (loads > 1)
      $display(
          "load edges after the first: worst deviation %.4f of TB_LAST_ERROR, %.4f of T at the stamp, %.4f of the EPOCH_LOADED stamp",
          worst_load_error,
          worst_load_stamp,
          worst_loaded_event
      );
    if (failures == 0) $display("PASS tb_top_pps %s", dir);
    else $error("FAIL tb_top_pps %s: %0d failures", dir, failures);
    $fclose(regs_fd);
    $fclose(eph_fd);
    $fclose(status_fd);
    $fclose(pps_fd);
    $finish;
  end

  // PORT RULES
  a_apb_known :
  assert property (@(posedge clk) disable iff (!bus.rst_n) !$isunknown(bus.pready))
  else fail("PREADY unknown");

  a_no_llr :
  assert property (@(posedge clk) disable iff (!bus.rst_n) llr_tvalid === 1'b0)
  else fail("LLR TVALID with the chain disabled");

endmodule
