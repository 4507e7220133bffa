// Top-level testbench: satellite channel, host, PPS, stalling LLR sink and scoreboards.
`timescale 1ps / 1ps
module tb_top;
  import tb_top_pkg::*;
  import tb_top_host_pkg::*;

  localparam int PERIOD_PS = 2500;
  localparam longint MIN_LEAD = 65536;
  localparam longint SEGMENT_LEAD = 70000;  // first segment start after a reset release
  localparam longint DRAIN = 40000;  // cycles after the last frame for the pipeline

  // CLOCK AND PORTS
  logic clk = 0;
  always #(PERIOD_PS / 2) clk = ~clk;

  tb_host_if bus (.clk(clk));

  logic pps;
  logic rx_tvalid;
  logic [31:0] rx_tdata;
  logic llr_tvalid;
  logic llr_tready;
  logic [47:0] llr_tdata;
  logic llr_tlast;
  logic [31:0] llr_tuser;
  logic irq;
  logic obs_valid;
  logic [31:0] obs_data;
  logic [11:0] obs_bin;
  logic [23:0] obs_tag;

  // Documented streams between the units, read for the logs
  cup_pkg::slot_t probe_slot;
  cup_pkg::eslot_t probe_eph;
  cup_pkg::eslot_t probe_derot;
  cup_pkg::txs_t probe_txs;
  logic [2:0] probe_mode;
  cup_pkg::loop_corr_t probe_corr;
  cup_pkg::tstamp_t probe_preamble_t;
  assign probe_corr = dut.u_derot.i_loop;
  assign probe_preamble_t = dut.preamble_t;
  assign probe_slot = dut.slot;
  assign probe_eph = dut.eph_eslot;
  assign probe_derot = dut.derot_eslot;
  assign probe_txs = dut.txs;
  assign probe_mode = dut.mode;

  // A steering build runs the time base on the shortened second of the PPS tests
`ifdef TB_STEER
  localparam int unsigned STEER_PPS_PERIOD = 200_000;
  `define TB_TOP_PARAMS .PPS_PERIOD(STEER_PPS_PERIOD), .ACQ_WINDOW(40), .KP_SHIFT(13), .KI_SHIFT(19), .FREQ_SHIFT(9)
`else
  `define TB_TOP_PARAMS
`endif

  cup_rx_top #(`TB_TOP_PARAMS) dut (
      .i_clk        (clk),
      .i_rst_n      (bus.rst_n),
      .i_pps        (pps),
      .i_rx_tvalid  (rx_tvalid),
      .i_rx_tdata   (rx_tdata),
      .o_llr_tvalid (llr_tvalid),
      .i_llr_tready (llr_tready),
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
      .o_obs_tag    (obs_tag)
  );

  // CASE AND MODELS
  string dir;
  tb_case cfg;
  tb_orbit orbit;
  tb_channel channel;
  tb_ephem_fit fit;
  tb_stall_profile sink;
  tb_pps_source pps_source;
  tb_llr_board board;
  tb_host host;
  tb_rng gap_rng;

  int in_fd, llr_fd, obs_fd, regs_fd, eph_fd, truth_fd, status_fd;
  int frames;
  real carrier_hz;
  longint tx_epoch;
  longint end_cycle;
  real gap_chance;
  bit strict;
  int failures;

  // LOGS OF THE LOOPS, METRICS, WINDOWS, SWITCHES AND EVENTS
  int loop_fd, met_fd, win_fd, slot_fd, sw_fd, evq_fd, targets_fd, corr_fd, acq_fd, skips_fd;
  bit poll_on;
  bit window_check;
  bit log_input;
  bit poll_hold;  // a timed host sequence owns the bus
  bit poll_busy;
  bit poll_due;
  longint last_poll;
  int settle_symbols;
  real tl_corr_samples;  // last TL_CORR read
  bit [31:0] met_last;
  int run_frames;
  tb_ephem_fit fit_first;  // first satellite

  // T of every input cycle, from the ingest slots
  localparam int T_RING = 65536;
  longint unsigned t_ring[T_RING];
  longint t_ring_last;
  int ingest_latency;
  bit [32:0] driven[16];
  longint unsigned slot_t_last;
  longint slot_cycle_last;
  longint slot_logged;
  longint steer_steps;  // cycles whose T step is not exactly one sample
  longint steer_first;

  // receiver mode seen at the top
  int mode_now;
  longint tracking_since;  // entry into SYNC or TRACK from another mode
  bit saw_holdover;

  // figures of the targets
  real cfo_error[$];
  real delay_error[$];
  real arrival_error[$];
  int track_polls;
  real window_margin;
  int windows_checked;
  int windows_outside;

  // events popped from the event FIFO
  longint event_cycle[$];
  int event_code[$];
  bit [31:0] event_data[$];

  // NCO phase from the derotator's input and output
  localparam real PHASE_STEP_LIMIT = 0.002;  // cycles
  cup_pkg::cplx16_t phase_input[64];
  longint unsigned phase_input_t[64];
  longint unsigned phase_last_t;
  real phase_last;
  bit phase_valid;
  int phase_steps;
  int phase_slots;
  real phase_step_max;

  // switches and channel states
  tb_switch_item switches[$];
  tb_orbit orbit_second;
  tb_ephem_fit fit_second;
  int switch_pending;  // next item whose apply cycle the host has not passed

  // TICK STATE
  bit release_request;
  bit started;
  bit was_running;  // i_rst_n was high in the cycle before
  longint cycle_now;
  bit input_on;
  realtime release_time;

  // Effective CTRL per cycle: a write completing in cycle n acts from n + 1
  longint ctrl_from[$];
  bit [31:0] ctrl_value[$];
  bit [31:0] ctrl_now;
  bit [31:0] ctrl_before;
  longint enable_edge;  // last cycle in which ENABLE changed

  // expected ingest counters
  longint expect_drop, expect_gap, expect_fullscale, drop_slack, gap_slack;
  longint first_dp_cycle;  // first cycle after the last datapath reset

  // reset test observations
  longint first_block_cycle;  // first cycle after the last block reset
  longint quiet_from, quiet_to;  // input held invalid in these cycles
  bit llr_after_dp_reset;
  bit packet_open_after_dp;
  bit first_cycle_seen;

  // CONFIGURATION OF THE CASE
  function automatic void build();
    string text;
    real   ppm;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=<run folder> is required");
    cfg = new();
    if (!cfg.load({dir, "/case.cfg"})) $fatal(1, "cannot read %s/case.cfg", dir);
    frames = int'(cfg.whole("frames", 2));
    carrier_hz = (cfg.text("carrier", "ka") == "ku") ? 12.0e9 : 20.0e9;
    tx_epoch = cfg.whole("tx_epoch", 0);
    ppm = cfg.number("clock_ppm", 0.0);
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
    channel = new(orbit, carrier_hz, real'(tx_epoch), ppm, 64'(cfg.whole("seed", 1)) + 101);
    if (!channel.load_tx({dir, "/tx.txt"})) $fatal(1, "cannot read %s/tx.txt", dir);
    channel.set_taps(cfg.text("taps", "0:0:0"));
    if (cfg.has_value("taps_first_path"))
      channel.links[0].set_first_path(cfg.number("taps_first_path", 0.0));
    channel.set_blockage(cfg.text("blockage", ""));
    channel.set_impairments(cfg.number("snr_db", 0.0), cfg.has_value("snr_db"), cfg.number(
                            "phase_noise_hz", 0.0));
    fit = new(
        orbit,
        carrier_hz,
        cfg.number(
            "eph_doppler_err_hz", 0.0
        ),
        cfg.number(
            "eph_delay_err_samples", 0.0
        ),
        cfg.text(
            "eph_rate", "on"
        ) != "off"
    );
    fit.delay_rate_error = cfg.number("eph_delay_rate_err_ppm", 0.0) * 1.0e-6;
    sink = new(cfg.text("sink", "none"), 64'(cfg.whole("seed", 1)) + 202);
    if (!sink.known()) $fatal(1, "unknown sink profile %s", sink.name);
    pps_source = new(
        cfg.number(
            "pps_first", 100000.0
        ),
        cfg.number(
            "pps_period", 400.0e6
        ),
        cfg.number(
            "pps_jitter_ns", 0.0
        ),
        ppm,
        cfg.text(
            "pps_drop", ""
        ),
        cfg.number(
            "pps_drop_chance", 0.0
        ),
        64'(cfg.whole(
            "seed", 1
        )) + 303
    );
