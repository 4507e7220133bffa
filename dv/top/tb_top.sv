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

  cup_rx_top dut (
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
    gap_rng = new(64'(cfg.whole("seed", 1)) + 404);
    gap_chance = cfg.number("gap_chance", 0.0);
    strict = !cfg.is_set("resets");
    board = new(cfg, strict);
    end_cycle = longint'(channel.arrival_cycle(real'(frames) * FRAME_SAMPLES)) + DRAIN;
    if (cfg.is_set("cycles")) end_cycle = cfg.whole("cycles", end_cycle);

    in_fd = $fopen({dir, "/in.txt"}, "w");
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
      real arrival = channel.arrival_cycle(m);
      real seconds = channel.true_samples(arrival) / SAMPLE_RATE;
      $fdisplay(truth_fd, "%0d %0d %0d %.3f %.6f %.3f", f, (tx_epoch + longint'(m)) * 65536,
                round_long(arrival * T_ONE), orbit.doppler_hz(seconds, carrier_hz),
                arrival - tx_epoch - m, orbit.doppler_rate_hz_s(seconds, carrier_hz));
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
      bus.rst_n <= 1;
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
    if (valid) $fdisplay(in_fd, "%0d 1 %0d %0d", cycle, sample_i, sample_q);
    else $fdisplay(in_fd, "%0d 0 0 0", cycle);
    llr_tready <= (sink.next_ready() || cycle == first_dp_cycle || cycle == first_block_cycle) &&
        !bus.sink_hold;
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
      if (board.in_packet) board.block_reset();
      bus.mid_packet <= 0;
      return;
    end
    was_running = 1;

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

  // Configuration, epoch, first segment and enable after a reset release
  task automatic bring_up();
    bit [31:0] value;
    longint done;
    int f = next_frame(bus.cycle + SEGMENT_LEAD);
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

  task automatic datapath_reset(longint length);
    bit [31:0] value;
    longint done;
    bit [31:0] running = host.ctrl;
    bit [31:0] drops_before, drops_after;
    longint reset_done;
    // Start in the middle of a packet and hold TREADY low, so that the
    // packet is finished after the reset, in its first cycle. A packet that
    // ends while TREADY goes low is let go and the next one is tried.
    repeat (20000) begin
      if (bus.mid_packet) begin
        bus.sink_hold <= 1;
        repeat (2) @(posedge clk);
        if (bus.mid_packet) break;
        bus.sink_hold <= 0;
      end
      @(posedge clk);
    end
    if (!bus.mid_packet) fail("no LLR packet open before the datapath reset");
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
    if (!packet_open_after_dp) fail("no LLR packet open at the end of the datapath reset");
    else if (!llr_after_dp_reset)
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
  endtask

  task automatic block_reset(longint length);
    bit [31:0] value;
    longint release_cycle;
    @(posedge clk);
    bus.rst_n <= 0;
    $fdisplay(regs_fd, "%0d RESET 0", bus.cycle + 1);
    // The first cycle after the reset carries a sample and TREADY, and the
    // input stays quiet until the drop count is read, so that it reads 1.
    first_block_cycle = bus.cycle + 1 + length;
    quiet_from = first_block_cycle + 1;
    quiet_to = first_block_cycle + 12;
    first_cycle_seen = 0;
    repeat (length) @(posedge clk);
    bus.rst_n <= 1;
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
    bring_up();
  endtask

  // Final counters, compared with the driven traffic
  task automatic report();
    bit [31:0] value;
    counter_t counters[$];
    int unsigned seen[string];
    longint done;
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
        '{"LLR_SYMBOL_COUNT", LLR_SYMBOL_COUNT}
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
    if (sink.name != "long" && seen["LLR_DROP_COUNT"] != 0)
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
      if ((kind != "dp" && kind != "block") || fields.size() < 1)
        $fatal(1, "bad reset item %s", items[n]);
      reset_kind.push_back(kind);
      reset_at.push_back(longint'(fields[0]));
      reset_length.push_back(fields.size() > 1 ? longint'(fields[1]) : 1000);
    end
  endfunction

  initial begin
    bus.rst_n = 0;
    bus.cycle = -1;
    bus.sink_hold = 0;
    bus.mid_packet = 0;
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
    build();
    write_truth();
    plan_resets();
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
        host.wait_cycle(next_stop);
        if (reset_at.size() > 0 && bus.cycle >= reset_at[0]) begin
          string  kind;
          longint length;
          kind   = reset_kind.pop_front();
          length = reset_length.pop_front();
          void'(reset_at.pop_front());
          if (kind == "dp") datapath_reset(length);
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
    $finish;
  end

endmodule