`ifdef TB_STEER
    if (cfg.text("pps", "off") == "on" && cfg.number("pps_period", 0.0) != real'(STEER_PPS_PERIOD))
      $fatal(1, "pps_period must be %0d in the steering build", STEER_PPS_PERIOD);
`endif
    gap_rng = new(64'(cfg.whole("seed", 1)) + 404);
    gap_chance = cfg.number("gap_chance", 0.0);
    strict = !cfg.is_set("resets");
    board = new(cfg, strict);
    fit_first = fit;
    channel.tx_repeat = cfg.text("tx_repeat", "off") == "on";
    run_frames = int'(cfg.whole("run_frames", frames));
    if (run_frames != frames) begin
      frames = run_frames;
      board.frames = run_frames;
    end
    poll_on = cfg.text("poll", (cfg.text("acq_bypass", "on") == "off" || cfg.is_set("switches")) ?
                       "on" : "off") == "on";
    window_check = cfg.text("window_check", "off") == "on";
    log_input = cfg.text("log_input", "on") == "on";
    settle_symbols = int'(cfg.whole("settle_symbols", 32));
    plan_switches();
    end_cycle = longint'(channel.arrival_cycle(real'(frames) * FRAME_SAMPLES)) + DRAIN;
    if (cfg.is_set("cycles")) end_cycle = cfg.whole("cycles", end_cycle);

    in_fd = $fopen({dir, "/in.txt"}, "w");
    loop_fd = $fopen({dir, "/loop.txt"}, "w");
    met_fd = $fopen({dir, "/met.txt"}, "w");
    win_fd = $fopen({dir, "/win.txt"}, "w");
    slot_fd = $fopen({dir, "/slot_t.txt"}, "w");
    sw_fd = $fopen({dir, "/sw.txt"}, "w");
    evq_fd = $fopen({dir, "/evq.txt"}, "w");
    targets_fd = $fopen({dir, "/targets.txt"}, "w");
    corr_fd = $fopen({dir, "/corr.txt"}, "w");
    acq_fd = $fopen({dir, "/acq.txt"}, "w");
    skips_fd = $fopen({dir, "/skips.txt"}, "w");
    llr_fd = $fopen({dir, "/llr.txt"}, "w");
    obs_fd = $fopen({dir, "/obs.txt"}, "w");
    regs_fd = $fopen({dir, "/regs.txt"}, "w");
    eph_fd = $fopen({dir, "/eph.txt"}, "w");
    truth_fd = $fopen({dir, "/truth.txt"}, "w");
    status_fd = $fopen({dir, "/status.txt"}, "w");
    host = new(bus, regs_fd, eph_fd);
    $display("case %s: %0d frames, carrier %.0f GHz, elevation %.2f deg, %0d TX samples", dir,
             frames, carrier_hz / 1.0e9, orbit.elevation_deg(0.0), channel.tx_length);
    $display("first frame arrives at cycle %.1f, run ends at cycle %0d", channel.arrival_cycle(0.0
             ), end_cycle);
  endfunction

  // Truth per frame, in T of the first reset release
  function automatic void write_truth();
    for (int f = 0; f < frames; f++) begin
      real m = real'(f) * FRAME_SAMPLES;
      int link = channel.link_of(m);
      tb_link path = channel.links[link];
      real arrival = channel.arrival_via(link, m);
      real seconds = channel.true_samples(arrival) / SAMPLE_RATE;
      longint epoch = longint'(path.tx_epoch);
      $fdisplay(truth_fd, "%0d %0d %0d %.3f %.6f %.3f %0d", f, (epoch + longint'(m)) * 65536,
                round_long(arrival * T_ONE), path.orbit.doppler_hz(seconds, carrier_hz),
                arrival - epoch - m, path.orbit.doppler_rate_hz_s(seconds, carrier_hz), link);
    end

    // The case must place the Doppler zero crossing inside the preamble it names
    if (cfg.is_set("doppler_zero_frame")) begin
      int f = int'(cfg.whole("doppler_zero_frame", 0));
      real first = channel.true_samples(channel.arrival_cycle(real'(f) * FRAME_SAMPLES));
      real last = channel.true_samples(
          channel.arrival_cycle(real'(f) * FRAME_SAMPLES + SYMBOL_SAMPLES - 1)
      );
      real doppler_first = orbit.doppler_hz(first / SAMPLE_RATE, carrier_hz);
      real doppler_last = orbit.doppler_hz(last / SAMPLE_RATE, carrier_hz);
      real rate = orbit.doppler_rate_hz_s(first / SAMPLE_RATE, carrier_hz);
      $display("frame %0d preamble: Doppler %.4f Hz to %.4f Hz, rate %.1f Hz/s", f, doppler_first,
               doppler_last, rate);
      if (doppler_first * doppler_last > 0.0 || abs_real(rate) < 6000.0)
        fail($sformatf("no Doppler zero crossing at peak rate in the preamble of frame %0d", f));
    end
  endfunction

  // RESET
  // The first release and the block resets come from different processes,
  // each with a variable of its own, so the reset has a single driver.
  logic rst_released = 1'b0;
  logic rst_block = 1'b0;

  assign bus.rst_n = rst_released && !rst_block;

  // TICK
  // One process owns the per-cycle work, so the order inside a cycle is fixed:
  // monitors see the cycle that just ended, then drivers set the next one.
  always @(posedge clk) begin
    if (started) begin
      monitor(cycle_now);
      cycle_now++;
    end else if (release_request) begin
      started = 1;
      cycle_now = 0;
      release_time = $realtime;
      rst_released <= 1;
    end
    if (started) begin
      bus.cycle <= cycle_now;
      drive(cycle_now);
    end
  end

  task automatic drive(longint cycle);
    shortint sample_i, sample_q;
    bit valid;
    channel.receive(sample_i, sample_q);
    valid = input_on && !(gap_chance > 0.0 && gap_rng.uniform() < gap_chance);
    if (cycle >= quiet_from && cycle <= quiet_to) valid = 0;
    if (cycle == first_dp_cycle || cycle == first_block_cycle) valid = input_on;
    rx_tvalid <= valid;
    rx_tdata  <= valid ? {sample_q, sample_i} : 32'h0;
    driven[cycle%16] = {valid, valid ? {sample_q, sample_i} : 32'h0};
    if (log_input) begin
      if (valid) $fdisplay(in_fd, "%0d 1 %0d %0d", cycle, sample_i, sample_q);
      else $fdisplay(in_fd, "%0d 0 0 0", cycle);
    end
    llr_tready <= (sink.next_ready() || cycle == first_dp_cycle || cycle == first_block_cycle) &&
        !bus.sink_hold && !sink_held(
        cycle
    );
  endtask

  // Everything below reads the values of the cycle that just ended
  task automatic monitor(longint cycle);
    bit accepting;
    bit dp_active;
    ctrl_before = ctrl_now;
    while (ctrl_from.size() > 0 && ctrl_from[0] <= cycle) begin
      void'(ctrl_from.pop_front());
      ctrl_now = ctrl_value.pop_front();
    end
    if (!bus.rst_n) ctrl_now = 0;
    if (ctrl_now[0] != ctrl_before[0]) enable_edge = cycle;
    dp_active = ctrl_now[1] || ctrl_before[1];
    accepting = bus.rst_n && ctrl_now[0] && !dp_active;

    // ingest counters
    if (!bus.rst_n) begin
      expect_drop = 0;
      expect_gap = 0;
      expect_fullscale = 0;
      drop_slack = 0;
      gap_slack = 0;
    end else begin
      bit near_enable = cycle - enable_edge <= 2;
      if (rx_tvalid && !accepting) expect_drop++;
      if (!rx_tvalid && accepting) expect_gap++;
      if (near_enable && rx_tvalid) drop_slack++;
      if (near_enable && !rx_tvalid) gap_slack++;
      if (rx_tvalid && (rx_tdata[15:0] == 16'h8000 || rx_tdata[15:0] == 16'h7FFF ||
                        rx_tdata[31:16] == 16'h8000 || rx_tdata[31:16] == 16'h7FFF))
        expect_fullscale++;
    end

    // ports inside the block reset, low from its first clock edge on
    if (!bus.rst_n) begin
      if (!was_running && llr_tvalid !== 1'b0)
        fail($sformatf("cycle %0d: LLR TVALID %b in reset", cycle, llr_tvalid));
      if (bus.pready !== 1'b0) fail($sformatf("cycle %0d: PREADY %b in reset", cycle, bus.pready));
      if (!was_running && irq !== 1'b0) fail($sformatf("cycle %0d: IRQ %b in reset", cycle, irq));
      was_running = 0;
      phase_valid = 0;
      if (board.in_packet) board.block_reset();
      bus.mid_packet <= 0;
      return;
    end
    was_running = 1;
    if (!accepting) phase_valid = 0;
    watch_slot(cycle);
    watch_ephemeris(cycle);
    watch_mode(cycle);
    watch_windows(cycle);
    watch_corrections(cycle);
    watch_phase(cycle);

    // first cycle after a reset: APB setup phase, input sample, LLR handshake
    if (cycle == first_dp_cycle || cycle == first_block_cycle) begin
      string kind = (cycle == first_dp_cycle) ? "datapath" : "block";
      first_cycle_seen = 1;
      if (!(bus.psel && !bus.penable))
        fail($sformatf(
             "cycle %0d: no APB setup phase in the first cycle after the %s reset", cycle, kind));
      if (rx_tvalid !== 1'b1)
        fail($sformatf(
             "cycle %0d: no input sample in the first cycle after the %s reset", cycle, kind));
      if (llr_tready !== 1'b1)
        fail($sformatf("cycle %0d: TREADY low in the first cycle after the %s reset", cycle, kind));
      if (cycle == first_dp_cycle) packet_open_after_dp = board.in_packet;
      if (cycle == first_block_cycle && llr_tvalid !== 1'b0)
        fail($sformatf("cycle %0d: LLR TVALID in the first cycle after the block reset", cycle));
    end

    // LLR output
    if ($isunknown(llr_tvalid)) fail($sformatf("cycle %0d: LLR TVALID unknown", cycle));
    if (llr_tvalid && !board.in_packet && dp_active)
      fail($sformatf(
           "cycle %0d: a new LLR packet starts while the datapath reset is in effect", cycle));
    if (llr_tvalid && llr_tready) begin
      if (cycle == first_dp_cycle) llr_after_dp_reset = 1;
      $fdisplay(llr_fd, "%0d %012x %08x %0d", cycle, llr_tdata, llr_tuser, llr_tlast);
      board.accept(cycle, llr_tdata, llr_tuser, llr_tlast);
      bus.mid_packet <= board.in_packet;
    end
    if (obs_valid === 1'b1)
      $fdisplay(obs_fd, "%0d %08x %0d %06x", cycle, obs_data, obs_bin, obs_tag);
    if (cycle > end_cycle + 400000) $fatal(1, "watchdog: cycle %0d", cycle);
  endtask

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
  endfunction

  // PPS SOURCE
  initial begin
    pps = 0;
    wait (started);
    if (cfg.text("pps", "off") == "on") begin
      for (int k = 0; k < 1000000; k++) begin
        real edge_ps;
        edge_ps = pps_source.edge_time_ps(k);
        if (edge_ps < 0.0) continue;
        if (release_time + edge_ps > $realtime) #(release_time + edge_ps - $realtime);
        pps = 1;
        #(PERIOD_PS * 40);
        pps = 0;
      end
    end
  end

  // AXI4-STREAM RULES
  a_llr_stable :
  assert property (@(posedge clk) disable iff (!bus.rst_n)
      llr_tvalid && !llr_tready |=> llr_tvalid && $stable(
      llr_tdata
  ) && $stable(
      llr_tlast
  ) && $stable(
      llr_tuser
  ))
  else fail("LLR beat changed or withdrawn before TREADY");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!bus.rst_n) !$isunknown(bus.pready))
  else fail("PREADY unknown");

  a_obs_known :
  assert property (@(posedge clk) disable iff (!bus.rst_n) !$isunknown(obs_valid))
  else fail("trace valid unknown");

  // SWITCH PLAN
  function automatic void split_text(string text, byte separator, ref string items[$]);
    int start = 0;
    items.delete();
    for (int k = 0; k <= text.len(); k++)
    if (k == text.len() || text[k] == separator) begin
      items.push_back((k > start) ? text.substr(start, k - 1) : "");
      start = k + 1;
    end
  endfunction

  // A cycle, or F/S/K: the arrival cycle of sample K of symbol S of frame F
  function automatic longint parse_time(string text);
    string parts[$];
    split_text(text, "/", parts);
    if (parts.size() == 3)
      return round_long(
          channel.arrival_cycle(
              real'(to_long(
                  parts[0]
              )) * FRAME_SAMPLES + real'(to_long(
                  parts[1]
              )) * SYMBOL_SAMPLES + real'(to_long(
                  parts[2])))
      );
    return to_long(text);
  endfunction

  // Entries still armed when an ARM completes in cycle now
  function automatic int armed_at(longint now, longint at, output bit conflict);
    int count = 0;
    conflict = 0;
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      bit gone = item.expected == "reject" || item.arm_cycle >= now || item.at <= now;
      if (item.action != "apply" && item.undo_cycle < now) gone = 1;
      foreach (switches[j])
      if (switches[j].action == "clear" && switches[j].expected != "reject" &&
          switches[j].undo_cycle < now && switches[j].undo_cycle > item.arm_cycle)
        gone = 1;
      if (gone) continue;
      count++;
      if (item.at - at < FRAME_SAMPLES && at - item.at < FRAME_SAMPLES) conflict = 1;
    end
    return count;
  endfunction

  // Items kind:time:lead:action, their expected outcome and the channel links they start
  function automatic void plan_switches();
    string items[$];
    string fields[$];
    tb_switch_item applied[$];
    split_list(cfg.text("switches", ""), items);
    orbit_second = new(
        cfg.number(
            "sat2_alt_km", 550.0
        ),
        cfg.number(
            "sat2_offset_km", 0.0
        ),
        cfg.number(
            "sat2_pass_time_s", 0.0
        )
    );
    fit_second = new(
        orbit_second,
        carrier_hz,
        cfg.number(
            "eph_doppler_err_hz", 0.0
        ),
        cfg.number(
            "eph_delay_err_samples", 0.0
        ),
        cfg.text(
            "eph_rate", "on"
        ) != "off"
    );
    foreach (items[n]) begin
      tb_switch_item item;
      split_text(items[n], ":", fields);
      while (fields.size() < 5) fields.push_back("");
      if (fields[0] != "beam" && fields[0] != "sat") $fatal(1, "bad switch item %s", items[n]);
      item = new(
          fields[0],
          (fields[3] == "") ? "apply" : fields[3],
          parse_time(
              fields[1]
          ),
          (fields[2] == "") ? 200000 : to_long(
              fields[2]
          )
      );
      if (item.action != "apply" && item.action != "cancel" && item.action != "clear")
        $fatal(1, "bad switch action %s", item.action);
      if (fields.size() > 4 && fields[4] != "") item.undo_cycle = parse_time(fields[4]);
      // keep the list in ARM order
      begin
        int place = switches.size();
        while (place > 0 && switches[place-1].arm_cycle > item.arm_cycle) place--;
        switches.insert(place, item);
      end
    end

    // expected outcome of every ARM, in ARM order
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      bit conflict;
      int count = armed_at(item.arm_cycle, item.at, conflict);
      if (item.lead < MIN_LEAD) item.reason[0] = 1;
      if (count >= 4) item.reason[2] = 1;
      else if (conflict) item.reason[1] = 1;
      if (item.reason != 0) item.expected = "reject";
      else if (item.action != "apply") item.expected = item.action;
    end
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      if (item.expected != "apply") continue;
      foreach (switches[j])
      if (switches[j].action == "clear" && switches[j].expected == "clear" &&
          switches[j].undo_cycle > item.arm_cycle && switches[j].undo_cycle < item.at)
        item.expected = "clear";
    end

    // configuration words and channel links, in apply order
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      if (item.kind == "sat") begin
        item.config_word = SW_SATELLITE;
        item.epoch_cycle = cfg.whole("sat2_tx_epoch", tx_epoch);
        if (cfg.is_set("sat2_tx_epoch")) item.config_word |= SW_NEW_EPOCH;
        if (cfg.is_set("sat2_zc_root"))
          item.config_word |= SW_NEW_ROOT | (32'(cfg.whole("sat2_zc_root", 1)) << 16);
      end else begin
        item.epoch_cycle = tx_epoch;
        if (cfg.is_set("beam_zc_root"))
          item.config_word |= SW_NEW_ROOT | (32'(cfg.whole("beam_zc_root", 1)) << 16);
      end
      if (item.expected == "apply") begin
        int place = applied.size();
        while (place > 0 && applied[place-1].at > item.at) place--;
        applied.insert(place, item);
      end
    end
    foreach (applied[n]) begin
      tb_link last = channel.links[channel.links.size()-1];
      string first_path_key;
      if (applied[n].kind == "sat")
        channel.add_link(orbit_second, real'(applied[n].epoch_cycle), cfg.text(
                         "sat2_taps", cfg.text("taps", "0:0:0")), applied[n].at);
      else
        channel.add_link(last.orbit, last.tx_epoch, cfg.text("beam_taps", "0:0:90,30:-6:200"),
                         applied[n].at);
      first_path_key = (applied[n].kind == "sat") ? "sat2_taps_first_path" : "beam_taps_first_path";
      if (cfg.has_value(first_path_key))
        channel.links[channel.links.size()-1].set_first_path(cfg.number(first_path_key, 0.0));
      applied[n].link = channel.links.size() - 1;
    end
    switch_pending = 0;
  endfunction

  function automatic void log_switch_plan();
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      $display("switch %0d: %s at cycle %0d, ARM %0d samples ahead, %s, expected %s", n, item.kind,
               item.at, item.lead, item.action, item.expected);
      if (item.link >= 0) $fdisplay(sw_fd, "channel %0d %0d", item.at, item.link);
    end
  endfunction

  // PROBES
  // T of an input cycle: exact on the nominal time base, else from the slots seen
  function automatic real t_of(real cycle);
    longint base;
    if (cfg.text("pps", "off") != "on" || ingest_latency < 0)
      return (cycle - real'(host.origin)) * T_ONE;
    base = longint'($floor(cycle));
    if (base >= t_ring_last - T_RING + 2 && base < t_ring_last)
      return real'(t_ring[base%T_RING]) + (cycle - real'(base)) * real'(
          t_ring[(base+1)%T_RING] - t_ring[base%T_RING]);
    return real'(t_ring[t_ring_last%T_RING]) + (cycle - real'(t_ring_last)) * T_ONE;
  endfunction

  // Delay the resampler needs so that TX index m is read at its first path
  function automatic real truth_delay(int link, real m);
    real arrival = channel.arrival_via(link, m);
    return t_of(arrival) / T_ONE - (channel.links[link].tx_epoch - real'(host.origin)) - m;
  endfunction

  function automatic int link_now(longint cycle);
    return channel.link_index(real'(cycle));
  endfunction

  // Ingest slot: latency, T per input cycle, T log and switch marks
  function automatic void watch_slot(longint cycle);
    longint input_cycle;
    if (!probe_slot.valid) return;
    if (ingest_latency < 0 && !probe_slot.gap && probe_slot.data != 0) begin
      for (int lag = 0; lag < 12; lag++) begin
        bit [32:0] word = driven[(cycle-lag)%16];
        if (word[32] && word[31:0] == probe_slot.data) begin
          ingest_latency = lag;
          break;
        end
      end
    end
    if (ingest_latency < 0) return;
    input_cycle = cycle - ingest_latency;
    t_ring[input_cycle%T_RING] = probe_slot.t;
    t_ring_last = input_cycle;

    if (slot_cycle_last == input_cycle - 1 && probe_slot.t - slot_t_last != 65536) begin
      if (steer_steps == 0) steer_first = input_cycle;
      steer_steps++;
    end
    foreach (switches[n])
    if (switches[n].due_cycle < 0 && probe_slot.t >= 64'(host.host_t(switches[n].at)) << 16)
      switches[n].due_cycle = input_cycle;

    // every 256 cycles and around every step of T
    if (slot_cycle_last == input_cycle - 1 && (probe_slot.t - slot_t_last > 65538 ||
                                               probe_slot.t - slot_t_last < 65534)) begin
      if (slot_logged != slot_cycle_last)
        $fdisplay(slot_fd, "%0d %0d", slot_cycle_last, slot_t_last);
      $fdisplay(slot_fd, "%0d %0d", input_cycle, probe_slot.t);
      slot_logged = input_cycle;
    end else if (input_cycle % 256 == 0) begin
      $fdisplay(slot_fd, "%0d %0d", input_cycle, probe_slot.t);
      slot_logged = input_cycle;
    end

    if (probe_slot.sw) begin
      bit matched = 0;
      $fdisplay(sw_fd, "mark %0d %0d", input_cycle, probe_slot.t);
      foreach (switches[n]) begin
        longint unsigned sw_t = 64'(host.host_t(switches[n].at)) << 16;
        if (probe_slot.t >= sw_t && (slot_cycle_last != input_cycle - 1 || slot_t_last < sw_t))
        begin
          matched = 1;
          switches[n].marks++;
          switches[n].mark_cycle = input_cycle;
          if (switches[n].expected != "apply")
            fail($sformatf(
                 "cycle %0d: switch %0d (%s) marked a slot", input_cycle, n, switches[n].expected));
        end
      end
      if (!matched)
        fail($sformatf(
             "cycle %0d: slot T %0d flagged as a switch that no armed entry commands",
             input_cycle,
             probe_slot.t
             ));
    end
    slot_t_last = probe_slot.t;
    slot_cycle_last = input_cycle;
  endfunction

  // Ephemeris stream: the step of FCW and delay where a switch time passes
  cup_pkg::eslot_t eph_last;
  function automatic void watch_ephemeris(longint cycle);
    if (!probe_eph.slot.valid) return;
    if (probe_eph.slot.sw)
      $fdisplay(
          sw_fd,
          "eph %0d %0d %0d %0d %0d",
          cycle,
          longint'(eph_last.fcw),
          longint'(probe_eph.fcw),
          longint'(eph_last.delay),
          longint'(probe_eph.delay)
      );
    foreach (switches[n]) begin
      longint unsigned sw_t = 64'(host.host_t(switches[n].at)) << 16;
      if (!switches[n].step_seen && eph_last.slot.valid && probe_eph.slot.t >= sw_t &&
          eph_last.slot.t < sw_t) begin
        switches[n].step_seen = 1;
        switches[n].fcw_step = longint'(probe_eph.fcw) - longint'(eph_last.fcw);
        switches[n].fcw_at = longint'(probe_eph.fcw);
        switches[n].delay_at = longint'(probe_eph.delay);
      end
    end
    eph_last = probe_eph;
  endfunction

  // Resampler stream: the FFT window of every symbol against the channel
  longint txs_cycle_last;
  int txs_sample_last;
  int boundary_skips;
  int boundary_omits;
  function automatic void watch_windows(longint cycle);
    int frame, symbol, backoff, link;
    real m, block_delay, truth, offset, early, late;
    bit ok;
    if (!probe_txs.valid) return;

    // a bubble between the last sample of a symbol and the first of the next,
    // or the first sample of a symbol omitted
    if (txs_sample_last == 4607 && probe_txs.sample == 0 && cycle - txs_cycle_last > 1 &&
        !probe_txs.disc) begin
      boundary_skips++;
      $display("cycle %0d: resampler skip between symbols, before frame %0d symbol %0d", cycle,
               probe_txs.tag.frame, probe_txs.tag.symbol);
    end
    if (txs_sample_last == 4607 && probe_txs.sample == 1 && !probe_txs.disc) begin
      boundary_omits++;
      $display("cycle %0d: sample 0 of frame %0d symbol %0d omitted", cycle, probe_txs.tag.frame,
               probe_txs.tag.symbol);
    end
    if (txs_sample_last >= 0 && cycle - txs_cycle_last > 1)
      $fdisplay(
          skips_fd,
          "%0d skip %0d %0d %0d",
          cycle,
          probe_txs.tag.frame,
          probe_txs.tag.symbol,
          probe_txs.sample
      );
    else if (txs_sample_last >= 0 && int'(probe_txs.sample) != (txs_sample_last + 1) % 4608)
      $fdisplay(
          skips_fd,
          "%0d omit %0d %0d %0d",
          cycle,
          probe_txs.tag.frame,
          probe_txs.tag.symbol,
          probe_txs.sample
      );
    txs_sample_last = int'(probe_txs.sample);
    txs_cycle_last  = cycle;
    if (probe_txs.disc)
      foreach (switches[n])
      if (switches[n].mark_cycle >= 0 && !switches[n].disc_seen &&
          cycle > switches[n].mark_cycle) begin
        switches[n].disc_seen = 1;
        $fdisplay(sw_fd, "disc %0d %0d %0d %0d", cycle, probe_txs.tag.frame, probe_txs.tag.symbol,
                  probe_txs.sample);
      end
    // frame numbers wrap at 2^16, and the frames before TX sample 0 count down from it
    frame = int'(probe_txs.tag.frame);
    if (frame >= 32768) frame -= 65536;
    symbol  = int'(probe_txs.tag.symbol);
    backoff = int'(to_long(cfg.per_frame("backoff", "128", (frame < 0) ? 0 : frame)));
    if (int'(probe_txs.sample) != 512 - backoff) return;
    poll_due = 1;
    m = real'(frame) * FRAME_SAMPLES + real'(symbol) * SYMBOL_SAMPLES + real'(512 - backoff);
    link = channel.link_of(m);
    block_delay = real'(probe_eph.delay) / 1099511627776.0 + tl_corr_samples;
    truth = truth_delay(link, m);
    offset = block_delay - truth;
    early = channel.links[link].early - (offset - backoff);
    late = (512.0 - backoff + offset) - channel.links[link].late;
    ok = early >= 0.0 && late >= 0.0;
    $fdisplay(win_fd, "%0d %0d %0d %0d %0d %.4f %.4f %.4f %.4f %.4f %0d", cycle, frame, symbol,
              backoff, mode_now, block_delay, truth, offset, early, late, ok);
    if ((mode_now == 2 || mode_now == 3) && cycle - tracking_since > SYMBOL_SAMPLES &&
        frame >= 0 && frame < frames) begin
      windows_checked++;
      if (windows_checked == 1 || early < window_margin) window_margin = early;
      if (late < window_margin) window_margin = late;
      if (!ok) begin
        windows_outside++;
        if (window_check)
          fail($sformatf(
               "cycle %0d: frame %0d symbol %0d window %.2f samples off, a path leaves the prefix",
               cycle,
               frame,
               symbol,
               offset
               ));
      end
    end
  endfunction

  // NCO phase of every slot from the derotator's input and output. Between
  // two slots it must advance by the FCW alone, which is far below the
  // limit, so a step of the phase shows however the FCW was split.
  function automatic void watch_phase(longint cycle);
    int slot;
    real in_re, in_im, out_re, out_im, cross_re, cross_im, phase, step;
    if (probe_eph.slot.valid && !probe_eph.slot.gap) begin
      slot = int'(probe_eph.slot.t[21:16]);
      phase_input[slot] = probe_eph.slot.data;
      phase_input_t[slot] = probe_eph.slot.t;
    end
    if (!probe_derot.slot.valid || probe_derot.slot.gap) return;
    slot = int'(probe_derot.slot.t[21:16]);
    if (phase_input_t[slot] != probe_derot.slot.t) return;
    in_re  = real'(phase_input[slot].i);
    in_im  = real'(phase_input[slot].q);
    out_re = real'(probe_derot.slot.data.i);
    out_im = real'(probe_derot.slot.data.q);
    // Small samples lose the angle to rounding, and clipped ones to the clipping
    if (in_re * in_re + in_im * in_im < 1.0e6 || out_re * out_re + out_im * out_im < 1.0e6 ||
        abs_real(
            in_re
        ) > 32000.0 || abs_real(
            in_im
        ) > 32000.0 || abs_real(
            out_re
        ) > 32000.0 || abs_real(
            out_im
        ) > 32000.0) begin
      phase_valid = 0;
      return;
    end
    cross_re = out_re * in_re + out_im * in_im;
    cross_im = out_im * in_re - out_re * in_im;
    phase = -$atan2(cross_im, cross_re) / (2.0 * PI);
    if (phase_valid && probe_derot.slot.t - phase_last_t == 65536) begin
      phase_slots++;
      step = phase - phase_last - real'(probe_derot.fcw) / 281474976710656.0;
      step = step - $floor(step + 0.5);
      if (abs_real(step) > phase_step_max) phase_step_max = abs_real(step);
      if (probe_derot.slot.sw) $fdisplay(sw_fd, "phase %0d %.6f", cycle, step);
      if (abs_real(step) > PHASE_STEP_LIMIT) begin
        phase_steps++;
        if (phase_steps <= 10)
          fail($sformatf(
               "cycle %0d: NCO phase stepped by %.4f cycles on the slot of T %0d",
               cycle,
               step,
               probe_derot.slot.t
               ));
      end
    end
    phase_last   = phase;
    phase_last_t = probe_derot.slot.t;
    phase_valid  = 1;
  endfunction

  // Loop corrections as they reach the derotator and the resampler, and the
  // predicted preambles that acquisition works on
  longint unsigned preambles[$];
  longint unsigned preamble_now;
  function automatic void watch_corrections(longint cycle);
    if (probe_corr.update)
      $fdisplay(corr_fd, "%0d %0d %0d 0", cycle, longint'(probe_corr.fcw),
                longint'(probe_corr.delay));
    // The prediction follows the delay every cycle and moves on by a frame
    // once its preamble starts, so the value before each jump is kept.
    if (preamble_now != 0 && (probe_preamble_t > preamble_now + 64'd6553600000 ||
                              preamble_now > probe_preamble_t + 64'd6553600000))
      preambles.push_back(preamble_now);
    preamble_now = probe_preamble_t;
  endfunction

  // Prediction of the preamble that an attempt reported at stamp T measured
  function automatic longint unsigned attempt_preamble(longint unsigned stamp);
    longint unsigned best = 0;
    foreach (preambles[n]) if (preambles[n] < stamp && preambles[n] > best) best = preambles[n];
    return best;
  endfunction

  // Frame whose arrival lies nearest to a predicted preamble
  function automatic int attempt_frame(longint unsigned preamble_t);
    real cycle = real'(preamble_t) / T_ONE + real'(host.origin);
    int  best = 0;
    for (int f = 0; f <= frames; f++)
    if (abs_real(
            channel.arrival_cycle(real'(f) * FRAME_SAMPLES) - cycle
        ) < abs_real(
            channel.arrival_cycle(real'(best) * FRAME_SAMPLES) - cycle
        ))
      best = f;
    return best;
  endfunction

  function automatic void watch_mode(longint cycle);
    int mode = int'(probe_mode);
    bit running = mode == 2 || mode == 3;
    bit was = mode_now == 2 || mode_now == 3;
    if (running && !was) tracking_since = cycle;
    if (mode == 4) saw_holdover = 1;
    // symbols that no mode produced are not drops
    if (mode != 3) board.gap_excused = 1;
    mode_now = mode;
  endfunction

  // POLLER
  // Once per symbol: mode, loop corrections, a new metric set and the events
  task automatic poll();
    bit [31:0] status, loop_status, low, high, word;
    bit [31:0] metrics[MET_WORDS];
    bit [31:0] tl_offset;
    longint fl_corr, tl_corr;
    longint done;
    longint eph_fcw, eph_delay;
    longint unsigned eph_t;
    real truth_hz, truth, residual, error;
    int link;
    longint input_cycle;
    host.read(STATUS, status);
    host.read(LOOP_STATUS, loop_status);
    host.read(FL_CORR_LO, low);
    done = bus.cycle;
    eph_fcw = longint'(probe_eph.fcw);
    eph_delay = longint'(probe_eph.delay);
    eph_t = probe_eph.slot.t;
    host.read(FL_CORR_HI, high);
    fl_corr = longint'({{16{high[15]}}, high[15:0], low});
    host.read(TL_CORR_LO, low);
    host.read(TL_CORR_HI, high);
    tl_corr = longint'({high, low});
    tl_corr_samples = real'(tl_corr) / 1099511627776.0;

    // truth at the input cycle of the probed slot
    input_cycle = done - ((ingest_latency < 0) ? 0 : ingest_latency);
    for (int back = 0; back < 64; back++)
      if (t_ring[(done-back)%T_RING] == eph_t) begin
        input_cycle = done - back;
        break;
      end
    link = link_now(input_cycle);
    truth_hz = channel.doppler_at(real'(input_cycle));
    truth = t_of(real'(input_cycle)) / T_ONE - (channel.links[link].tx_epoch - real'(host.origin)) -
        channel.position_via(link, real'(input_cycle), channel.links[link].first_path);
    host.read(TL_OFFSET, tl_offset);
    $fdisplay(loop_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %.3f %.6f %0d %0d", done, status[2:0],
              loop_status, fl_corr, tl_corr, eph_t, eph_fcw, eph_delay, truth_hz, truth, link,
              $signed(tl_offset));
    residual = truth_hz - real'(eph_fcw + fl_corr) * SAMPLE_RATE / 281474976710656.0;
    error = real'(eph_delay + tl_corr) / 1099511627776.0 - truth;
    // the run drains past the last frame on noise alone
    if (status[2:0] == 3 && real'(input_cycle) < channel.arrival_cycle(
            real'(frames) * FRAME_SAMPLES
        )) begin
      track_polls++;
      if (track_polls > settle_symbols && loop_status[0]) cfo_error.push_back(residual);
      if (track_polls > settle_symbols && loop_status[1]) delay_error.push_back(error);
    end else track_polls = 0;

    // metric set, MET_FRAME first
    host.read(MET_FRAME, word);
    if (word != met_last) begin
      met_last   = word;
      metrics[0] = word;
      for (int k = 1; k < MET_WORDS; k++) host.read(MET_FRAME + 4 * k, metrics[k]);
      log_metrics(done, metrics, status[2:0]);
    end

    // events
    host.read(EVQ_STATUS, word);
    for (int k = 0; k < 8 && !word[8]; k++) begin
      bit [31:0] code, stamp_low, stamp_high, data;
      host.read(EVQ_CODE, code);
      host.read(EVQ_T_LO, stamp_low);
      host.read(EVQ_T_HI, stamp_high);
      host.read(EVQ_DATA, data);
      host.write_quiet("EVQ_POP", EVQ_POP, 32'h1);
      $fdisplay(evq_fd, "%0d %0d %0d %0d", bus.cycle, code[7:0], {stamp_high, stamp_low}, data);
      if (!code[31]) fail($sformatf("cycle %0d: EVQ_CODE 0x%08x without VALID", bus.cycle, code));
      if (code[7:0] == 8'h0C || code[7:0] == 8'h0D) begin
        bit [31:0] cfo, timing;
        int frame;
        frame = (code[7:0] == 8'h0D) ? int'(data) :
            attempt_frame(attempt_preamble({stamp_high, stamp_low}));
        host.read(ACQ_CFO, cfo);
        host.read(ACQ_TIMING, timing);
        $fdisplay(acq_fd, "%0d %0d %0d %0d %0d %0d", bus.cycle, frame, code[7:0] == 8'h0C,
                  $signed(cfo), $signed(timing), attempt_preamble({stamp_high, stamp_low}));
      end
      event_cycle.push_back(bus.cycle);
      event_code.push_back(int'(code[7:0]));
      event_data.push_back(data);
      host.read(EVQ_STATUS, word);
    end
  endtask

  function automatic void log_metrics(longint cycle, bit [31:0] metrics[MET_WORDS], bit [2:0] mode);
    int frame = int'(metrics[0][15:0]) - (metrics[0][15] ? 65536 : 0);
    real m = real'(frame) * FRAME_SAMPLES;
    int link = channel.link_of(m);
    real arrival = channel.arrival_via(link, m);
    real truth_t = t_of(arrival);
    longint unsigned arrival_t = {metrics[2], metrics[1]};
    $fdisplay(met_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %.3f %0d %0d %0d %0d %0d", cycle,
              metrics[0], arrival_t, $signed(metrics[3]), metrics[4], metrics[5], metrics[6],
              metrics[7], metrics[8], metrics[9], round_long(truth_t), channel.doppler_at(arrival),
              link, $signed(metrics[10]), $signed(metrics[11]), metrics[12], metrics[13]);
    // A set read in the first symbols of TRACK belongs to the frame that was
    // acquired, whose preamble was measured before the re-anchor
    if (metrics[0][31] && metrics[13][8] && mode == 3 && track_polls > 4 && frame >= 0 &&
        frame < frames)
      arrival_error.push_back((real'(arrival_t) - truth_t) / T_ONE);
  endfunction

  initial begin
    poll_busy = 0;
    wait (started);
    forever begin
      @(posedge clk);
      if (bus.cycle >= last_poll + SYMBOL_SAMPLES) poll_due = 1;
      if (!poll_on || !poll_due || poll_hold || !bus.rst_n) continue;
      poll_busy = 1;
      poll_due  = 0;
      last_poll = bus.cycle;
      poll();
      poll_busy = 0;
    end
  end

  // The calling sequence owns the bus until it lets go
  task automatic hold_poll();
    poll_hold = 1;
    while (poll_busy) @(posedge clk);
  endtask

  // HOST SEQUENCE
  function automatic void log_ctrl(longint done, bit [31:0] value);
    ctrl_from.push_back(done + 1);
    ctrl_value.push_back(value);
  endfunction

  task automatic set_ctrl(bit [31:0] value, output longint done);
    host.set_ctrl(value, done);
    log_ctrl(done, value);
  endtask

  function automatic int frame_mod(int f);
    return mod_code(cfg.per_frame("mods", "qpsk", f));
  endfunction

  task automatic frame_config(int f);
    host.frame_config(frame_mod(f), int'(to_long(cfg.per_frame("wiener_set", "0", f))),
                      int'(to_long(cfg.per_frame("zc_root", "25", f))), int'(to_long(
                      cfg.per_frame("llr_scale", "64", f))), int'(to_long(
                      cfg.per_frame("backoff", "128", f))));
  endtask

  // Frame of the next preamble after a cycle
  function automatic int next_frame(longint cycle);
    for (int f = 0; f < frames; f++)
    if (channel.arrival_cycle(real'(f) * FRAME_SAMPLES) > cycle) return f;
    return frames;
  endfunction

  longint segment_start;
  longint segment_span;
  bit segment_pending;

  task automatic arm_next_segment();
    fit.fit(real'(segment_start), real'(segment_span));
    host.arm_segment(fit, segment_start);
  endtask

  // Acquisition and loop registers that the case sets, as raw words
  task automatic write_settings();
    foreach (SETTING_LIST[n]) begin
      string  text;
      longint value = 0;
      if (!cfg.has_value(SETTING_LIST[n].key)) continue;
      text = cfg.text(SETTING_LIST[n].key, "0");
      if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X"))
        void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
      else value = to_long(text);
      host.write_quiet(SETTING_LIST[n].key.toupper(), SETTING_LIST[n].offset, 32'(value));
    end
  endtask

`ifdef TB_STEER
  // Gains per edge of the full second, scaled to the shortened one
  task automatic write_time_base();
    host.write_quiet("TB_KP", TB_KP, 32'(cfg.whole("tb_kp", 42950)));
    host.write_quiet("TB_KI", TB_KI, 32'(cfg.whole("tb_ki", 42950)));
    host.write_quiet("TB_PPS_WINDOW", TB_PPS_WINDOW, 32'(cfg.whole("tb_pps_window", 64)));
    host.write_quiet("TB_GOOD_EDGES", TB_GOOD_EDGES, 32'(cfg.whole("tb_good_edges", 3)));
  endtask

  // T must leave the nominal step before the first switch is due
  function automatic void check_steering();
    longint first_due = -1;
    foreach (switches[n])
    if (switches[n].due_cycle >= 0 && (first_due < 0 || switches[n].due_cycle < first_due))
      first_due = switches[n].due_cycle;
    $fdisplay(targets_fd, "t_steps_off_nominal %0d 0 %0d", steer_steps, steer_steps > 0);
    $fdisplay(targets_fd, "t_first_steer_cycle %0d %0d %0d", steer_first, first_due,
              steer_first >= 0 && (first_due < 0 || steer_first < first_due));
    if (steer_steps == 0)
      fail("T stepped by exactly one sample in every cycle, so no PPS edge steered it");
    else if (first_due >= 0 && steer_first >= first_due)
      fail($sformatf(
           "T first left the nominal step in cycle %0d, not before the switch due in %0d",
           steer_first,
           first_due
           ));
  endfunction
`endif

  // Configuration, epoch, first segment and enable after a reset release
  task automatic bring_up();
    bit [31:0] value;
    longint done;
    int f = next_frame(bus.cycle + SEGMENT_LEAD);
`ifdef TB_STEER
    write_time_base();
`endif
    frame_config((f < frames) ? f : frames - 1);
    host.tx_epoch(tx_epoch);
    segment_start = host.origin + SEGMENT_LEAD;
    arm_next_segment();
    segment_pending = 1;
    host.wait_cycle(segment_start + 8);
    host.read(EPH_STATUS, value);
    if (!value[0])
      fail($sformatf("ephemeris segment not active at cycle %0d (EPH_STATUS %0x)", bus.cycle, value
           ));
    segment_start += segment_span;
    arm_next_segment();
    write_settings();
    set_ctrl(CTRL_ENABLE | (cfg.text("acq_bypass", "on") == "on" ? CTRL_ACQ_BYPASS : 0), done);
  endtask

  // Keep a pending segment armed behind the active one
  task automatic service_segments();
    bit [31:0] value;
    host.read(EPH_STATUS, value);
    if (!value[1] && host.host_t(
            bus.cycle
        ) + MIN_LEAD + 1000 < host.host_t(
            segment_start + segment_span
        )) begin
      segment_start += segment_span;
      arm_next_segment();
    end
  endtask

  task automatic datapath_reset(longint length, bit need_packet);
    bit [31:0] value;
    longint done;
    bit [31:0] running = host.ctrl;
    bit [31:0] drops_before, drops_after;
    longint reset_done;
    hold_poll();
    // Start in the middle of a packet and hold TREADY low, so that the
    // packet is finished after the reset, in its first cycle. A packet that
    // ends while TREADY goes low is let go and the next one is tried.
    if (need_packet)
      repeat (20000) begin
        if (bus.mid_packet) begin
          bus.sink_hold <= 1;
          repeat (2) @(posedge clk);
          if (bus.mid_packet) break;
          bus.sink_hold <= 0;
        end
        @(posedge clk);
      end
    if (need_packet && !bus.mid_packet) fail("no LLR packet open before the datapath reset");
    host.read(IN_DROP_COUNT, drops_before);
    set_ctrl(running | CTRL_DP_RESET, done);
    reset_done = done;
    // The mode machine is reset from cycle done + 2 and shows DISABLED a cycle later
    host.wait_cycle(done + 3);
    host.read(STATUS, value);
    if (!value[9]) fail($sformatf("STATUS 0x%08x: DP_RESET_ACTIVE low during the reset", value));
    if (value[2:0] != 0) fail($sformatf("STATUS 0x%08x: mode not DISABLED in reset", value));
    board.gap_excused = 1;
    host.wait_cycle(done + length);
    first_cycle_seen = 0;
    set_ctrl(running, done);
    first_dp_cycle = done + 2;
    bus.sink_hold <= 0;
    @(posedge clk);
    // setup phase in cycle done + 2, the first cycle after the reset
    host.read(STATUS, value);
    if (value[9]) fail($sformatf("STATUS 0x%08x: DP_RESET_ACTIVE after the reset", value));
    if (!first_cycle_seen) fail("first cycle after the datapath reset not monitored");
    if (need_packet && !packet_open_after_dp)
      fail("no LLR packet open at the end of the datapath reset");
    else if (need_packet && !llr_after_dp_reset)
      fail($sformatf(
           "cycle %0d: no LLR handshake in the first cycle after the datapath reset", first_dp_cycle
           ));

    // Every sample of the cycles in effect is dropped, and only those
    host.read(IN_DROP_COUNT, drops_after);
    if (drops_after - drops_before != first_dp_cycle - 1 - reset_done)
      fail($sformatf(
           "IN_DROP_COUNT rose by %0d over the datapath reset, %0d samples driven in effect",
           drops_after - drops_before,
           first_dp_cycle - 1 - reset_done
           ));
    $display(
        "datapath reset: in effect cycles %0d to %0d, LLR handshake in the first cycle after: %0d",
        reset_done + 1, first_dp_cycle - 1, llr_after_dp_reset);
    poll_hold = 0;
  endtask

  // ENABLE cleared for a while, then set again with a STATUS read in the first enabled cycle
  task automatic disable_pause(longint length);
    bit [31:0] value;
    longint done, off_done;
    bit [31:0] running = host.ctrl;
    bit [31:0] drops_before, drops_after;
    hold_poll();
    host.read(IN_DROP_COUNT, drops_before);
    set_ctrl(running & ~CTRL_ENABLE, done);
    off_done = done;
    host.wait_cycle(done + 4);
    host.read(STATUS, value);
    if (value[2:0] != 0) fail($sformatf("STATUS 0x%08x: mode not DISABLED while disabled", value));
    board.gap_excused = 1;
    host.wait_cycle(off_done + length);
    first_cycle_seen = 0;
    set_ctrl(running, done);
    first_dp_cycle = done + 1;
    // setup phase in cycle done + 1, the first enabled cycle
    host.read(STATUS, value);
    if (value[9]) fail($sformatf("STATUS 0x%08x: DP_RESET_ACTIVE after a disable", value));
    if (!first_cycle_seen) fail("first cycle after the disable not monitored");
    host.read(STATUS, value);
    if (value[2:0] != ((running & CTRL_ACQ_BYPASS) ? 2 : 1))
      fail($sformatf("STATUS 0x%08x: mode after the enable", value));
    host.read(IN_DROP_COUNT, drops_after);
    if (drops_after - drops_before > done - off_done + 2 ||
        drops_after - drops_before + 2 < done - off_done)
      fail($sformatf(
           "IN_DROP_COUNT rose by %0d over a disable of %0d cycles",
           drops_after - drops_before,
           done - off_done
           ));
    $display("disable: cycles %0d to %0d", off_done + 1, done);
    poll_hold = 0;
  endtask

  task automatic block_reset(longint length);
    bit [31:0] value;
    longint release_cycle;
    hold_poll();
    @(posedge clk);
    rst_block <= 1;
    $fdisplay(regs_fd, "%0d RESET 0", bus.cycle + 1);
    // The first cycle after the reset carries a sample and TREADY, and the
    // input stays quiet until the drop count is read, so that it reads 1.
    first_block_cycle = bus.cycle + 1 + length;
    quiet_from = first_block_cycle + 1;
    quiet_to = first_block_cycle + 12;
    first_cycle_seen = 0;
    repeat (length) @(posedge clk);
    rst_block <= 0;
    release_cycle = bus.cycle + 1;
    host.origin = release_cycle;
    host.ctrl = 0;
    board.block_reset();
    $fdisplay(regs_fd, "%0d RESET 1", release_cycle);
    // setup phase in the first cycle after the reset
    host.read(ID, value);
    if (value != 32'h43550001) fail($sformatf("ID 0x%08x after the block reset", value));
    host.read(IN_DROP_COUNT, value);
    if (value != 1)
      fail($sformatf("IN_DROP_COUNT %0d after the block reset, one sample driven since", value));
    if (!first_cycle_seen) fail("first cycle after the block reset not monitored");
    poll_hold = 0;
    bring_up();
  endtask

  // SWITCH COMMANDS
  bit switch_armed [int];
  bit switch_undone[int];
  bit switch_passed[int];

  // Next cycle at which the host has switch work to do
  function automatic longint next_switch_cycle();
    longint next = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      if (!switch_armed.exists(n) && item.arm_cycle - 2000 < next) next = item.arm_cycle - 2000;
      if (switch_armed.exists(
              n
          ) && !switch_undone.exists(
              n
          ) && item.action != "apply" && item.expected != "reject" && item.undo_cycle < next)
        next = item.undo_cycle;
      if (item.kind == "sat" && item.expected == "apply" && !switch_passed.exists(
              n
          ) && item.at + 1000 < next)
        next = item.at + 1000;
    end
    return next;
  endfunction

  task automatic arm_switch(int n);
    tb_switch_item item = switches[n];
    bit [31:0] status;
    longint done;
    hold_poll();
    if (item.kind == "sat") begin
      fit_second.fit(real'(item.at), real'(segment_span));
      host.stage_segment(fit_second, item.at, item.doppler, item.delay);
    end
    host.stage_switch(item.at, item.config_word, item.epoch_cycle);
    host.command_at("SW_CMD", SW_CMD, SW_ARM, item.arm_cycle, done);
    // The status of a command is read a few cycles after it, because the
    // specification gives no cycle for the table to show it.
    host.wait_cycle(done + 8);
    host.read(SW_STATUS, status);
    poll_hold = 0;
    item.done = done;
    if (item.kind == "sat" && !status[8])
      $fdisplay(
          eph_fd,
          "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d sw",
          done,
          64'(host.host_t(
              item.at
          )) << 16,
          item.doppler[0],
          item.doppler[1],
          item.doppler[2],
          item.doppler[3],
          item.delay[0],
          item.delay[1],
          item.delay[2],
          item.delay[3]
      );
    if (done != item.arm_cycle)
      fail($sformatf("switch %0d: ARM completed in cycle %0d, planned %0d", n, done, item.arm_cycle
           ));
    $fdisplay(sw_fd, "arm %0d %0d %s %0d %0d %0d %0d %0d %0d %0d %s %0d", done, status[5:4],
              item.kind, 64'(host.host_t(item.at)) << 16, item.at - done, item.link,
              item.config_word[1], 64'(host.host_t(item.epoch_cycle)) << 16, item.config_word[2],
              item.config_word[26:16], item.expected, status);
    if (item.expected == "reject") begin
      if (!status[8] || status[9] != item.reason[0] ||
          (!item.reason[0] && status[10] != item.reason[1]))
        fail($sformatf(
             "switch %0d: SW_STATUS 0x%08x after an ARM that must be rejected (reason %b)",
             n,
             status,
             item.reason
             ));
    end else begin
      item.index = int'(status[5:4]);
      if (status[8] || !status[item.index])
        fail($sformatf("switch %0d: SW_STATUS 0x%08x after an ARM that must be taken", n, status));
    end
  endtask

  task automatic undo_switch(int n);
    tb_switch_item item = switches[n];
    bit [31:0] status;
    longint done;
    if (item.action == "cancel") begin
      host.write("SW_CMD", SW_CMD, SW_CANCEL | (32'(item.index) << 4), done);
      host.wait_cycle(done + 8);
      host.read(SW_STATUS, status);
      $fdisplay(sw_fd, "cancel %0d %0d %0d", done, item.index, status);
      if (status[item.index])
        fail($sformatf("switch %0d: entry %0d still armed after CANCEL", n, item.index));
    end else begin
      host.write("SW_CMD", SW_CMD, SW_CLEAR_ALL, done);
      host.wait_cycle(done + 8);
      host.read(SW_STATUS, status);
      $fdisplay(sw_fd, "clear %0d %0d", done, status);
      if (status[3:0] != 0) fail($sformatf("SW_STATUS 0x%08x after CLEAR_ALL", status));
    end
  endtask

  task automatic run_switch_actions();
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      if (!switch_armed.exists(n) && bus.cycle >= item.arm_cycle - 2000) begin
        switch_armed[n] = 1;
        arm_switch(n);
      end
      if (switch_armed.exists(
              n
          ) && !switch_undone.exists(
              n
          ) && item.action != "apply" && item.expected != "reject" &&
              bus.cycle >= item.undo_cycle) begin
        switch_undone[n] = 1;
        undo_switch(n);
      end
      // Past a satellite switch the host fits the new orbit and follows the
      // switch segment, which started at the switch time.
      if (item.kind == "sat" && item.expected == "apply" && !switch_passed.exists(
              n
          ) && bus.cycle >= item.at + 1000) begin
        switch_passed[n] = 1;
        fit = fit_second;
        segment_start = item.at;
      end
    end
  endtask

  // Forced sink stalls of the case, start:length items
  longint hold_from[$];
  longint hold_to  [$];

  function automatic void plan_sink_holds();
    string items[$];
    string parts[$];
    split_list(cfg.text("sink_hold", ""), items);
    foreach (items[n]) begin
      split_text(items[n], ":", parts);
      hold_from.push_back(parse_time(parts[0]));
      hold_to.push_back(parse_time(parts[0]) + ((parts.size() > 1) ? to_long(parts[1]) : 10000));
    end
  endfunction

  function automatic bit sink_held(longint cycle);
    foreach (hold_from[n]) if (cycle >= hold_from[n] && cycle < hold_to[n]) return 1;
    return 0;
  endfunction

  // ACQUISITION AND HOLDOVER OUTCOMES
  function automatic bit in_bounds(string key, longint value);
    string parts[$];
    split_text(cfg.text(key, ""), ":", parts);
    if (parts.size() == 1) return value == to_long(parts[0]);
    return value >= to_long(parts[0]) && value <= to_long(parts[1]);
  endfunction

  function automatic void check_acquisition(int unsigned seen[string]);
    string items[$];
    int attempt = 0;
    int successes = 0;
    int fails = 0;
    foreach (event_code[n]) begin
      if (event_code[n] == 'h0C) successes++;
      if (event_code[n] == 'h0D) fails++;
    end
    if (cfg.has_value("expect_acq_fail")) begin
      if (!in_bounds("expect_acq_fail", seen["ACQ_FAIL_COUNT"]))
        fail($sformatf(
             "ACQ_FAIL_COUNT %0d, expected %s",
             seen["ACQ_FAIL_COUNT"],
             cfg.text(
                 "expect_acq_fail", ""
             )
             ));
      if (fails != seen["ACQ_FAIL_COUNT"])
        fail($sformatf("%0d ACQ_FAIL events, ACQ_FAIL_COUNT %0d", fails, seen["ACQ_FAIL_COUNT"]));
    end
    if (cfg.has_value("expect_acq_success")) begin
      if (!in_bounds("expect_acq_success", seen["ACQ_SUCCESS_COUNT"]))
        fail($sformatf(
             "ACQ_SUCCESS_COUNT %0d, expected %s",
             seen["ACQ_SUCCESS_COUNT"],
             cfg.text(
                 "expect_acq_success", ""
             )
             ));
      if (successes != seen["ACQ_SUCCESS_COUNT"])
        fail($sformatf(
             "%0d ACQ_DONE events, ACQ_SUCCESS_COUNT %0d", successes, seen["ACQ_SUCCESS_COUNT"]));
    end

    // outcomes in event order, fail:F naming the frame of a failure
    split_list(cfg.text("acq_sequence", ""), items);
    foreach (event_code[n]) begin
      string parts[$];
      string seen_kind;
      if (event_code[n] != 'h0C && event_code[n] != 'h0D) continue;
      seen_kind = (event_code[n] == 'h0C) ? "ok" : "fail";
      if (attempt < items.size()) begin
        split_text(items[attempt], ":", parts);
        if (parts[0] != seen_kind)
          fail($sformatf("acquisition attempt %0d: %s, expected %s", attempt, seen_kind, parts[0]));
        else if (seen_kind == "fail" && parts.size() > 1 && event_data[n] != to_long(parts[1]))
          fail($sformatf(
               "acquisition attempt %0d failed on frame %0d, expected frame %s",
               attempt,
               event_data[n],
               parts[1]
               ));
      end
      attempt++;
    end
    if (attempt < items.size())
      fail($sformatf("%0d acquisition attempts reported, %0d expected", attempt, items.size()));

    if (cfg.text("expect_holdover", "off") != "off") begin
      bit timeout = 0;
      longint last_block = 0;
      bit after = 0;
      foreach (event_code[n]) if (event_code[n] == 'h0F) timeout = 1;
      foreach (channel.block_end[n])
      if (channel.block_end[n] > last_block) last_block = channel.block_end[n];
      foreach (board.symbol_cycle[n]) if (board.symbol_cycle[n] > last_block) after = 1;
      if (!saw_holdover) fail("the mode never reached HOLDOVER");
      if (seen["LOCK_LOST_COUNT"] == 0) fail("LOCK_LOST_COUNT is zero");
      if (cfg.text("expect_holdover", "off") == "timeout" && !timeout)
        fail("no HOLDOVER_TIMEOUT event");
      if (!after)
        fail($sformatf("no LLR symbol delivered after the blockage ended at cycle %0d", last_block
             ));
    end
  endfunction

  // SWITCH OUTCOMES
  function automatic void check_switches(int unsigned seen[string]);
    int applied = 0;
    int rejected = 0;
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      string outcome = (item.marks > 0) ? "applied" : "not applied";
      $fdisplay(sw_fd, "result %0d %s", n, outcome);
      if (item.expected == "reject") rejected++;
      // an entry still armed at the end of the run
      if (item.expected == "apply" && item.at > end_cycle) begin
        if (item.marks > 0) fail($sformatf("switch %0d for cycle %0d applied early", n, item.at));
        continue;
      end
      if (item.expected != "apply") begin
        // a switch that never happened leaves the predictor alone
        if (item.step_seen && (item.fcw_step > 64'sd703687 || item.fcw_step < -64'sd703687))
          fail($sformatf(
               "switch %0d (%s): ephemeris FCW stepped by %0d at its time",
               n,
               item.expected,
               item.fcw_step
               ));
        continue;
      end
      applied++;
      if (item.marks != 1) begin
        fail($sformatf("switch %0d at cycle %0d: %0d marked slots", n, item.at, item.marks));
        continue;
      end
      if (cfg.text("pps", "off") != "on") begin
        $fdisplay(targets_fd, "switch%0d_mark_error %0d 0 %0d", n, item.mark_cycle - item.at,
                  item.mark_cycle == item.at);
        if (item.mark_cycle != item.at)
          fail($sformatf(
               "switch %0d: applied on input cycle %0d, commanded cycle %0d",
               n,
               item.mark_cycle,
               item.at
               ));
      end else begin
        // A steered T reaches SW_TIME away from the commanded cycle
        $fdisplay(targets_fd, "switch%0d_mark_error %0d 0 %0d", n,
                  item.mark_cycle - item.due_cycle, item.mark_cycle == item.due_cycle);
        $fdisplay(targets_fd, "switch%0d_due_offset %0d 0 1", n, item.due_cycle - item.at);
        if (item.mark_cycle != item.due_cycle)
          fail($sformatf(
               "switch %0d: applied on input cycle %0d, first slot with T >= SW_TIME on %0d",
               n,
               item.mark_cycle,
               item.due_cycle
               ));
      end
      if (!item.disc_seen) fail($sformatf("switch %0d: no resampler discontinuity after it", n));
      if (!item.step_seen) fail($sformatf("switch %0d: ephemeris stream never passed it", n));
      else if (item.kind == "sat") begin
        longint expected_fcw = round_long(real'(item.doppler[0]) / 65536.0);
        longint fcw_error = item.fcw_at - expected_fcw;
        real delay_error = real'(item.delay_at - item.delay[0]) / 1099511627776.0;
        if (fcw_error > 64 || fcw_error < -64 || delay_error > 1.0e-3 || delay_error < -1.0e-3)
          fail($sformatf(
               "switch %0d: first FCW %0d and delay %0d, the entry starts at %0d and %0d",
               n,
               item.fcw_at,
               item.delay_at,
               expected_fcw,
               item.delay[0]
               ));
      end else if (item.fcw_step > 64'sd703687 || item.fcw_step < -64'sd703687)
        fail($sformatf("switch %0d: beam switch stepped the ephemeris FCW by %0d", n, item.fcw_step
             ));
      check_resume(n);
    end
    if (switches.size() > 0) begin
      if (seen["SW_APPLIED_COUNT"] != applied)
        fail($sformatf("SW_APPLIED_COUNT %0d, expected %0d", seen["SW_APPLIED_COUNT"], applied));
      if (seen["SW_REJECTED_COUNT"] != rejected)
        fail($sformatf("SW_REJECTED_COUNT %0d, expected %0d", seen["SW_REJECTED_COUNT"], rejected));
    end
  endfunction

  // The first full frame after a switch is for acquisition, the next one
  // must leave the block whole, and nothing in between.
  function automatic void check_resume(int n);
    tb_switch_item item = switches[n];
    int link = channel.link_index(real'(item.at));
    int first_full = 0;
    longint settle = item.at + 30000;
    while (channel.arrival_via(
        link, real'(first_full) * FRAME_SAMPLES
    ) < real'(item.at))
    first_full++;
    if (first_full + 1 >= frames) begin
      fail($sformatf(
           "switch %0d: the run ends before frame %0d, the second full frame", n, first_full + 1));
      return;
    end
    foreach (switches[j])
    if (j != n && switches[j].expected == "apply" && switches[j].at > item.at &&
        switches[j].at < channel.arrival_via(
            link, real'(first_full + 2) * FRAME_SAMPLES
        ))
      return;
    if (!board.frame_symbols.exists(first_full + 1) || board.frame_symbols[first_full+1] != 127)
      fail($sformatf(
           "switch %0d: %0d LLR symbols of frame %0d, the second full frame after it",
           n,
           board.frame_symbols.exists(
               first_full + 1
           ) ? board.frame_symbols[first_full+1] : 0,
           first_full + 1
           ));
    foreach (board.symbol_cycle[k])
    if (board.symbol_cycle[k] > settle && board.symbol_frame[k] <= first_full)
      fail($sformatf(
           "switch %0d: frame %0d symbol delivered at cycle %0d, before the second full frame",
           n,
           board.symbol_frame[k],
           board.symbol_cycle[k]
           ));
    $fdisplay(targets_fd, "switch%0d_llr_frame %0d %0d 1", n, first_full + 1, first_full + 1);
  endfunction

  // TARGETS
  // Figures measured against the channel truth, each with its limit
  function automatic real rms(ref real values[$]);
    real sum = 0.0;
    foreach (values[n]) sum += values[n] * values[n];
    return (values.size() > 0) ? $sqrt(sum / values.size()) : 0.0;
  endfunction

  function automatic void target(string name, real value, real limit, int count);
    bit pass = count > 0 && value <= limit;
    $fdisplay(targets_fd, "%s %.6f %.6f %0d", name, value, limit, pass);
    $display("target %s: %.6f over %0d values, limit %.6f", name, value, count, limit);
    if (!pass)
      fail($sformatf(
           "%s %.6f over %0d values, limit %.6f%s",
           name,
           value,
           count,
           limit,
           (count == 0) ? " (nothing to measure)" : ""
           ));
  endfunction

  function automatic void check_targets();
    string items[$];
    split_list(cfg.text("targets", ""), items);
    foreach (items[n]) begin
      case (items[n])
        "cfo": target("cfo_rms_hz", rms(cfo_error), 200.0, cfo_error.size());
        "timing": begin
          // The window delay is the loop's jitter and is logged as a figure
          $fdisplay(targets_fd, "delay_rms_samples %.6f 0 1", rms(delay_error));
          target("arrival_rms_samples", rms(arrival_error), 1.0 / 16.0, arrival_error.size());
        end
        "window": target("window_outside", real'(windows_outside), 0.0, windows_checked);
        default: $fatal(1, "unknown target %s", items[n]);
      endcase
    end
    if (windows_checked > 0)
      $fdisplay(targets_fd, "window_min_margin %.4f 0 %0d", window_margin, window_margin >= 0.0);
    $fdisplay(targets_fd, "phase_step_max_cycles %.6f %.6f %0d", phase_step_max, PHASE_STEP_LIMIT,
              phase_steps == 0 && phase_slots > 0);
    $fdisplay(targets_fd, "phase_slots %0d 0 %0d", phase_slots, phase_slots > 0);
    if (phase_slots == 0) fail("the NCO phase was never compared between two slots");
    $fdisplay(targets_fd, "boundary_skips %0d 0 1", boundary_skips);
    $fdisplay(targets_fd, "boundary_omissions %0d 0 1", boundary_omits);
    if (cfg.text("expect_boundary_skip", "off") == "on" && boundary_skips + boundary_omits == 0)
      fail("no resampler skip or omission fell on a symbol boundary");
  endfunction

  // Final counters, compared with the driven traffic
  task automatic report();
    bit [31:0] value;
    counter_t counters[$];
    int unsigned seen[string];
    longint done;
    hold_poll();
    if (poll_on) poll();
    set_ctrl(0, done);
    repeat (8) @(posedge clk);
    input_on = 0;
    repeat (16) @(posedge clk);
    counters = '{
        '{"STATUS", STATUS},
        '{"ERR_STATUS", ERR_STATUS},
        '{"EVT_STATUS", EVT_STATUS},
        '{"TB_STATUS", TB_STATUS},
        '{"TB_PPS_COUNT", TB_PPS_COUNT},
        '{"TB_OUTLIER_COUNT", TB_OUTLIER_COUNT},
        '{"TB_MISSING_COUNT", TB_MISSING_COUNT},
        '{"TB_LAST_ERROR", TB_LAST_ERROR},
        '{"IN_GAP_COUNT", IN_GAP_COUNT},
        '{"IN_DROP_COUNT", IN_DROP_COUNT},
        '{"IN_FULLSCALE_COUNT", IN_FULLSCALE_COUNT},
        '{"DEROT_SAT_COUNT", DEROT_SAT_COUNT},
        '{"RS_SKIP_COUNT", RS_SKIP_COUNT},
        '{"RS_OMIT_COUNT", RS_OMIT_COUNT},
        '{"RS_ANCHOR_COUNT", RS_ANCHOR_COUNT},
        '{"RS_WINDOW_ERROR_COUNT", RS_WINDOW_ERROR_COUNT},
        '{"CH_OVERRUN_COUNT", CH_OVERRUN_COUNT},
        '{"FFT_SAT_COUNT", FFT_SAT_COUNT},
        '{"FFT_DISCARD_COUNT", FFT_DISCARD_COUNT},
        '{"LLR_DROP_COUNT", LLR_DROP_COUNT},
        '{"LLR_SYMBOL_COUNT", LLR_SYMBOL_COUNT},
        '{"ACQ_STATUS", ACQ_STATUS},
        '{"ACQ_FAIL_COUNT", ACQ_FAIL_COUNT},
        '{"ACQ_SUCCESS_COUNT", ACQ_SUCCESS_COUNT},
        '{"LOOP_STATUS", LOOP_STATUS},
        '{"LOCK_LOST_COUNT", LOCK_LOST_COUNT},
        '{"SW_STATUS", SW_STATUS},
        '{"SW_APPLIED_COUNT", SW_APPLIED_COUNT},
        '{"SW_REJECTED_COUNT", SW_REJECTED_COUNT},
        '{"EVQ_STATUS", EVQ_STATUS},
        '{"EVQ_DROP_COUNT", EVQ_DROP_COUNT}
    };
    foreach (counters[n]) begin
      host.read(counters[n].offset, value);
      seen[counters[n].name] = value;
      $fdisplay(status_fd, "%s %0d", counters[n].name, value);
    end
    $fdisplay(status_fd, "TB_LLR_SYMBOLS %0d", board.delivered);
    $fdisplay(status_fd, "TB_LLR_FLAGGED %0d", board.flagged);
    $fdisplay(status_fd, "TB_LLR_MISSING %0d", board.missing);
    $fdisplay(status_fd, "TB_CYCLES %0d", bus.cycle);

    // every input sample consumed or counted
    if (seen["IN_DROP_COUNT"] > expect_drop + drop_slack ||
        seen["IN_DROP_COUNT"] + drop_slack < expect_drop)
      fail($sformatf(
           "IN_DROP_COUNT %0d, driven while not accepting %0d (slack %0d)",
           seen["IN_DROP_COUNT"],
           expect_drop,
           drop_slack
           ));
    if (seen["IN_GAP_COUNT"] > expect_gap + gap_slack || seen["IN_GAP_COUNT"] + gap_slack <
        expect_gap)
      fail($sformatf(
           "IN_GAP_COUNT %0d, gaps driven while accepting %0d (slack %0d)",
           seen["IN_GAP_COUNT"],
           expect_gap,
           gap_slack
           ));
    if (seen["IN_FULLSCALE_COUNT"] != expect_fullscale)
      fail($sformatf(
           "IN_FULLSCALE_COUNT %0d, driven %0d", seen["IN_FULLSCALE_COUNT"], expect_fullscale));

    // LLR symbols
    if (seen["LLR_SYMBOL_COUNT"] != board.delivered_since_reset)
      fail($sformatf(
           "LLR_SYMBOL_COUNT %0d, delivered %0d",
           seen["LLR_SYMBOL_COUNT"],
           board.delivered_since_reset
           ));
    if (board.open_in_sent_frame()) fail("an LLR packet was left open");
    if (board.delivered == 0 && cfg.text("expect_llr", "on") == "on")
      fail("no LLR symbol was delivered");
    if (sink.name != "long" && !cfg.is_set("sink_hold") && seen["LLR_DROP_COUNT"] != 0)
      fail($sformatf("LLR_DROP_COUNT %0d with sink stalls that fit the FIFO", seen["LLR_DROP_COUNT"]
           ));
    if (strict && board.delivered > 0) begin
      if (seen["LLR_DROP_COUNT"] != board.missing + board.missing_at_end())
        fail($sformatf(
             "LLR_DROP_COUNT %0d, symbols missing in the sequence %0d",
             seen["LLR_DROP_COUNT"],
             board.missing + board.missing_at_end()
             ));
      if (cfg.text(
              "acq_bypass", "on"
          ) == "on" && (board.first_frame != 0 || board.first_symbol != 1))
        fail($sformatf(
             "first symbol delivered is frame %0d symbol %0d, expected frame 0 symbol 1",
             board.first_frame,
             board.first_symbol
             ));
    end
    check_acquisition(seen);
    check_switches(seen);
`ifdef TB_STEER
    check_steering();
`endif
    check_targets();
    failures += board.errors + host.errors;
    $display("LLR symbols delivered %0d, flagged %0d, missing %0d, beats %0d", board.delivered,
             board.flagged, board.missing, board.beats_total);
  endtask

  // Reset actions of the case: dp:cycle:length or block:cycle:length
  string reset_kind[$];
  longint reset_at[$];
  longint reset_length[$];

  function automatic void plan_resets();
    string items [$];
    real   fields[$];
    split_list(cfg.text("resets", ""), items);
    foreach (items[n]) begin
      string kind = "";
      for (int k = 0; k < items[n].len(); k++)
      if (items[n][k] == ":") begin
        kind = items[n].substr(0, k - 1);
        split_fields(items[n].substr(k + 1, items[n].len() - 1), fields);
        break;
      end
      if ((kind != "dp" && kind != "dpacq" && kind != "off" && kind != "block") ||
          fields.size() < 1)
        $fatal(1, "bad reset item %s", items[n]);
      begin
        string parts[$];
        split_text(items[n], ":", parts);
        reset_kind.push_back(kind);
        reset_at.push_back(parse_time(parts[1]));
      end
      reset_length.push_back(fields.size() > 1 ? longint'(fields[1]) : 1000);
    end
  endfunction

  initial begin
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
    llr_tready = 0;
    failures = 0;
    started = 0;
    release_request = 0;
    input_on = 1;
    ctrl_now = 0;
    enable_edge = -100;
    first_dp_cycle = -1;
    first_block_cycle = -1;
    quiet_from = -1;
    quiet_to = -2;
    llr_after_dp_reset = 0;
    packet_open_after_dp = 0;
    first_cycle_seen = 0;
    ingest_latency = -1;
    t_ring_last = -1;
    slot_cycle_last = -10;
    slot_logged = -1;
    steer_steps = 0;
    steer_first = -1;
    mode_now = 0;
    tracking_since = 0;
    saw_holdover = 0;
    poll_hold = 0;
    poll_due = 0;
    last_poll = 0;
    tl_corr_samples = 0.0;
    met_last = 0;
    track_polls = 0;
    window_margin = 0.0;
    windows_checked = 0;
    windows_outside = 0;
    txs_cycle_last = -10;
    phase_valid = 0;
    phase_steps = 0;
    phase_slots = 0;
    phase_step_max = 0.0;
    txs_sample_last = -1;
    preamble_now = 0;
    boundary_skips = 0;
    boundary_omits = 0;
    build();
    write_truth();
    log_switch_plan();
    plan_resets();
    plan_sink_holds();
    segment_span = cfg.whole("eph_span", 1048576);

    repeat (16) @(posedge clk);
    release_request = 1;
    @(posedge clk);
    bring_up();

    // per-frame configuration, segments and resets until the end
    for (int f = 1; f <= frames; f++) begin
      longint write_at;
      write_at = (f < frames) ?
          longint'(channel.arrival_cycle(real'(f) * FRAME_SAMPLES - FRAME_SAMPLES / 2)) : end_cycle;
      while (bus.cycle < write_at) begin
        longint next_stop;
        next_stop = (write_at < bus.cycle + 50000) ? write_at : bus.cycle + 50000;
        if (reset_at.size() > 0 && reset_at[0] < next_stop) next_stop = reset_at[0];
        if (next_switch_cycle() < next_stop) next_stop = next_switch_cycle();
        host.wait_cycle(next_stop);
        run_switch_actions();
        if (reset_at.size() > 0 && bus.cycle >= reset_at[0]) begin
          string  kind;
          longint length;
          kind   = reset_kind.pop_front();
          length = reset_length.pop_front();
          void'(reset_at.pop_front());
          if (kind == "dp") datapath_reset(length, 1);
          else if (kind == "dpacq") datapath_reset(length, 0);
          else if (kind == "off") disable_pause(length);
          else block_reset(length);
        end
        service_segments();
      end
      if (f < frames) frame_config(f);
    end
    report();
    if (failures == 0) $display("PASS tb_top %s", dir);
    else $error("FAIL tb_top %s: %0d failures", dir, failures);
    $fclose(in_fd);
    $fclose(llr_fd);
    $fclose(obs_fd);
    $fclose(regs_fd);
    $fclose(eph_fd);
    $fclose(truth_fd);
    $fclose(status_fd);
    $fclose(loop_fd);
    $fclose(met_fd);
    $fclose(win_fd);
    $fclose(slot_fd);
    $fclose(sw_fd);
    $fclose(evq_fd);
    $fclose(targets_fd);
    $fclose(corr_fd);
    $fclose(acq_fd);
    $fclose(skips_fd);
    $finish;
  end

endmodule
