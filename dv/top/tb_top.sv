// Top-level testbench: satellite channels, host, PPS, stalling LLR sink and scoreboards.
`timescale 1ps / 1ps
`ifndef TB_RX_CHAINS
`define TB_RX_CHAINS 1
`endif
// Chain c inside the DUT, whose unit streams the probes read
`define TB_CHAIN(c) dut.g_chain[c].u_chain
module tb_top;
  import tb_top_pkg::*;
  import tb_top_host_pkg::*;

  localparam int CHAINS = `TB_RX_CHAINS;
  localparam int PERIOD_PS = 2500;
  localparam longint MIN_LEAD = 65536;
  localparam longint SEGMENT_LEAD = 70000;  // first segment start after a reset release
  localparam longint DRAIN = 40000;  // cycles after the last frame for the pipeline
  localparam real COMMIT_MARGIN = 32.0;  // samples around T_h in which a frame's side is not judged

  // CLOCK AND PORTS
  logic clk = 0;
  always #(PERIOD_PS / 2) clk = ~clk;

  tb_host_if bus (.clk(clk));

  logic pps;
  logic [CHAINS-1:0] rx_tvalid;
  logic [CHAINS-1:0][31:0] rx_tdata;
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
  logic obs_chain;

  // Documented streams between the units of each chain, read for the logs
  cup_pkg::slot_t probe_slot[CHAINS];
  cup_pkg::eslot_t probe_eph[CHAINS];
  cup_pkg::eslot_t probe_derot[CHAINS];
  cup_pkg::txs_t probe_txs[CHAINS];
  logic [2:0] probe_mode[CHAINS];
  cup_pkg::loop_corr_t probe_corr[CHAINS];
  cup_pkg::tstamp_t probe_preamble_t[CHAINS];
  for (genvar c = 0; c < CHAINS; c++) begin : g_probe
    assign probe_corr[c] = `TB_CHAIN(c).u_derot.i_loop;
    assign probe_preamble_t[c] = `TB_CHAIN(c).preamble_t;
    assign probe_slot[c] = `TB_CHAIN(c).slot;
    assign probe_eph[c] = `TB_CHAIN(c).eph_eslot;
    assign probe_derot[c] = `TB_CHAIN(c).derot_eslot;
    assign probe_txs[c] = `TB_CHAIN(c).txs;
    assign probe_mode[c] = `TB_CHAIN(c).mode;
  end

  // A steering build runs the time base on the shortened second of the PPS tests
`ifdef TB_STEER
  localparam int unsigned STEER_PPS_PERIOD = 200_000;
  `define TB_TOP_PARAMS .RX_CHAINS(CHAINS), .PPS_PERIOD(STEER_PPS_PERIOD), .ACQ_WINDOW(40), .KP_SHIFT(13), .KI_SHIFT(19), .FREQ_SHIFT(9)
`else
  `define TB_TOP_PARAMS .RX_CHAINS(CHAINS)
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
      .o_obs_tag    (obs_tag),
      .o_obs_chain  (obs_chain)
  );

  // CASE AND MODELS
  // Chain c's input is beam c: chain 0's points at satellite A, chain 1's at
  // satellite B, the next one in the plane.
  string dir;
  tb_case cfg;
  tb_orbit orbit[2];
  tb_channel channel[2];
  tb_ephem_fit fit[2];
  tb_stall_profile sink;
  tb_pps_source pps_source;
  tb_llr_board board;
  tb_host host;
  tb_rng gap_rng[2];

  int in_fd[2], regs_fd[2], eph_fd[2], truth_fd[2], status_fd[2];
  int llr_fd, obs_fd, sum_fd;
  bit [63:0] symbol_hash;  // of the beats of the LLR packet in progress
  longint symbol_first;
  int frames[2];  // frames of each chain's satellite
  real carrier_hz;
  longint tx_epoch[2];
  longint end_cycle;
  real gap_chance;
  bit strict;
  int failures;

  // LOGS OF THE LOOPS, METRICS, WINDOWS, SWITCHES AND EVENTS
  int loop_fd[2], met_fd[2], win_fd[2], slot_fd[2], targets_fd[2], corr_fd[2], acq_fd[2];
  int skips_fd[2];
  int sw_fd, evq_fd, sel_fd;
  bit poll_on;
  bit window_check;
  bit log_input;
  bit poll_hold;  // a timed host sequence owns the bus
  bit poll_busy;
  bit poll_due;
  longint last_poll;
  int settle_symbols;
  real tl_corr_samples[2];  // last TL_CORR read
  bit [31:0] met_last[2];
  bit [31:0] first_profile[int];  // MET_PROFILE of chain 0's first valid set of each frame
  int run_frames;
  tb_ephem_fit fit_first[2];  // first satellite of each chain
  bit configured[2];  // the host loads the chain's segments and configuration
  longint bring_up_base;  // cycle from which the host brings the chains up
  longint enable_done;  // completion of chain 0's first ENABLE write
  bit ephemeris_on;  // the host loads segments
  longint step_at;  // start of the time-started segment with a delay step, -1 for none
  real step_samples;
  bit step_armed;
  real load_epoch_moved;  // samples that a load before the enable took off the TX epochs
  longint load_edge_cycle;  // edge of an epoch load in the run (load_at), -1 for none
  longint load_line_cycle;  // first input cycle stamped on the loaded time line
  longint load_step_t;  // move of T by that load, T units
  real load_origin[2];  // cycle in which T was 0, before and after that load
  bit load_done;
  bit load_breaks;  // the load's step of T lies outside the resampler's break limits
  int load_frame;  // frame in which the load edge falls
  longint load_seen_cycle;  // first input cycle after the load edge whose T step is not one sample
  longint load_seen_step;
  const string LOAD_AT_EXCLUDES[5] = '{"load_epoch", "resets", "restarts", "switches", "eph_step"};
  longint enable_at[2];  // chain enabled at bring-up (0), at a cycle, or never (-1)

  // T of every input cycle, from the ingest slots
  localparam int T_RING = 65536;
  longint unsigned t_ring[T_RING];
  longint t_ring_last;
  int ingest_latency[2];
  bit [32:0] driven[2][16];
  longint unsigned slot_t_last[2];
  longint slot_cycle_last[2];
  longint slot_logged[2];
  longint steer_steps;  // cycles whose T step is not exactly one sample
  longint steer_first;

  // receiver mode seen in each chain
  int mode_now[2];
  longint tracking_since[2];  // entry into SYNC or TRACK from another mode
  bit saw_holdover[2];
  longint mode_cycle[2][$];  // every mode change: cycle and new mode
  int mode_value[2][$];

  // figures of the targets
  real cfo_error[2][$];
  real delay_error[2][$];
  real arrival_error[2][$];
  int track_polls[2];
  real window_margin[2];
  int windows_checked[2];
  int windows_outside[2];

  // events popped from the event FIFO
  longint event_cycle[$];
  int event_code[$];
  int event_chain[$];
  longint unsigned event_t[$];
  bit [31:0] event_data[$];

  // NCO phase from the derotator's input and output
  localparam real PHASE_STEP_LIMIT = 0.002;  // cycles
  cup_pkg::cplx16_t phase_input[2][64];
  longint unsigned phase_input_t[2][64];
  longint unsigned phase_last_t[2];
  real phase_last[2];
  bit phase_valid[2];
  int phase_steps[2];
  int phase_slots[2];
  real phase_step_max[2];

  // switches and channel states
  tb_switch_item switches[$];
  tb_orbit orbit_second;
  tb_ephem_fit fit_second[2];
  int switch_pending;  // next item whose apply cycle the host has not passed

  // TICK STATE
  bit release_request;
  bit started;
  bit was_running;  // i_rst_n was high in the cycle before
  longint cycle_now;
  bit input_on;
  realtime release_time;

  // Effective CTRL per cycle and chain: a write completing in cycle n acts from n + 1
  longint ctrl_from[2][$];
  bit [31:0] ctrl_value[2][$];
  bit [31:0] ctrl_now[2];
  bit [31:0] ctrl_before[2];
  longint enable_edge[2];  // last cycle in which ENABLE changed

  // expected ingest counters
  longint expect_drop[2], expect_gap[2], expect_fullscale[2], drop_slack[2], gap_slack[2];
  longint first_dp_cycle;  // first cycle after the last datapath reset or disable
  int first_dp_chain;

  // reset actions of the case
  string reset_kind[$];
  int reset_chain[$];
  longint reset_at[$];
  longint reset_length[$];

  // reset test observations
  longint first_block_cycle;  // first cycle after the last block reset
  longint quiet_from, quiet_to;  // input held invalid in these cycles
  bit llr_after_dp_reset;
  bit packet_open_after_dp;
  bit first_cycle_seen;

  // Case keys that bound the selector's counters, one value or lo:hi per chain
  const string SEL_EXPECT_KEYS[3] = '{"expect_sel_cut", "expect_sel_refused", "expect_sel_passed"};

  // Key of a chain: the release-1.0 name for chain 0, satb_ before it for chain 1
  function automatic string chain_key(int c, string key);
    return (c == 0) ? key : {"satb_", key};
  endfunction

  // Case text of a chain's key, chain 1 falling back to chain 0's
  function automatic string chain_text(int c, string key, string fallback);
    if (c == 1 && cfg.text(chain_key(1, key), "") != "")
      return cfg.text(chain_key(1, key), fallback);
    return cfg.text(key, fallback);
  endfunction

  function automatic string chain_per_frame(int c, string key, string fallback, int f);
    return cfg.per_frame(chain_key(c, key), chain_text(c, key, fallback), f);
  endfunction

  // Record file of a chain: chain 1 adds _1 before the extension
  function automatic string record(string name, int c);
    return (c == 0) ? {dir, "/", name, ".txt"} : {dir, "/", name, "_1.txt"};
  endfunction

  // Seed of a satellite's bits, which also seeds the noise of its beam
  function automatic longint satellite_seed(int c);
    return (c == 0) ? cfg.whole("seed", 1) : cfg.whole("satb_seed", cfg.whole("seed", 1) + 1);
  endfunction

  // CONFIGURATION OF THE CASE
  function automatic void build_chain(int c, real ppm);
    string taps_key = chain_key(c, "taps");
    tb_channel other;
    channel[c] = new(orbit[c], carrier_hz, real'(tx_epoch[c]), ppm, 64'(satellite_seed(c)) + 101);
    if (!channel[c].load_tx({dir, (c == 0) ? "/tx.txt" : "/tx_b.txt"}))
      $fatal(1, "cannot read the TX stream of chain %0d in %s", c, dir);
    channel[c].set_taps(cfg.text(taps_key, cfg.text("taps", "0:0:0")));
    if (cfg.has_value({taps_key, "_first_path"}))
      channel[c].links[0].set_first_path(cfg.number({taps_key, "_first_path"}, 0.0));
    channel[c].set_blockage(cfg.text(chain_key(c, "blockage"), ""));
    fit[c] = new(
        orbit[c],
        carrier_hz,
        cfg.number(
            chain_key(c, "eph_doppler_err_hz"), 0.0
        ),
        cfg.number(
            chain_key(c, "eph_delay_err_samples"), 0.0
        ),
        cfg.text(
            chain_key(c, "eph_rate"), "on"
        ) != "off"
    );
    fit[c].delay_rate_error = cfg.number(chain_key(c, "eph_delay_rate_err_ppm"), 0.0) * 1.0e-6;
    gap_rng[c] = new(64'(satellite_seed(c)) + 404);
    fit_first[c] = fit[c];
  endfunction

  function automatic void build();
    string text;
    real   ppm;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=<run folder> is required");
    cfg = new();
    if (!cfg.load({dir, "/case.cfg"})) $fatal(1, "cannot read %s/case.cfg", dir);
    if (cfg.whole("chains", 1) != CHAINS)
      $fatal(1, "the case is for %0d chains, the build has %0d", cfg.whole("chains", 1), CHAINS);
    frames[0] = int'(cfg.whole("frames", 2));
    frames[1] = int'(cfg.whole("satb_frames", frames[0]));
    carrier_hz = (cfg.text("carrier", "ka") == "ku") ? 12.0e9 : 20.0e9;
    tx_epoch[0] = cfg.whole("tx_epoch", 0);
    tx_epoch[1] = cfg.whole("satb_tx_epoch", tx_epoch[0]);
    ppm = cfg.number("clock_ppm", 0.0);
    orbit[0] = new(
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
    orbit[1] = orbit[0].trailing(cfg.number("satb_plane_deg", 10.0));
    for (int c = 0; c < CHAINS; c++) build_chain(c, ppm);
    if (CHAINS > 1 && cfg.text("leak_db", "-30") != "none") begin
      channel[0].set_leak(channel[1], cfg.number("leak_db", -30.0));
      channel[1].set_leak(channel[0], cfg.number("leak_db", -30.0));
    end
    for (int c = 0; c < CHAINS; c++) begin
      string snr_key = (c == 1 && cfg.has_value("satb_snr_db")) ? "satb_snr_db" : "snr_db";
      channel[c].set_impairments(cfg.number(snr_key, 0.0), cfg.has_value(snr_key), cfg.number(
                                 "phase_noise_hz", 0.0));
      channel[c].tx_repeat = cfg.text("tx_repeat", "off") == "on";
    end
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
    // A follow-on load needs edges that miss the frequency range
    if (cfg.text(
            "pps", "off"
        ) == "on" && cfg.number(
            "pps_period", 0.0
        ) != real'(STEER_PPS_PERIOD) && cfg.text(
            "load_follow", "off"
        ) != "on")
      $fatal(1, "pps_period must be %0d in the steering build", STEER_PPS_PERIOD);
`endif
    gap_chance = cfg.number("gap_chance", 0.0);
    strict = !cfg.is_set("resets") && !cfg.is_set("restarts");
    board = new(cfg, strict, CHAINS);
    run_frames = int'(cfg.whole("run_frames", frames[0]));
    if (run_frames != frames[0]) begin
      frames[0] = run_frames;
      board.frames[0] = run_frames;
    end
    poll_on = cfg.text(
        "poll",
        (cfg.text(
            "acq_bypass", "on"
        ) == "off" || cfg.is_set(
            "switches") || CHAINS > 1) ? "on" : "off"
    ) == "on";
    window_check = cfg.text("window_check", "off") == "on";
    log_input = cfg.text("log_input", "on") == "on";
    settle_symbols = int'(cfg.whole("settle_symbols", 32));
    ephemeris_on = cfg.text("ephemeris", "on") == "on";
    configured[0] = 1;
    enable_at[0] = 0;
    configured[1] = CHAINS > 1 && cfg.text("satb_enable", "on") != "off";
    enable_at[1] = -1;
    if (configured[1] && cfg.text("satb_enable", "on") != "on")
      enable_at[1] = parse_time(cfg.text("satb_enable", ""));
    else if (configured[1]) enable_at[1] = 0;
    plan_resets();
    plan_switches();
    plan_delay_step();
    plan_track_load();
    end_cycle = 0;
    for (int c = 0; c < CHAINS; c++) begin
      longint last = longint'(channel[c].arrival_cycle(real'(frames[c]) * FRAME_SAMPLES)) + DRAIN;
      if (configured[c] && last > end_cycle) end_cycle = last;
    end
    if (cfg.is_set("cycles")) end_cycle = cfg.whole("cycles", end_cycle);

    for (int c = 0; c < CHAINS; c++) begin
      in_fd[c] = $fopen(record("in", c), "w");
      loop_fd[c] = $fopen(record("loop", c), "w");
      met_fd[c] = $fopen(record("met", c), "w");
      win_fd[c] = $fopen(record("win", c), "w");
      slot_fd[c] = $fopen(record("slot_t", c), "w");
      targets_fd[c] = $fopen(record("targets", c), "w");
      corr_fd[c] = $fopen(record("corr", c), "w");
      acq_fd[c] = $fopen(record("acq", c), "w");
      skips_fd[c] = $fopen(record("skips", c), "w");
      regs_fd[c] = $fopen(record("regs", c), "w");
      eph_fd[c] = $fopen(record("eph", c), "w");
      truth_fd[c] = $fopen(record("truth", c), "w");
      status_fd[c] = $fopen(record("status", c), "w");
    end
    sw_fd  = $fopen({dir, "/sw.txt"}, "w");
    evq_fd = $fopen({dir, "/evq.txt"}, "w");
    llr_fd = $fopen({dir, "/llr.txt"}, "w");
    obs_fd = $fopen({dir, "/obs.txt"}, "w");
    sum_fd = $fopen({dir, "/llr_sum.txt"}, "w");
    if (CHAINS > 1) sel_fd = $fopen({dir, "/sel.txt"}, "w");
    host = new(bus, regs_fd, eph_fd);
    host.epoch_shift = cfg.whole("frame_base", 0) * FRAME_SAMPLES * 65536;
    $display("case %s: %0d frames, carrier %.0f GHz, elevation %.2f deg, %0d TX samples", dir,
             frames[0], carrier_hz / 1.0e9, orbit[0].elevation_deg(0.0), channel[0].tx_length);
    $display("first frame arrives at cycle %.1f, run ends at cycle %0d", channel[0].arrival_cycle(
             0.0), end_cycle);
    if (CHAINS > 1) show_second_satellite();
  endfunction

  // Satellite B against A at the start and at the end of the run
  function automatic void show_second_satellite();
    foreach (channel[c])
    if (c < CHAINS)
      $display(
          "chain %0d: elevation %.2f deg, Doppler %.1f kHz, delay %.4f ms, first frame at cycle %.1f, %0d frames",
          c,
          orbit[c].elevation_deg(
              0.0
          ),
          orbit[c].doppler_hz(
              0.0, carrier_hz
          ) / 1.0e3,
          orbit[c].delay_s(
              0.0
          ) * 1.0e3,
          channel[c].arrival_cycle(
              0.0
          ),
          frames[c]
      );
    $display("B against A: Doppler %.1f kHz, delay %.4f ms", (orbit[1].doppler_hz(0.0, carrier_hz
             ) - orbit[0].doppler_hz(0.0, carrier_hz)) / 1.0e3, (orbit[1].delay_s(0.0
             ) - orbit[0].delay_s(0.0)) * 1.0e3);
  endfunction

  // Truth per frame of a chain's satellite, in T of the first reset release
  function automatic void write_truth(int c);
    for (int f = 0; f < frames[c]; f++) begin
      real m = real'(f) * FRAME_SAMPLES;
      int link = channel[c].link_of(m);
      tb_link path = channel[c].links[link];
      real arrival = channel[c].arrival_via(link, m);
      real seconds = channel[c].true_samples(arrival) / SAMPLE_RATE;
      longint epoch = longint'(path.tx_epoch);
      $fdisplay(truth_fd[c], "%0d %0d %0d %.3f %.6f %.3f %0d", f, (epoch + longint'(m)) * 65536,
                round_long(arrival * T_ONE), path.orbit.doppler_hz(seconds, carrier_hz),
                arrival - epoch - m, path.orbit.doppler_rate_hz_s(seconds, carrier_hz), link);
    end

    // The case must place the Doppler zero crossing inside the preamble it names
    if (c == 0 && cfg.is_set("doppler_zero_frame")) begin
      int f = int'(cfg.whole("doppler_zero_frame", 0));
      real first = channel[0].true_samples(channel[0].arrival_cycle(real'(f) * FRAME_SAMPLES));
      real last = channel[0].true_samples(
          channel[0].arrival_cycle(real'(f) * FRAME_SAMPLES + SYMBOL_SAMPLES - 1)
      );
      real doppler_first = orbit[0].doppler_hz(first / SAMPLE_RATE, carrier_hz);
      real doppler_last = orbit[0].doppler_hz(last / SAMPLE_RATE, carrier_hz);
      real rate = orbit[0].doppler_rate_hz_s(first / SAMPLE_RATE, carrier_hz);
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
    for (int c = 0; c < CHAINS; c++) begin
      shortint sample_i, sample_q;
      bit valid;
      channel[c].receive(sample_i, sample_q);
      valid = input_on && !(gap_chance > 0.0 && gap_rng[c].uniform() < gap_chance);
      if (cycle >= quiet_from && cycle <= quiet_to) valid = 0;
      if (cycle == first_dp_cycle || cycle == first_block_cycle) valid = input_on;
      rx_tvalid[c] <= valid;
      rx_tdata[c]  <= valid ? {sample_q, sample_i} : 32'h0;
      driven[c][cycle%16] = {valid, valid ? {sample_q, sample_i} : 32'h0};
      if (log_input) begin
        if (valid) $fdisplay(in_fd[c], "%0d 1 %0d %0d", cycle, sample_i, sample_q);
        else $fdisplay(in_fd[c], "%0d 0 0 0", cycle);
      end
    end
    llr_tready <= (sink.next_ready() || cycle == first_dp_cycle || cycle == first_block_cycle) &&
        !bus.sink_hold && !sink_held(
        cycle
    );
  endtask

  // Effective CTRL and the expected ingest counters of a chain
  function automatic void watch_input(int c, longint cycle);
    bit accepting;
    bit dp_active;
    ctrl_before[c] = ctrl_now[c];
    while (ctrl_from[c].size() > 0 && ctrl_from[c][0] <= cycle) begin
      void'(ctrl_from[c].pop_front());
      ctrl_now[c] = ctrl_value[c].pop_front();
    end
    if (!bus.rst_n) ctrl_now[c] = 0;
    if (ctrl_now[c][0] != ctrl_before[c][0]) enable_edge[c] = cycle;
    dp_active = ctrl_now[c][1] || ctrl_before[c][1];
    accepting = bus.rst_n && ctrl_now[c][0] && !dp_active;
    if (!bus.rst_n) begin
      expect_drop[c] = 0;
      expect_gap[c] = 0;
      expect_fullscale[c] = 0;
      drop_slack[c] = 0;
      gap_slack[c] = 0;
    end else begin
      bit near_enable = cycle - enable_edge[c] <= 2;
      if (rx_tvalid[c] && !accepting) expect_drop[c]++;
      if (!rx_tvalid[c] && accepting) expect_gap[c]++;
      if (near_enable && rx_tvalid[c]) drop_slack[c]++;
      if (near_enable && !rx_tvalid[c]) gap_slack[c]++;
      if (rx_tvalid[c] && (rx_tdata[c][15:0] == 16'h8000 || rx_tdata[c][15:0] == 16'h7FFF ||
                           rx_tdata[c][31:16] == 16'h8000 || rx_tdata[c][31:16] == 16'h7FFF))
        expect_fullscale[c]++;
    end
  endfunction

  // A new LLR packet may start only from the chains out of their datapath reset
  function automatic bit in_dp_reset(int c);
    return ctrl_now[c][1] || ctrl_before[c][1];
  endfunction

  // Everything below reads the values of the cycle that just ended
  task automatic monitor(longint cycle);
    for (int c = 0; c < CHAINS; c++) watch_input(c, cycle);

    // ports inside the block reset, low from its first clock edge on
    if (!bus.rst_n) begin
      if (!was_running && llr_tvalid !== 1'b0)
        fail($sformatf("cycle %0d: LLR TVALID %b in reset", cycle, llr_tvalid));
      if (bus.pready !== 1'b0) fail($sformatf("cycle %0d: PREADY %b in reset", cycle, bus.pready));
      if (!was_running && irq !== 1'b0) fail($sformatf("cycle %0d: IRQ %b in reset", cycle, irq));
      was_running = 0;
      for (int c = 0; c < CHAINS; c++) phase_valid[c] = 0;
      if (board.in_packet) board.block_reset();
      bus.mid_packet <= 0;
      return;
    end
    was_running = 1;
    for (int c = 0; c < CHAINS; c++) begin
      if (!(ctrl_now[c][0] && !in_dp_reset(c))) phase_valid[c] = 0;
      watch_slot(c, cycle);
      watch_ephemeris(c, cycle);
      watch_mode(c, cycle);
      watch_windows(c, cycle);
      watch_corrections(c, cycle);
      watch_phase(c, cycle);
    end
    watch_handovers(cycle);
    // The window that the step cuts may be lost; expect_delivered judges the rest
    if (step_at >= 0 && cycle >= step_at && cycle < step_at + 8 * SYMBOL_SAMPLES)
      board.gap_excused[0] = 1;
    // A load that breaks the slot stream re-anchors in TRACK, which cuts its
    // frame. The cut symbols never reach the output, so they are not drops.
    if (load_breaks && cycle >= load_edge_cycle &&
        !(board.have_last[0] && board.last_frame[0] > load_frame))
      board.gap_excused[0] = 1;

    // first cycle after a reset: APB setup phase, input sample, LLR handshake
    if (cycle == first_dp_cycle || cycle == first_block_cycle) begin
      string kind = (cycle == first_dp_cycle) ? "datapath" : "block";
      int c = (cycle == first_dp_cycle) ? first_dp_chain : 0;
      first_cycle_seen = 1;
      if (!(bus.psel && !bus.penable))
        fail($sformatf(
             "cycle %0d: no APB setup phase in the first cycle after the %s reset", cycle, kind));
      if (rx_tvalid[c] !== 1'b1)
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
    if (llr_tvalid && !board.in_packet && in_dp_reset(int'(llr_tuser[29]) % CHAINS))
      fail($sformatf(
           "cycle %0d: a new LLR packet of chain %0d starts while its datapath reset is in effect",
           cycle,
           llr_tuser[29]
           ));
    if (llr_tvalid && llr_tready) begin
      if (cycle == first_dp_cycle) llr_after_dp_reset = 1;
      $fdisplay(llr_fd, "%0d %012x %08x %0d %0d", cycle, llr_tdata, llr_tuser, llr_tlast,
                llr_tuser[29]);
      if (!board.in_packet) begin
        symbol_hash  = 64'hCBF29CE484222325;
        symbol_first = cycle;
      end
      symbol_hash = (symbol_hash ^ 64'({llr_tdata, llr_tuser[15:0]})) * 64'h100000001B3;
      symbol_hash = (symbol_hash ^ 64'({llr_tuser[31:16], llr_tlast})) * 64'h100000001B3;
      board.accept(cycle, llr_tdata, llr_tuser, llr_tlast);
      if (!board.in_packet)
        $fdisplay(
            sum_fd,
            "%0d %0d %0d %0d %0d %016x",
            llr_tuser[29],
            llr_tuser[22:7],
            llr_tuser[6:0],
            symbol_first,
            cycle,
            symbol_hash
        );
      bus.mid_packet <= board.in_packet;
    end
    if (obs_valid === 1'b1)
      $fdisplay(obs_fd, "%0d %08x %0d %06x %0d", cycle, obs_data, obs_bin, obs_tag, obs_chain);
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
      for (int k = 0; k < cfg.whole("pps_edges", 1000000); k++) begin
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

  a_obs_chain :
  assert property (@(posedge clk) disable iff (!bus.rst_n) obs_valid |-> obs_chain < CHAINS)
  else fail("trace names a chain that the build does not have");

  // DELAY STEP
  // eph_step T:samples: a time-started segment at T whose delay is off by
  // that much from the one before, and the channel's delay steps with it on
  // the same cycle
  function automatic void plan_delay_step();
    string parts[$];
    step_at = -1;
    step_armed = 0;
    if (!cfg.is_set("eph_step")) return;
    split_text(cfg.text("eph_step", ""), ":", parts);
    step_at = parse_time(parts[0]);
    step_samples = to_real(parts[1]);
    void'(channel[0].restart(
        channel[0].links[channel[0].links.size()-1].tx_epoch + step_samples, step_at
    ));
    $display("delay step of %.3f samples at cycle %0d", step_samples, step_at);
  endfunction

  // EPOCH LOAD IN THE RUN
  // load_at puts the second PPS edge a quarter cycle into the given cycle, and
  // that edge loads T of its own cycle plus load_step. T reads the loaded line
  // from the eighth cycle after the edge's, and ingest stamps a sample with T
  // of its own cycle, so the channel moves its TX epoch by the step from that
  // input cycle on. The TX sample that T names then still arrives, and the
  // block's TX epoch stays as it is.
  function automatic void plan_track_load();
    tb_link last;
    load_epoch_moved = 0.0;
    load_edge_cycle = -1;
    load_line_cycle = -1;
    load_done = 0;
    load_breaks = 0;
    load_frame = -1;
    load_seen_cycle = -1;
    load_seen_step = 0;
    if (!cfg.is_set("load_at")) return;
    if (cfg.text("pps", "off") != "on" || !cfg.is_set("load_step") || !cfg.is_set("load_lead"))
      $fatal(1, "load_at needs pps on, load_step and load_lead");
    foreach (LOAD_AT_EXCLUDES[n])
    if (cfg.is_set(LOAD_AT_EXCLUDES[n])) $fatal(1, "load_at runs without %s", LOAD_AT_EXCLUDES[n]);
    if (cfg.text("load_follow", "off") == "on" || CHAINS > 1)
      $fatal(1, "load_at runs on one chain without a follow-on load");
    load_edge_cycle = parse_time(cfg.text("load_at", ""));
    pps_source.period = (real'(load_edge_cycle) + 0.25) / (1.0 + pps_source.clock_ppm * 1.0e-6) -
        pps_source.first;
    if (pps_source.period <= 0.0)
      $fatal(1, "the load edge at cycle %0d comes before the first PPS edge", load_edge_cycle);
    load_step_t = round_long(cfg.number("load_step", 0.0) * T_ONE);
    load_line_cycle = load_edge_cycle + 8;
    load_breaks = load_step_t < -32768 || load_step_t >= 32768;
    load_frame = next_frame(0, load_edge_cycle) - 1;
    load_origin[0] = 0.0;
    load_origin[1] = -real'(load_step_t) / T_ONE;
    last = channel[0].links[channel[0].links.size()-1];
    void'(channel[0].restart(last.tx_epoch - real'(load_step_t) / T_ONE, load_line_cycle));
    $display("epoch load of %.5f samples at the edge in cycle %0d, channel from cycle %0d",
             real'(load_step_t) / T_ONE, load_edge_cycle, load_line_cycle);
  endfunction

  function automatic longint load_start();
    return load_edge_cycle - cfg.whole("load_lead", 0) - 400;
  endfunction

  // TB_EPOCH is T of the edge's cycle plus the step. The load must move T by
  // exactly the step, as TB_T shows 20 cycles after the edge.
  task automatic load_in_run();
    bit [63:0] t_before, t_after, epoch, expected;
    longint read_before, read_after, latency;
    hold_poll();
    host.read_t(t_before, read_before);
    latency = read_before - host.origin - longint'(t_before >> 16);
    epoch   = (64'(host.host_t(load_edge_cycle)) << 16) + 64'(load_step_t);
    host.write64("TB_EPOCH", TB_EPOCH_LO, epoch);
    command_load(cfg.whole("load_lead", 0));
    host.wait_cycle(load_edge_cycle + 20);
    host.read_t(t_after, read_after);
    expected = (64'(read_after - latency - host.origin) << 16) + 64'(load_step_t);
    if (t_after != expected)
      fail($sformatf(
           "T 0x%016x after the epoch load at cycle %0d, expected 0x%016x",
           t_after,
           load_edge_cycle,
           expected
           ));
    $display("epoch load at cycle %0d: T = 0x%016x at cycle %0d", load_edge_cycle, t_after,
             read_after - latency);
    load_done = 1;
    poll_hold = 0;
  endtask

  // The load moves T once, by the step, on the planned input cycle
  function automatic void check_track_load();
    if (load_edge_cycle < 0) return;
    if (!load_done) fail("the epoch load of load_at was never commanded");
    else if (load_seen_cycle < 0) fail("no step of T followed the load edge");
    else begin
      $display("T stepped by %.5f samples into input cycle %0d", real'(load_seen_step) / T_ONE,
               load_seen_cycle);
      if (load_seen_cycle != load_line_cycle || load_seen_step != 65536 + load_step_t)
        fail($sformatf(
             "T stepped by %.5f samples into input cycle %0d, expected %.5f into cycle %0d",
             real'(load_seen_step) / T_ONE,
             load_seen_cycle,
             1.0 + real'(load_step_t) / T_ONE,
             load_line_cycle
             ));
    end
  endfunction

  // The pending segment gives way to the one that carries the step
  task automatic arm_delay_step();
    hold_poll();
    host.write_quiet("EPH_CMD", EPH_CMD, 32'h2);
    fit[0].delay_error += step_samples;
    segment_start[0] = step_at;
    arm_next_segment(0);
    step_armed = 1;
    poll_hold  = 0;
  endtask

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

  // A cycle, F/S/K (the arrival cycle of sample K of symbol S of frame F of
  // satellite A) or bF/S/K (the same of satellite B)
  function automatic longint parse_time(string text);
    string parts[$];
    int c = 0;
    if (text.len() > 0 && text[0] == "b") begin
      c = 1;
      text = text.substr(1, text.len() - 1);
    end
    split_text(text, "/", parts);
    if (parts.size() == 3)
      return round_long(
          channel[c].arrival_cycle(
              real'(to_long(
                  parts[0]
              )) * FRAME_SAMPLES + real'(to_long(
                  parts[1]
              )) * SYMBOL_SAMPLES + real'(to_long(
                  parts[2])))
      );
    return to_long(text);
  endfunction

  // Receive cycle of TX sample m of a chain's first satellite, as the host
  // predicts it from its ephemeris
  function automatic real predicted_arrival(int c, real m);
    real cycle = real'(tx_epoch[c]) + m;
    repeat (4) cycle = real'(tx_epoch[c]) + m + fit_first[c].predicted_delay(cycle);
    return cycle;
  endfunction

  // HANDOVER time after frame f of the old chain, from the predicted frame
  // starts of both satellites. The old chain keeps frame f, and the new
  // chain serves from its first frame that starts after f has ended: T_h
  // lies after the start of f and of every new-chain frame that starts
  // before f ends, and up to 2,000 samples before the end of f.
  function automatic longint handover_time(int old_chain, int new_chain, int f);
    real old_start, old_end, new_start, lower, margin;
    int g = -4;
    if (new_chain >= CHAINS || old_chain >= CHAINS)
      $fatal(
          1, "a HANDOVER time from the ephemeris needs chains %0d and %0d", old_chain, new_chain
      );
    old_start = predicted_arrival(old_chain, real'(f) * FRAME_SAMPLES);
    old_end = predicted_arrival(old_chain, real'(f + 1) * FRAME_SAMPLES);
    lower = old_start;
    new_start = predicted_arrival(new_chain, real'(g) * FRAME_SAMPLES);
    while (new_start < old_end) begin
      if (new_start > lower) lower = new_start;
      g++;
      new_start = predicted_arrival(new_chain, real'(g) * FRAME_SAMPLES);
    end
    margin = (old_end - lower) / 2.0;
    if (margin > 2000.0) margin = 2000.0;
    $display(
        "HANDOVER after frame %0d of chain %0d (%.1f to %.1f): frame %0d of chain %0d starts at %.1f",
        f, old_chain, old_start, old_end, g, new_chain, new_start);
    return longint'($floor(old_end - margin));
  endfunction

  // Entries still armed when an ARM completes in cycle now
  function automatic int armed_at(longint now, tb_switch_item arming, output bit conflict);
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
      if (!item.handover() && cleared_by_reset(item, now)) gone = 1;
      if (gone) continue;
      count++;
      if (item.at - arming.at < FRAME_SAMPLES && arming.at - item.at < FRAME_SAMPLES &&
          (item.chain == arming.chain || (item.handover() && arming.handover())))
        conflict = 1;
    end
    return count;
  endfunction

  // A datapath reset of the entry's chain between its ARM and a cycle clears
  // a BEAM or SATELLITE entry
  function automatic bit cleared_by_reset(tb_switch_item item, longint before_cycle);
    foreach (reset_at[n])
    if ((reset_kind[n] == "dp" || reset_kind[n] == "dpacq") && reset_chain[n] == item.chain &&
        reset_at[n] > item.arm_cycle && reset_at[n] < before_cycle)
      return 1;
    return 0;
  endfunction

  // Items kind:time:lead:action:undo, their expected outcome and the channel links they start
  function automatic void plan_switches();
    string items[$];
    string fields[$];
    tb_switch_item applied[$];
    int serving = 0;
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
    for (int c = 0; c < CHAINS; c++)
    fit_second[c] = new(
        orbit_second,
        carrier_hz,
        cfg.number(
            chain_key(c, "eph_doppler_err_hz"), 0.0
        ),
        cfg.number(
            chain_key(c, "eph_delay_err_samples"), 0.0
        ),
        cfg.text(
            chain_key(c, "eph_rate"), "on"
        ) != "off"
    );
    foreach (items[n]) begin
      tb_switch_item item;
      string kind;
      int chain = 0;
      longint at;
      split_text(items[n], ":", fields);
      while (fields.size() < 5) fields.push_back("");
      kind = fields[0];
      // A trailing digit names the chain
      if (kind.len() > 1 && kind[kind.len()-1] >= "0" && kind[kind.len()-1] <= "9") begin
        chain = kind[kind.len()-1] - "0";
        kind  = kind.substr(0, kind.len() - 2);
      end else if (kind == "hand") $fatal(1, "switch item %s names no chain", items[n]);
      if (kind != "beam" && kind != "sat" && kind != "hand")
        $fatal(1, "bad switch item %s", items[n]);
      if (kind != "hand" && chain >= CHAINS)
        $fatal(1, "switch item %s names a chain without a channel", items[n]);
      if (fields[1].len() > 1 && fields[1][0] == "h") begin
        if (kind != "hand")
          $fatal(1, "switch item %s: only a HANDOVER takes its time from h", items[n]);
        at = handover_time(serving, chain, int'(to_long(fields[1].substr(1, fields[1].len() - 1))));
      end else at = parse_time(fields[1]);
      if (kind == "hand" && chain < CHAINS) serving = chain;
      item = new(
          kind,
          chain,
          (fields[3] == "") ? "apply" : fields[3],
          at,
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
      int count = armed_at(item.arm_cycle, item, conflict);
      if (item.lead < MIN_LEAD) item.reason[0] = 1;
      if (item.chain >= CHAINS) item.reason[3] = 1;
      if (count >= 4 * CHAINS) item.reason[2] = 1;
      else if (conflict) item.reason[1] = 1;
      if (item.reason != 0) item.expected = "reject";
      else if (item.action != "apply") item.expected = item.action;
      else if (!item.handover() && cleared_by_reset(item, item.at)) item.expected = "reset";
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
      if (item.handover()) begin
        item.config_word = SW_HANDOVER;
        item.epoch_cycle = tx_epoch[0];
      end else if (item.kind == "sat") begin
        item.config_word = SW_SATELLITE;
        item.epoch_cycle = cfg.whole("sat2_tx_epoch", tx_epoch[item.chain]);
        if (cfg.is_set("sat2_tx_epoch")) item.config_word |= SW_NEW_EPOCH;
        if (cfg.is_set("sat2_zc_root"))
          item.config_word |= SW_NEW_ROOT | (32'(cfg.whole("sat2_zc_root", 1)) << 16);
      end else begin
        item.epoch_cycle = tx_epoch[item.chain];
        if (cfg.is_set("beam_zc_root"))
          item.config_word |= SW_NEW_ROOT | (32'(cfg.whole("beam_zc_root", 1)) << 16);
      end
      item.config_word |= 32'(item.chain) << SW_CHAIN_BIT;
      if (item.expected == "apply" && !item.handover()) begin
        int place = applied.size();
        while (place > 0 && applied[place-1].at > item.at) place--;
        applied.insert(place, item);
      end
    end
    foreach (applied[n]) begin
      int c = applied[n].chain;
      tb_link last = channel[c].links[channel[c].links.size()-1];
      string first_path_key;
      if (applied[n].kind == "sat")
        channel[c].add_link(orbit_second, real'(applied[n].epoch_cycle), cfg.text(
                            "sat2_taps", cfg.text(chain_key(c, "taps"), "0:0:0")), applied[n].at);
      else
        channel[c].add_link(last.orbit, last.tx_epoch, cfg.text("beam_taps", "0:0:90,30:-6:200"),
                            applied[n].at);
      // beam_frame and sat_frame G:lead put frame G of the new epoch lead
      // samples after a switch of their kind
      if (cfg.is_set({applied[n].kind, "_frame"})) begin
        string parts[$];
        int link = channel[c].links.size() - 1;
        split_text(cfg.text({applied[n].kind, "_frame"}, ""), ":", parts);
        channel[c].place(link, real'(to_long(parts[0])) * FRAME_SAMPLES,
                         real'(applied[n].at + to_long(parts[1])));
        applied[n].epoch_cycle = longint'(channel[c].links[link].tx_epoch);
        applied[n].config_word |= SW_NEW_EPOCH;
      end
      first_path_key = (applied[n].kind == "sat") ? "sat2_taps_first_path" : "beam_taps_first_path";
      if (cfg.has_value(first_path_key))
        channel[c].links[channel[c].links.size()-1].set_first_path(cfg.number(first_path_key, 0.0));
      applied[n].link = channel[c].links.size() - 1;
    end
    switch_pending = 0;
  endfunction

  function automatic void log_switch_plan();
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      $display("switch %0d: %s of chain %0d at cycle %0d, ARM %0d samples ahead, %s, expected %s",
               n, item.kind, item.chain, item.at, item.lead, item.action, item.expected);
      if (item.link >= 0) $fdisplay(sw_fd, "channel %0d %0d %0d", item.at, item.link, item.chain);
    end
  endfunction

  // PROBES
  // Cycle in which T was 0, for the time line that a cycle lies on
  function automatic real origin_of(real cycle);
    if (load_edge_cycle < 0) return real'(host.origin);
    return (cycle < real'(load_line_cycle)) ? load_origin[0] : load_origin[1];
  endfunction

  // T of an input cycle: exact on the nominal time base, else from the slots seen
  function automatic real t_of(real cycle);
    longint base;
    if (cfg.text("pps", "off") != "on" || ingest_latency[0] < 0)
      return (cycle - origin_of(cycle)) * T_ONE;
    base = longint'($floor(cycle));
    if (base >= t_ring_last - T_RING + 2 && base < t_ring_last)
      return real'(t_ring[base%T_RING]) + (cycle - real'(base)) * real'(
          t_ring[(base+1)%T_RING] - t_ring[base%T_RING]);
    return real'(t_ring[t_ring_last%T_RING]) + (cycle - real'(t_ring_last)) * T_ONE;
  endfunction

  // TX epoch of a link in samples of T, as the block holds it for a receive cycle
  function automatic real block_epoch(int c, int link, real cycle);
    return channel[c].links[link].tx_epoch - origin_of(cycle) - load_epoch_moved;
  endfunction

  // Delay the resampler needs so that TX index m is read at its first path
  function automatic real truth_delay(int c, int link, real m);
    real arrival = channel[c].arrival_via(link, m);
    return t_of(arrival) / T_ONE - block_epoch(c, link, arrival) - m;
  endfunction

  function automatic int link_now(int c, longint cycle);
    return channel[c].link_index(real'(cycle));
  endfunction

  // Ingest slot: latency, T per input cycle, T log and switch marks
  function automatic void watch_slot(int c, longint cycle);
    longint input_cycle;
    cup_pkg::slot_t slot = probe_slot[c];
    if (!slot.valid) return;
    if (ingest_latency[c] < 0 && !slot.gap && slot.data != 0) begin
      for (int lag = 0; lag < 12; lag++) begin
        bit [32:0] word = driven[c][(cycle-lag)%16];
        if (word[32] && word[31:0] == slot.data) begin
          ingest_latency[c] = lag;
          break;
        end
      end
    end
    if (ingest_latency[c] < 0) return;
    input_cycle = cycle - ingest_latency[c];
    if (c == 0 || ingest_latency[0] < 0 || !probe_slot[0].valid) begin
      t_ring[input_cycle%T_RING] = slot.t;
      t_ring_last = input_cycle;
    end

    if (c == 0 && slot_cycle_last[0] == input_cycle - 1 && slot.t - slot_t_last[0] != 65536) begin
      if (steer_steps == 0) steer_first = input_cycle;
      steer_steps++;
      if (load_edge_cycle >= 0 && load_seen_cycle < 0 && input_cycle > load_edge_cycle) begin
        load_seen_cycle = input_cycle;
        load_seen_step  = longint'(slot.t - slot_t_last[0]);
      end
    end
    foreach (switches[n])
    if (switches[n].due_cycle < 0 && slot.t >= 64'(host.host_t(switches[n].at)) << 16)
      switches[n].due_cycle = input_cycle;

    // every 256 cycles and around every step of T
    if (slot_cycle_last[c] == input_cycle - 1 && (slot.t - slot_t_last[c] > 65538 ||
                                                  slot.t - slot_t_last[c] < 65534)) begin
      if (slot_logged[c] != slot_cycle_last[c])
        $fdisplay(slot_fd[c], "%0d %0d", slot_cycle_last[c], slot_t_last[c]);
      $fdisplay(slot_fd[c], "%0d %0d", input_cycle, slot.t);
      slot_logged[c] = input_cycle;
    end else if (input_cycle % 256 == 0) begin
      $fdisplay(slot_fd[c], "%0d %0d", input_cycle, slot.t);
      slot_logged[c] = input_cycle;
    end

    if (slot.sw) begin
      bit matched = 0;
      $fdisplay(sw_fd, "mark %0d %0d %0d", input_cycle, slot.t, c);
      foreach (switches[n]) begin
        longint unsigned sw_t = 64'(host.host_t(switches[n].at)) << 16;
        if (switches[n].chain != c || switches[n].handover()) continue;
        if (slot.t >= sw_t && (slot_cycle_last[c] != input_cycle - 1 || slot_t_last[c] < sw_t))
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
             "cycle %0d: slot T %0d of chain %0d flagged as a switch that no armed entry commands",
             input_cycle,
             slot.t,
             c
             ));
    end
    slot_t_last[c] = slot.t;
    slot_cycle_last[c] = input_cycle;
  endfunction

  // Ephemeris stream: the step of FCW and delay where a switch time passes
  cup_pkg::eslot_t eph_last[2];
  function automatic void watch_ephemeris(int c, longint cycle);
    cup_pkg::eslot_t eph = probe_eph[c];
    if (!eph.slot.valid) return;
    if (eph.slot.sw)
      $fdisplay(
          sw_fd,
          "eph %0d %0d %0d %0d %0d %0d",
          cycle,
          longint'(eph_last[c].fcw),
          longint'(eph.fcw),
          longint'(eph_last[c].delay),
          longint'(eph.delay),
          c
      );
    foreach (switches[n]) begin
      longint unsigned sw_t = 64'(host.host_t(switches[n].at)) << 16;
      if (switches[n].chain != c || switches[n].handover()) continue;
      if (!switches[n].step_seen && eph_last[c].slot.valid && eph.slot.t >= sw_t &&
          eph_last[c].slot.t < sw_t) begin
        switches[n].step_seen = 1;
        switches[n].fcw_step = longint'(eph.fcw) - longint'(eph_last[c].fcw);
        switches[n].fcw_at = longint'(eph.fcw);
        switches[n].delay_at = longint'(eph.delay);
      end
    end
    eph_last[c] = eph;
  endfunction

  // Resampler stream: the FFT window of every symbol against the channel
  longint txs_cycle_last[2];
  int txs_sample_last[2];
  int boundary_skips[2];
  int boundary_omits[2];
  function automatic void watch_windows(int c, longint cycle);
    int frame, symbol, backoff, link;
    real m, block_delay, truth, offset, early, late;
    bit ok;
    cup_pkg::txs_t txs = probe_txs[c];
    if (!txs.valid) return;

    // a bubble between the last sample of a symbol and the first of the next,
    // or the first sample of a symbol omitted
    if (txs_sample_last[c] == 4607 && txs.sample == 0 && cycle - txs_cycle_last[c] > 1 &&
        !txs.disc) begin
      boundary_skips[c]++;
      $display("cycle %0d: chain %0d resampler skip between symbols, before frame %0d symbol %0d",
               cycle, c, txs.tag.frame, txs.tag.symbol);
    end
    if (txs_sample_last[c] == 4607 && txs.sample == 1 && !txs.disc) begin
      boundary_omits[c]++;
      $display("cycle %0d: chain %0d sample 0 of frame %0d symbol %0d omitted", cycle, c,
               txs.tag.frame, txs.tag.symbol);
    end
    if (txs_sample_last[c] >= 0 && cycle - txs_cycle_last[c] > 1)
      $fdisplay(
          skips_fd[c], "%0d skip %0d %0d %0d", cycle, txs.tag.frame, txs.tag.symbol, txs.sample
      );
    else if (txs_sample_last[c] >= 0 && int'(txs.sample) != (txs_sample_last[c] + 1) % 4608)
      $fdisplay(
          skips_fd[c], "%0d omit %0d %0d %0d", cycle, txs.tag.frame, txs.tag.symbol, txs.sample
      );
    txs_sample_last[c] = int'(txs.sample);
    txs_cycle_last[c]  = cycle;
    if (txs.disc)
      foreach (switches[n])
      if (switches[n].chain == c && switches[n].mark_cycle >= 0 && !switches[n].disc_seen &&
          cycle > switches[n].mark_cycle) begin
        switches[n].disc_seen = 1;
        $fdisplay(sw_fd, "disc %0d %0d %0d %0d %0d", cycle, txs.tag.frame, txs.tag.symbol,
                  txs.sample, c);
      end
    // frame numbers wrap at 2^16, and the frames before TX sample 0 count down from it
    frame = int'(16'(txs.tag.frame - 16'(board.frame_base)));
    if (frame >= 32768) frame -= 65536;
    symbol  = int'(txs.tag.symbol);
    backoff = int'(to_long(chain_per_frame(c, "backoff", "128", (frame < 0) ? 0 : frame)));
    if (int'(txs.sample) != 512 - backoff) return;
    if (c == 0) poll_due = 1;
    m = real'(frame) * FRAME_SAMPLES + real'(symbol) * SYMBOL_SAMPLES + real'(512 - backoff);
    link = channel[c].link_of(m);
    block_delay = real'(probe_eph[c].delay) / 1099511627776.0 + tl_corr_samples[c];
    truth = truth_delay(c, link, m);
    offset = block_delay - truth;
    early = channel[c].links[link].early - (offset - backoff);
    late = (512.0 - backoff + offset) - channel[c].links[link].late;
    ok = early >= 0.0 && late >= 0.0;
    $fdisplay(win_fd[c], "%0d %0d %0d %0d %0d %.4f %.4f %.4f %.4f %.4f %0d", cycle, frame, symbol,
              backoff, mode_now[c], block_delay, truth, offset, early, late, ok);
    if ((mode_now[c] == 2 || mode_now[c] == 3) && cycle - tracking_since[c] > SYMBOL_SAMPLES &&
        frame >= 0 && frame < frames[c]) begin
      windows_checked[c]++;
      if (windows_checked[c] == 1 || early < window_margin[c]) window_margin[c] = early;
      if (late < window_margin[c]) window_margin[c] = late;
      if (!ok) begin
        windows_outside[c]++;
        if (window_check)
          fail($sformatf(
               "cycle %0d: chain %0d frame %0d symbol %0d window %.2f samples off, a path leaves the prefix",
               cycle,
               c,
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
  function automatic void watch_phase(int c, longint cycle);
    int slot;
    real in_re, in_im, out_re, out_im, cross_re, cross_im, phase, step;
    cup_pkg::eslot_t eph = probe_eph[c];
    cup_pkg::eslot_t derot = probe_derot[c];
    if (eph.slot.valid && !eph.slot.gap) begin
      slot = int'(eph.slot.t[21:16]);
      phase_input[c][slot] = eph.slot.data;
      phase_input_t[c][slot] = eph.slot.t;
    end
    if (!derot.slot.valid || derot.slot.gap) return;
    slot = int'(derot.slot.t[21:16]);
    if (phase_input_t[c][slot] != derot.slot.t) return;
    in_re  = real'(phase_input[c][slot].i);
    in_im  = real'(phase_input[c][slot].q);
    out_re = real'(derot.slot.data.i);
    out_im = real'(derot.slot.data.q);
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
      phase_valid[c] = 0;
      return;
    end
    cross_re = out_re * in_re + out_im * in_im;
    cross_im = out_im * in_re - out_re * in_im;
    phase = -$atan2(cross_im, cross_re) / (2.0 * PI);
    if (phase_valid[c] && derot.slot.t - phase_last_t[c] == 65536) begin
      phase_slots[c]++;
      step = phase - phase_last[c] - real'(derot.fcw) / 281474976710656.0;
      step = step - $floor(step + 0.5);
      if (abs_real(step) > phase_step_max[c]) phase_step_max[c] = abs_real(step);
      if (derot.slot.sw) $fdisplay(sw_fd, "phase %0d %.6f %0d", cycle, step, c);
      if (abs_real(step) > PHASE_STEP_LIMIT) begin
        phase_steps[c]++;
        if (phase_steps[c] <= 10)
          fail($sformatf(
               "cycle %0d: chain %0d NCO phase stepped by %.4f cycles on the slot of T %0d",
               cycle,
               c,
               step,
               derot.slot.t
               ));
      end
    end
    phase_last[c]   = phase;
    phase_last_t[c] = derot.slot.t;
    phase_valid[c]  = 1;
  endfunction

  // Loop corrections as they reach the derotator and the resampler, and the
  // predicted preambles that acquisition works on
  longint unsigned preambles[2][$];
  longint unsigned preamble_now[2];
  function automatic void watch_corrections(int c, longint cycle);
    cup_pkg::loop_corr_t corr = probe_corr[c];
    cup_pkg::tstamp_t preamble_t = probe_preamble_t[c];
    if (corr.update)
      $fdisplay(corr_fd[c], "%0d %0d %0d 0", cycle, longint'(corr.fcw), longint'(corr.delay));
    // The prediction follows the delay every cycle and moves on by a frame
    // once its preamble starts, so the value before each jump is kept.
    if (preamble_now[c] != 0 && (preamble_t > preamble_now[c] + 64'd6553600000 ||
                                 preamble_now[c] > preamble_t + 64'd6553600000))
      preambles[c].push_back(preamble_now[c]);
    preamble_now[c] = preamble_t;
  endfunction

  // Prediction of the preamble that an attempt reported at stamp T measured
  function automatic longint unsigned attempt_preamble(int c, longint unsigned stamp);
    longint unsigned best = 0;
    for (int n = 0; n < preambles[c].size(); n++)
    if (preambles[c][n] < stamp && preambles[c][n] > best) best = preambles[c][n];
    return best;
  endfunction

  // Frame whose arrival lies nearest to a predicted preamble
  function automatic int attempt_frame(int c, longint unsigned preamble_t);
    real cycle = real'(preamble_t) / T_ONE + real'(host.origin);
    int  best = 0;
    cycle = real'(preamble_t) / T_ONE + origin_of(cycle);
    for (int f = 0; f <= frames[c]; f++)
    if (abs_real(
            channel[c].arrival_cycle(real'(f) * FRAME_SAMPLES) - cycle
        ) < abs_real(
            channel[c].arrival_cycle(real'(best) * FRAME_SAMPLES) - cycle
        ))
      best = f;
    return best;
  endfunction

  function automatic void watch_mode(int c, longint cycle);
    int mode = int'(probe_mode[c]);
    bit running = mode == 2 || mode == 3;
    bit was = mode_now[c] == 2 || mode_now[c] == 3;
    if (running && !was) tracking_since[c] = cycle;
    if (mode == 4) saw_holdover[c] = 1;
    if (mode != mode_now[c]) begin
      mode_cycle[c].push_back(cycle);
      mode_value[c].push_back(mode);
    end
    // symbols that no mode produced are not drops
    if (mode != 3) board.gap_excused[c] = 1;
    mode_now[c] = mode;
  endfunction

  // Mode of a chain in a cycle, from its changes
  function automatic int mode_in(int c, longint cycle);
    int mode = 0;
    for (int n = 0; n < mode_cycle[c].size(); n++)
    if (mode_cycle[c][n] <= cycle) mode = mode_value[c][n];
    return mode;
  endfunction

  // A HANDOVER changes the serving chain, so the symbols that either chain
  // does not deliver from then on are not drops
  function automatic void watch_handovers(longint cycle);
    foreach (switches[n])
    if (switches[n].handover() && switches[n].expected == "apply" && switches[n].at == cycle)
      for (int c = 0; c < CHAINS; c++) board.gap_excused[c] = 1;
  endfunction

  // POLLER
  // Once per symbol: mode, loop corrections and a new metric set of every
  // chain, then the events
  task automatic poll();
    for (int c = 0; c < CHAINS; c++) if (configured[c]) poll_chain(c);
    poll_events();
  endtask

  task automatic poll_chain(int c);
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
    host.read(STATUS, status, c);
    host.read(LOOP_STATUS, loop_status, c);
    host.read(FL_CORR_LO, low, c);
    done = bus.cycle;
    eph_fcw = longint'(probe_eph[c].fcw);
    eph_delay = longint'(probe_eph[c].delay);
    eph_t = probe_eph[c].slot.t;
    host.read(FL_CORR_HI, high, c);
    fl_corr = longint'({{16{high[15]}}, high[15:0], low});
    host.read(TL_CORR_LO, low, c);
    host.read(TL_CORR_HI, high, c);
    tl_corr = longint'({high, low});
    tl_corr_samples[c] = real'(tl_corr) / 1099511627776.0;

    // truth at the input cycle of the probed slot
    input_cycle = done - ((ingest_latency[c] < 0) ? 0 : ingest_latency[c]);
    for (int back = 0; back < 64; back++)
      if (t_ring[(done-back)%T_RING] == eph_t) begin
        input_cycle = done - back;
        break;
      end
    link = link_now(c, input_cycle);
    truth_hz = channel[c].doppler_at(real'(input_cycle));
    truth = t_of(real'(input_cycle)) / T_ONE - block_epoch(c, link, real'(input_cycle)) -
        channel[c].position_via(link, real'(input_cycle), channel[c].links[link].first_path);
    host.read(TL_OFFSET, tl_offset, c);
    $fdisplay(loop_fd[c], "%0d %0d %0d %0d %0d %0d %0d %0d %.3f %.6f %0d %0d", done, status[2:0],
              loop_status, fl_corr, tl_corr, eph_t, eph_fcw, eph_delay, truth_hz, truth, link,
              $signed(tl_offset));
    residual = truth_hz - real'(eph_fcw + fl_corr) * SAMPLE_RATE / 281474976710656.0;
    error = real'(eph_delay + tl_corr) / 1099511627776.0 - truth;
    // the run drains past the last frame on noise alone
    if (status[2:0] == 3 && real'(input_cycle) < channel[c].arrival_cycle(
            real'(frames[c]) * FRAME_SAMPLES
        )) begin
      track_polls[c]++;
      if (track_polls[c] > settle_symbols && loop_status[0]) cfo_error[c].push_back(residual);
      if (track_polls[c] > settle_symbols && loop_status[1]) delay_error[c].push_back(error);
    end else track_polls[c] = 0;

    // metric set, MET_FRAME first
    host.read(MET_FRAME, word, c);
    if (word != met_last[c]) begin
      met_last[c] = word;
      metrics[0]  = word;
      for (int k = 1; k < MET_WORDS; k++) host.read(MET_FRAME + 4 * k, metrics[k], c);
      log_metrics(c, done, metrics, status[2:0]);
    end
  endtask

  task automatic poll_events();
    bit [31:0] word;
    host.read(EVQ_STATUS, word);
    for (int k = 0; k < 8 && !word[8]; k++) begin
      bit [31:0] code, data;
      bit [63:0] stamp;
      int chain;
      host.pop_event(code, stamp, data);
      chain = int'(code[9:8]);
      $fdisplay(evq_fd, "%0d %0d %0d %0d %0d", bus.cycle, code[7:0], stamp, data, chain);
      if (!code[31]) fail($sformatf("cycle %0d: EVQ_CODE 0x%08x without VALID", bus.cycle, code));
      if (chain >= CHAINS)
        fail($sformatf(
             "cycle %0d: EVQ_CODE 0x%08x names a chain that the build lacks", bus.cycle, code));
      else if (code[7:0] == 8'h0C || code[7:0] == 8'h0D) begin
        bit [31:0] cfo, timing;
        int frame;
        frame = (code[7:0] == 8'h0D) ? int'(data) :
            attempt_frame(chain, attempt_preamble(chain, stamp));
        host.read(ACQ_CFO, cfo, chain);
        host.read(ACQ_TIMING, timing, chain);
        $fdisplay(acq_fd[chain], "%0d %0d %0d %0d %0d %0d", bus.cycle, frame, code[7:0] == 8'h0C,
                  $signed(cfo), $signed(timing), attempt_preamble(chain, stamp));
      end
      event_cycle.push_back(bus.cycle);
      event_code.push_back(int'(code[7:0]));
      event_chain.push_back(chain);
      event_t.push_back(stamp);
      event_data.push_back(data);
      host.read(EVQ_STATUS, word);
    end
  endtask

  function automatic void log_metrics(int c, longint cycle, bit [31:0] metrics[MET_WORDS],
                                      bit [2:0] mode);
    int frame = int'($signed(16'(metrics[0][15:0] - 16'(board.frame_base))));
    real m = real'(frame) * FRAME_SAMPLES;
    int link = channel[c].link_of(m);
    real arrival = channel[c].arrival_via(link, m);
    real truth_t = t_of(arrival);
    longint unsigned arrival_t = {metrics[2], metrics[1]};
    $fdisplay(met_fd[c], "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %.3f %0d %0d %0d %0d %0d",
              cycle, metrics[0], arrival_t, $signed(metrics[3]), metrics[4], metrics[5], metrics[6],
              metrics[7], metrics[8], metrics[9], round_long(truth_t), channel[c].doppler_at(arrival
              ), link, $signed(metrics[10]), $signed(metrics[11]), metrics[12], metrics[13]);
    if (c == 0 && metrics[0][31] && !first_profile.exists(frame))
      first_profile[frame] = metrics[13];
    // A set read in the first symbols of TRACK belongs to the frame that was
    // acquired, whose preamble was measured before the re-anchor
    if (metrics[0][31] && metrics[13][8] && mode == 3 && track_polls[c] > 4 && frame >= 0 &&
        frame < frames[c])
      arrival_error[c].push_back((real'(arrival_t) - truth_t) / T_ONE);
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
  function automatic void log_ctrl(int c, longint done, bit [31:0] value);
    ctrl_from[c].push_back(done + 1);
    ctrl_value[c].push_back(value);
  endfunction

  task automatic set_ctrl(int c, bit [31:0] value, output longint done);
    host.set_ctrl(value, done, c);
    log_ctrl(c, done, value);
  endtask

  function automatic bit [31:0] enable_word(int c);
    return CTRL_ENABLE | (chain_text(c, "acq_bypass", "on") == "on" ? CTRL_ACQ_BYPASS : 0);
  endfunction

  task automatic frame_config(int c, int f);
    host.frame_config(mod_code(chain_per_frame(c, "mods", "qpsk", f)), int'(to_long(
                      chain_per_frame(c, "wiener_set", "0", f))), int'(to_long(
                      chain_per_frame(c, "zc_root", "25", f))), int'(to_long(
                      chain_per_frame(c, "llr_scale", "64", f))), int'(to_long(
                      chain_per_frame(c, "backoff", "128", f))), c);
  endtask

  // Frame of a chain's next preamble after a cycle
  function automatic int next_frame(int c, longint cycle);
    for (int f = 0; f < frames[c]; f++)
    if (channel[c].arrival_cycle(real'(f) * FRAME_SAMPLES) > cycle) return f;
    return frames[c];
  endfunction

  longint segment_start [2];
  longint segment_span;
  longint segment_starts[2] [$];  // every segment start armed, for the activation events

  task automatic arm_next_segment(int c);
    fit[c].fit(real'(segment_start[c]), real'(segment_span));
    host.arm_segment(fit[c], segment_start[c], c);
    segment_starts[c].push_back(segment_start[c]);
  endtask

  // Acquisition and loop registers that the case sets, as raw words; chain 1
  // takes the satb_ key where the case gives one
  task automatic write_settings(int c);
    foreach (SETTING_LIST[n]) begin
      string  text;
      string  key = SETTING_LIST[n].key;
      longint value = 0;
      if (c == 1 && cfg.has_value(chain_key(1, key))) key = chain_key(1, key);
      if (!cfg.has_value(key)) continue;
      text = cfg.text(key, "0");
      if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X"))
        void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
      else value = to_long(text);
      host.write_quiet(SETTING_LIST[n].key.toupper(), SETTING_LIST[n].offset, 32'(value), c);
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
    $fdisplay(targets_fd[0], "t_steps_off_nominal %0d 0 %0d", steer_steps, steer_steps > 0);
    $fdisplay(targets_fd[0], "t_first_steer_cycle %0d %0d %0d", steer_first, first_due,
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

  // Configuration, epoch, first segment and enable of every configured chain
  // after a reset release. The chains' segments start together.
  task automatic bring_up();
    bit [31:0] value;
    longint done;
`ifdef TB_STEER
    write_time_base();
`endif
    // Without segments the delay is zero, so the TX epoch written holds the
    // delay of frame 0, and the enable follows the first writes
    if (!ephemeris_on) begin
      for (int c = 0; c < CHAINS; c++) begin
        if (!configured[c]) continue;
        frame_config(c, 0);
        host.epoch_shift =
            -round_long((channel[c].arrival_cycle(0.0) - real'(tx_epoch[c])) * T_ONE);
        host.tx_epoch(tx_epoch[c], c);
      end
    end
    for (int c = 0; c < CHAINS; c++) begin
      int f = next_frame(c, bus.cycle + SEGMENT_LEAD);
      if (!configured[c] || !ephemeris_on) continue;
      frame_config(c, (f < frames[c]) ? f : frames[c] - 1);
      host.tx_epoch(tx_epoch[c], c);
      segment_start[c] = bring_up_base + SEGMENT_LEAD;
      arm_next_segment(c);
    end
    if (ephemeris_on) host.wait_cycle(bring_up_base + SEGMENT_LEAD + 8);
    for (int c = 0; c < CHAINS; c++) begin
      if (!configured[c] || !ephemeris_on) continue;
      host.read(EPH_STATUS, value, c);
      if (!value[0])
        fail($sformatf(
             "chain %0d: ephemeris segment not active at cycle %0d (EPH_STATUS %0x)",
             c,
             bus.cycle,
             value
             ));
      segment_start[c] += segment_span;
      arm_next_segment(c);
    end
    for (int c = 0; c < CHAINS; c++) if (configured[c]) write_settings(c);
    if (cfg.is_set("load_step") && !cfg.is_set("load_at")) load_epoch();
    for (int c = 0; c < CHAINS; c++)
      if (configured[c] && enable_at[c] == 0) begin
        set_ctrl(c, enable_word(c), done);
        if (c == 0) enable_done = done;
      end
  endtask

  // EPOCH LOAD
  // The second PPS edge takes the load. With load_epoch it is T of that
  // edge, loaded before the bring-up. With load_step it moves T while the
  // first segment is active and the chain disabled, and the enable follows
  // load_enable cycles after the edge. The host learns the new origin of T
  // from TB_T, read once before and once after the edge.
  task automatic load_epoch();
    bit [63:0] t_before, t_after;
    longint read_before, read_after, latency, load_edge, moved;
    bit step = cfg.is_set("load_step");
    longint epoch;
    hold_poll();
    load_edge = longint'($ceil(pps_source.edge_cycle(1)));
    if (bus.cycle + 100 > load_edge)
      $fatal(1, "the load edge at cycle %0d comes too soon", load_edge);
    host.read_t(t_before, read_before);
    latency = read_before - host.origin - longint'(t_before >> 16);
    epoch = step ? host.host_t(load_edge) + cfg.whole("load_step", 0) : cfg.whole("load_epoch", 0);
    host.write64("TB_EPOCH", TB_EPOCH_LO, 64'(epoch) << 16);
    if (cfg.is_set("load_lead")) command_load(cfg.whole("load_lead", 0));
    else host.write_quiet("TB_CMD", TB_CMD, 32'h1);
    host.wait_cycle(load_edge + 20);
    host.read_t(t_after, read_after);
    if (t_after[15:0] != 0)
      fail($sformatf("T 0x%016x after the epoch load has a fraction", t_after));
    moved = host.origin - (read_after - latency - longint'(t_after >> 16));
    host.origin -= moved;
    $display("epoch load at cycle %0d: T moved by %0d samples, T = %0d at cycle %0d", load_edge,
             moved, longint'(t_after >> 16), read_after - latency);
    if (step) begin
      real shift;
      // load_follow on: the load edge misses the frequency range, so the
      // next edge loads the epoch plus one second by itself, and the enable
      // follows that edge
      if (cfg.text("load_follow", "off") == "on") begin
        longint follow_moved;
        load_edge = longint'($ceil(pps_source.edge_cycle(2)));
        host.wait_cycle(load_edge + 20);
        host.read_t(t_after, read_after);
        follow_moved = host.origin - (read_after - latency - longint'(t_after >> 16));
        host.origin -= follow_moved;
        moved += follow_moved;
        $display("follow-on load at cycle %0d: T moved by %0d samples, T = %0d at cycle %0d",
                 load_edge, follow_moved, longint'(t_after >> 16), read_after - latency);
        if (follow_moved == 0) fail("no follow-on load moved T");
      end
      // The active segment was fitted on the old time line, so its delay
      // moves with T. The TX epoch takes that move, which keeps the receive
      // time of every TX sample where the channel puts it.
      shift = fit_first[0].predicted_delay(real'(load_edge + moved)) -
          fit_first[0].predicted_delay(real'(load_edge));
      host.epoch_shift += round_long(shift * T_ONE);
      load_epoch_moved = real'(round_long(shift * T_ONE)) / T_ONE;
      for (int c = 0; c < CHAINS; c++) if (configured[c]) host.tx_epoch(tx_epoch[c], c);
      host.wait_cycle(load_edge + cfg.whole("load_enable", 100) - 2);
    end else bring_up_base = bus.cycle;
    poll_hold = 0;
  endtask

  // load_lead N: the LOAD_EPOCH write completes exactly N cycles before the
  // cycle of the load edge, the one at whose end i_pps is first sampled high.
  // The edge must fall between clock edges, or that cycle would be a race.
  task automatic command_load(longint lead);
    real edge_at = pps_source.edge_cycle(1);
    longint edge_cycle = longint'($floor(edge_at));
    longint done;
    if (edge_at == $floor(edge_at) || cfg.number("pps_jitter_ns", 0.0) != 0.0)
      $fatal(1, "load_lead needs a PPS edge without jitter between two clock edges");
    host.command_at("TB_CMD", TB_CMD, 32'h1, edge_cycle - lead, done);
    $display("LOAD_EPOCH completed in cycle %0d, %0d cycles before the load edge in cycle %0d",
             done, edge_cycle - done, edge_cycle);
    if (done != edge_cycle - lead)
      fail($sformatf("LOAD_EPOCH completed in cycle %0d, not %0d", done, edge_cycle - lead));
  endtask

  // A chain whose enable the case puts later, on its exact cycle
  task automatic enable_chain(int c);
    longint done;
    hold_poll();
    host.wait_cycle(enable_at[c] - 2);
    set_ctrl(c, enable_word(c), done);
    $display("chain %0d enabled in cycle %0d", c, done);
    enable_at[c] = 0;
    poll_hold = 0;
  endtask

  // Keep a pending segment armed behind the active one
  task automatic service_segments(int c);
    bit [31:0] value;
    if (!ephemeris_on || sat_switch_unfollowed(c)) return;
    host.read(EPH_STATUS, value, c);
    if (!value[1] && host.host_t(
            bus.cycle
        ) + MIN_LEAD + 1000 < host.host_t(
            segment_start[c] + segment_span
        )) begin
      segment_start[c] += segment_span;
      arm_next_segment(c);
    end
  endtask

  task automatic datapath_reset(int c, longint length, bit need_packet);
    bit [31:0] value;
    longint done;
    bit [31:0] running = host.ctrl[c];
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
    host.read(IN_DROP_COUNT, drops_before, c);
    set_ctrl(c, running | CTRL_DP_RESET, done);
    reset_done = done;
    // The mode machine is reset from cycle done + 2 and shows DISABLED a cycle later
    host.wait_cycle(done + 3);
    host.read(STATUS, value, c);
    if (!value[9]) fail($sformatf("STATUS 0x%08x: DP_RESET_ACTIVE low during the reset", value));
    if (value[2:0] != 0) fail($sformatf("STATUS 0x%08x: mode not DISABLED in reset", value));
    board.gap_excused[c] = 1;
    host.wait_cycle(done + length);
    first_cycle_seen = 0;
    set_ctrl(c, running, done);
    first_dp_cycle = done + 2;
    first_dp_chain = c;
    bus.sink_hold <= 0;
    @(posedge clk);
    // setup phase in cycle done + 2, the first cycle after the reset
    host.read(STATUS, value, c);
    if (value[9]) fail($sformatf("STATUS 0x%08x: DP_RESET_ACTIVE after the reset", value));
    if (!first_cycle_seen) fail("first cycle after the datapath reset not monitored");
    if (need_packet && !packet_open_after_dp)
      fail("no LLR packet open at the end of the datapath reset");
    else if (need_packet && !llr_after_dp_reset)
      fail($sformatf(
           "cycle %0d: no LLR handshake in the first cycle after the datapath reset", first_dp_cycle
           ));

    // Every sample of the cycles in effect is dropped, and only those
    host.read(IN_DROP_COUNT, drops_after, c);
    if (drops_after - drops_before != first_dp_cycle - 1 - reset_done)
      fail($sformatf(
           "IN_DROP_COUNT rose by %0d over the datapath reset, %0d samples driven in effect",
           drops_after - drops_before,
           first_dp_cycle - 1 - reset_done
           ));
    $display(
        "chain %0d datapath reset: in effect cycles %0d to %0d, LLR handshake in the first cycle after: %0d",
        c, reset_done + 1, first_dp_cycle - 1, llr_after_dp_reset);
    poll_hold = 0;
  endtask

  // ENABLE cleared for a while, then set again with a STATUS read in the first enabled cycle
  task automatic disable_pause(int c, longint length);
    bit [31:0] value;
    longint done, off_done;
    bit [31:0] running = host.ctrl[c];
    bit [31:0] drops_before, drops_after;
    hold_poll();
    host.read(IN_DROP_COUNT, drops_before, c);
    set_ctrl(c, running & ~CTRL_ENABLE, done);
    off_done = done;
    host.wait_cycle(done + 4);
    host.read(STATUS, value, c);
    if (value[2:0] != 0) fail($sformatf("STATUS 0x%08x: mode not DISABLED while disabled", value));
    board.gap_excused[c] = 1;
    host.wait_cycle(off_done + length);
    first_cycle_seen = 0;
    set_ctrl(c, running, done);
    first_dp_cycle = done + 1;
    first_dp_chain = c;
    // setup phase in cycle done + 1, the first enabled cycle
    host.read(STATUS, value, c);
    if (value[9]) fail($sformatf("STATUS 0x%08x: DP_RESET_ACTIVE after a disable", value));
    if (!first_cycle_seen) fail("first cycle after the disable not monitored");
    host.read(STATUS, value, c);
    if (value[2:0] != ((running & CTRL_ACQ_BYPASS) ? 2 : 1))
      fail($sformatf("STATUS 0x%08x: mode after the enable", value));
    host.read(IN_DROP_COUNT, drops_after, c);
    if (drops_after - drops_before > done - off_done + 2 ||
        drops_after - drops_before + 2 < done - off_done)
      fail($sformatf(
           "IN_DROP_COUNT rose by %0d over a disable of %0d cycles",
           drops_after - drops_before,
           done - off_done
           ));
    $display("chain %0d disable: cycles %0d to %0d", c, off_done + 1, done);
    poll_hold = 0;
  endtask

  // RESTARTS
  // Each restart clears ENABLE of chain 0 and sets it again length cycles
  // later, with ACQ_BYPASS as its last field says. A frame field other than
  // "-" restarts the transmitter too: from the disable on, the channel sends
  // on a new TX epoch that puts that frame's preamble lead samples after the
  // enable, and the host writes the epoch before the enable. The disable
  // comes at a cycle, at F/S/K, at eN (N cycles after the first enable) or at
  // lF/S/N (N cycles after the LLR packet of frame F symbol S has left).
  task automatic run_restarts();
    string items[$];
    split_list(cfg.text("restarts", ""), items);
    foreach (items[n]) begin
      string fields[$];
      string at;
      longint length, off_done, on_cycle, done;
      bit [31:0] word;
      split_text(items[n], ":", fields);
      if (fields.size() != 5 || (fields[4] != "acq" && fields[4] != "bypass"))
        $fatal(1, "bad restart item %s", items[n]);
      at = fields[0];
      length = to_long(fields[1]);
      if (at[0] == "e") host.wait_cycle(enable_done + to_long(at.substr(1, at.len() - 1)) - 2);
      else if (at[0] == "l") begin
        string parts[$];
        split_text(at.substr(1, at.len() - 1), "/", parts);
        while (!board.was_delivered(
            0, int'(to_long(parts[0])), int'(to_long(parts[1]))
        ) || board.in_packet)
        @(posedge clk);
        host.wait_cycle(bus.cycle + to_long(parts[2]) - 2);
      end else host.wait_cycle(parse_time(at) - 2);
      hold_poll();
      set_ctrl(0, host.ctrl[0] & ~CTRL_ENABLE, off_done);
      board.gap_excused[0] = 1;
      on_cycle = off_done + length;
      word = CTRL_ENABLE | ((fields[4] == "bypass") ? CTRL_ACQ_BYPASS : 0);
      if (fields[2] != "-") begin
        int link;
        void'(channel[0].restart(real'(tx_epoch[0]), bus.cycle + 4));
        link = channel[0].links.size() - 1;
        channel[0].place(link, real'(to_long(fields[2])) * FRAME_SAMPLES, real'(on_cycle + to_long(
                         fields[3])));
        tx_epoch[0] = longint'(channel[0].links[link].tx_epoch);
        $display("restart %0d: TX epoch %0d from cycle %0d, frame %s at cycle %.1f", n,
                 tx_epoch[0], bus.cycle + 4, fields[2], channel[0].arrival_via(
                 link, real'(to_long(fields[2])) * FRAME_SAMPLES));
        host.wait_cycle(on_cycle - 8);
        host.tx_epoch(tx_epoch[0]);
      end
      host.wait_cycle(on_cycle - 2);
      set_ctrl(0, word, done);
      $display("restart %0d: disabled from cycle %0d, enabled in cycle %0d", n, off_done + 1, done);
      poll_hold = 0;
    end
  endtask

  task automatic block_reset(longint length);
    bit [31:0] value;
    longint release_cycle;
    hold_poll();
    @(posedge clk);
    rst_block <= 1;
    $fdisplay(regs_fd[0], "%0d RESET 0", bus.cycle + 1);
    if (CHAINS > 1) $fdisplay(regs_fd[1], "%0d RESET 0", bus.cycle + 1);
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
    bring_up_base = release_cycle;
    host.ctrl = '{0, 0};
    board.block_reset();
    $fdisplay(regs_fd[0], "%0d RESET 1", release_cycle);
    if (CHAINS > 1) $fdisplay(regs_fd[1], "%0d RESET 1", release_cycle);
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

  // SW_STATUS fields
  function automatic bit entry_armed(bit [31:0] status, int entry);
    return (entry < 4) ? status[entry] : status[12+entry-4];
  endfunction

  function automatic int last_index(bit [31:0] status);
    return int'(status[6:4]);
  endfunction

  task automatic arm_switch(int n);
    tb_switch_item item = switches[n];
    bit [31:0] status;
    longint done;
    hold_poll();
    if (item.kind == "sat") begin
      fit_second[item.chain].fit(real'(item.at), real'(segment_span));
      host.stage_segment(fit_second[item.chain], item.at, item.doppler, item.delay, item.chain);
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
          eph_fd[item.chain],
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
    $fdisplay(sw_fd, "arm %0d %0d %s %0d %0d %0d %0d %0d %0d %0d %s %0d %0d", done, last_index(
              status), item.handover() ? "handover" : item.kind, 64'(host.host_t(item.at)) << 16,
              item.at - done, item.link, item.config_word[1], 64'(host.host_t(item.epoch_cycle
              )) << 16, item.config_word[2], item.config_word[26:16], item.expected, status,
              item.chain);
    if (item.expected == "reject") begin
      if (!status[8] || status[9] != item.reason[0] ||
          (!item.reason[0] && status[10] != item.reason[1]) ||
          ((CHAINS > 1 || item.reason[3]) && status[11] != item.reason[3]))
        fail($sformatf(
             "switch %0d: SW_STATUS 0x%08x after an ARM that must be rejected (reason %b)",
             n,
             status,
             item.reason
             ));
    end else begin
      item.index = last_index(status);
      if (status[8] || !entry_armed(status, item.index))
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
      $fdisplay(sw_fd, "cancel %0d %0d %0d %0d", done, item.index, status, item.chain);
      if (entry_armed(status, item.index))
        fail($sformatf("switch %0d: entry %0d still armed after CANCEL", n, item.index));
    end else begin
      host.write("SW_CMD", SW_CMD, SW_CLEAR_ALL, done);
      host.wait_cycle(done + 8);
      host.read(SW_STATUS, status);
      $fdisplay(sw_fd, "clear %0d %0d %0d", done, status, item.chain);
      if (status[3:0] != 0 || status[15:12] != 0)
        fail($sformatf("SW_STATUS 0x%08x after CLEAR_ALL", status));
    end
  endtask

  // A satellite switch discards the pending segment, and until the host has
  // taken up the new orbit an empty pending bank must not be refilled from
  // the old one
  function automatic bit sat_switch_unfollowed(int c);
    foreach (switches[n])
    if (switches[n].kind == "sat" && switches[n].expected == "apply" && switches[n].chain == c &&
        !switch_passed.exists(n) && bus.cycle >= switches[n].at)
      return 1;
    return 0;
  endfunction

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
        fit[item.chain] = fit_second[item.chain];
        segment_start[item.chain] = item.at;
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

  function automatic void check_acquisition(int c, int unsigned seen[string]);
    string items[$];
    int attempt = 0;
    int successes = 0;
    int fails = 0;
    string fail_key = chain_key(c, "expect_acq_fail");
    string success_key = chain_key(c, "expect_acq_success");
    string holdover_key = chain_key(c, "expect_holdover");
    foreach (event_code[n]) begin
      if (event_chain[n] != c) continue;
      if (event_code[n] == 'h0C) successes++;
      if (event_code[n] == 'h0D) fails++;
    end
    if (cfg.has_value(fail_key)) begin
      if (!in_bounds(fail_key, seen["ACQ_FAIL_COUNT"]))
        fail($sformatf(
             "chain %0d: ACQ_FAIL_COUNT %0d, expected %s",
             c,
             seen["ACQ_FAIL_COUNT"],
             cfg.text(
                 fail_key, ""
             )
             ));
      if (fails != seen["ACQ_FAIL_COUNT"])
        fail($sformatf(
             "chain %0d: %0d ACQ_FAIL events, ACQ_FAIL_COUNT %0d", c, fails, seen["ACQ_FAIL_COUNT"]
             ));
    end
    if (cfg.has_value(success_key)) begin
      if (!in_bounds(success_key, seen["ACQ_SUCCESS_COUNT"]))
        fail($sformatf(
             "chain %0d: ACQ_SUCCESS_COUNT %0d, expected %s",
             c,
             seen["ACQ_SUCCESS_COUNT"],
             cfg.text(
                 success_key, ""
             )
             ));
      if (successes != seen["ACQ_SUCCESS_COUNT"])
        fail($sformatf(
             "chain %0d: %0d ACQ_DONE events, ACQ_SUCCESS_COUNT %0d",
             c,
             successes,
             seen["ACQ_SUCCESS_COUNT"]
             ));
    end

    // outcomes in event order, fail:F naming the frame of a failure
    split_list(cfg.text(chain_key(c, "acq_sequence"), ""), items);
    foreach (event_code[n]) begin
      string parts[$];
      string seen_kind;
      if (event_chain[n] != c || (event_code[n] != 'h0C && event_code[n] != 'h0D)) continue;
      seen_kind = (event_code[n] == 'h0C) ? "ok" : "fail";
      if (attempt < items.size()) begin
        split_text(items[attempt], ":", parts);
        if (parts[0] != seen_kind)
          fail(
              $sformatf(
              "chain %0d: acquisition attempt %0d: %s, expected %s", c, attempt, seen_kind, parts[0]
              ));
        else if (seen_kind == "fail" && parts.size() > 1 && event_data[n] != to_long(parts[1]))
          fail($sformatf(
               "chain %0d: acquisition attempt %0d failed on frame %0d, expected frame %s",
               c,
               attempt,
               event_data[n],
               parts[1]
               ));
      end
      attempt++;
    end
    if (attempt < items.size())
      fail($sformatf(
           "chain %0d: %0d acquisition attempts reported, %0d expected", c, attempt, items.size()));

    if (cfg.text(holdover_key, "off") != "off") begin
      bit timeout = 0;
      longint last_block = 0;
      bit after = 0;
      foreach (event_code[n]) if (event_chain[n] == c && event_code[n] == 'h0F) timeout = 1;
      foreach (channel[c].block_end[n])
      if (channel[c].block_end[n] > last_block) last_block = channel[c].block_end[n];
      foreach (board.symbol_cycle[n])
      if (board.symbol_chain[n] == c && board.symbol_cycle[n] > last_block) after = 1;
      if (!saw_holdover[c]) fail($sformatf("chain %0d: the mode never reached HOLDOVER", c));
      if (seen["LOCK_LOST_COUNT"] == 0) fail($sformatf("chain %0d: LOCK_LOST_COUNT is zero", c));
      if (cfg.text(holdover_key, "off") == "timeout" && !timeout)
        fail($sformatf("chain %0d: no HOLDOVER_TIMEOUT event", c));
      if (!after && cfg.text(chain_key(c, "expect_llr_after_blockage"), "on") == "on")
        fail($sformatf(
             "chain %0d: no LLR symbol delivered after the blockage ended at cycle %0d",
             c,
             last_block
             ));
    end
  endfunction

  // Chain 0's counters (NAME=value or NAME=lo:hi), the first of its mode
  // changes, its symbols delivered (frame:first:last) and, in the
  // single-chain build, its frames delivered whole
  function automatic void check_expected(int unsigned seen[string]);
    string items[$];
    string modes = "";
    string expect_modes = cfg.text("expect_modes", "");
    split_list(cfg.text("expect_counters", ""), items);
    foreach (items[n]) begin
      string parts[$];
      string range[$];
      longint low, high;
      split_text(items[n], "=", parts);
      if (parts.size() != 2 || !seen.exists(parts[0]))
        $fatal(1, "bad expect_counters item %s", items[n]);
      split_text(parts[1], ":", range);
      low  = to_long(range[0]);
      high = to_long(range[range.size()-1]);
      if (seen[parts[0]] < low || seen[parts[0]] > high)
        fail($sformatf("%s %0d, expected %s", parts[0], seen[parts[0]], parts[1]));
    end
    for (int n = 0; n < mode_value[0].size(); n++)
    modes = {modes, (n > 0) ? "," : "", $sformatf("%0d", mode_value[0][n])};
    $display("modes of chain 0: %s", modes);
    if (modes.len() < expect_modes.len() || (expect_modes != "" && modes.substr(
            0, expect_modes.len() - 1
        ) != expect_modes))
      fail($sformatf("modes of chain 0 %s, expected to begin with %s", modes, expect_modes));
    split_list(cfg.text("expect_delivered", ""), items);
    foreach (items[n]) begin
      string parts[$];
      split_text(items[n], ":", parts);
      for (int k = int'(to_long(parts[1])); k <= int'(to_long(parts[2])); k++)
      if (!board.was_delivered(0, int'(to_long(parts[0])), k))
        fail($sformatf("frame %s symbol %0d not delivered", parts[0], k));
    end
    split_list(cfg.text("expect_profiles", ""), items);
    foreach (items[n]) begin
      string parts[$];
      int frame;
      split_text(items[n], ":", parts);
      frame = int'(to_long(parts[0]));
      if (!first_profile.exists(frame)) fail($sformatf("no metric set of frame %0d", frame));
      else if (first_profile[frame][7:0] != to_long(parts[1]))
        fail(
            $sformatf(
            "frame %0d: MET_PROFILE 0x%0x, expected COUNT %s", frame, first_profile[frame], parts[1]
            ));
    end
    if (CHAINS > 1) return;
    split_list(cfg.text("expect_whole", ""), items);
    foreach (items[n]) begin
      string parts[$];
      split_text(items[n], ":", parts);
      if (board.symbols_of(0, int'(to_long(parts[1]))) != 127)
        fail($sformatf(
             "%0d LLR symbols of frame %s, expected all 127",
             board.symbols_of(
                 0, int'(to_long(parts[1]))
             ),
             parts[1]
             ));
    end
  endfunction

  // SWITCH OUTCOMES
  function automatic void check_switches(int unsigned common[string]);
    int applied = 0;
    int rejected = 0;
    if (CHAINS > 1)
      foreach (switches[n])
      if (switches[n].expected == "apply" && switches[n].at <= end_cycle) check_applied_event(n);
    foreach (switches[n]) begin
      tb_switch_item item = switches[n];
      string outcome = (item.marks > 0) ? "applied" : "not applied";
      if (item.handover()) outcome = (item.applied_t >= 0) ? "applied" : "not applied";
      $fdisplay(sw_fd, "result %0d %s %0d", n, outcome, item.chain);
      if (item.expected == "reject") rejected++;
      // an entry still armed at the end of the run
      if (item.expected == "apply" && item.at > end_cycle) begin
        if (item.marks > 0 || item.applied_t >= 0)
          fail($sformatf("switch %0d for cycle %0d applied early", n, item.at));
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
        foreach (event_code[k])
        if (CHAINS > 1 && event_code[k] == 'h09 && event_chain[k] == item.chain && event_t[k] >= 64'(host.host_t(
                item.at
            )) << 16 && event_t[k] < (64'(host.host_t(
                item.at
            )) << 16) + 64'(8 * 65536))
          fail($sformatf("switch %0d (%s): SW_APPLIED event at its time", n, item.expected));
        continue;
      end
      applied++;
      if (item.handover()) begin
        if (item.marks != 0) fail($sformatf("HANDOVER %0d marked %0d slots", n, item.marks));
        continue;
      end
      if (item.marks != 1) begin
        fail($sformatf("switch %0d at cycle %0d: %0d marked slots", n, item.at, item.marks));
        continue;
      end
      if (cfg.text("pps", "off") != "on") begin
        $fdisplay(targets_fd[item.chain], "switch%0d_mark_error %0d 0 %0d", n,
                  item.mark_cycle - item.at, item.mark_cycle == item.at);
        if (item.mark_cycle != item.at)
          fail($sformatf(
               "switch %0d: applied on input cycle %0d, commanded cycle %0d",
               n,
               item.mark_cycle,
               item.at
               ));
      end else begin
        // A steered T reaches SW_TIME away from the commanded cycle
        $fdisplay(targets_fd[item.chain], "switch%0d_mark_error %0d 0 %0d", n,
                  item.mark_cycle - item.due_cycle, item.mark_cycle == item.due_cycle);
        $fdisplay(targets_fd[item.chain], "switch%0d_due_offset %0d 0 1", n,
                  item.due_cycle - item.at);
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
      if (common["SW_APPLIED_COUNT"] != applied)
        fail($sformatf("SW_APPLIED_COUNT %0d, expected %0d", common["SW_APPLIED_COUNT"], applied));
      if (common["SW_REJECTED_COUNT"] != rejected)
        fail($sformatf("SW_REJECTED_COUNT %0d, expected %0d", common["SW_REJECTED_COUNT"], rejected
             ));
    end
  endfunction

  // SW_APPLIED of an applied entry: its chain, its index and the T of its
  // commanded sample, the first T at or after SW_TIME
  function automatic void check_applied_event(int n);
    tb_switch_item item = switches[n];
    longint unsigned sw_t = 64'(host.host_t(item.at)) << 16;
    int found = 0;
    foreach (event_code[k])
    if (event_code[k] == 'h09 && event_chain[k] == item.chain && int'(event_data[k]) == item.index &&
        event_t[k] >= sw_t && event_t[k] < sw_t + 64'(8 * 65536) &&
        (found == 0 || event_t[k] < item.applied_t)) begin
      item.applied_t = event_t[k];
      found++;
    end
    if (found == 0) begin
      fail($sformatf(
           "switch %0d (%s of chain %0d, entry %0d): no SW_APPLIED event at T %0d",
           n,
           item.kind,
           item.chain,
           item.index,
           sw_t
           ));
      return;
    end
    $fdisplay(targets_fd[item.chain], "switch%0d_applied_t_error %0d 0 %0d", n,
              longint'(item.applied_t - sw_t), cfg.text("pps", "off"
              ) == "on" || item.applied_t == sw_t);
    if (cfg.text("pps", "off") != "on" && item.applied_t != sw_t)
      fail($sformatf(
           "switch %0d (%s of chain %0d): SW_APPLIED at T %0d, commanded T %0d",
           n,
           item.kind,
           item.chain,
           item.applied_t,
           sw_t
           ));
  endfunction

  // A frame is full after a switch when its first path arrives after the
  // applied sample. The second full frame must be whole: on the port when the
  // chain serves it, else in TRACK. The first full frame may be delivered, and
  // a frame that straddles the switch or lies before it may not.
  function automatic void check_resume(int n);
    tb_switch_item item = switches[n];
    int c = item.chain;
    int link = channel[c].link_index(real'(item.at));
    int first_full = 0;
    longint settle = item.at + 30000;
    real second_start;
    while (channel[c].arrival_via(
        link, real'(first_full) * FRAME_SAMPLES
    ) < real'(item.at))
    first_full++;
    if (first_full + 1 >= frames[c]) begin
      fail($sformatf(
           "switch %0d: the run ends before frame %0d, the second full frame", n, first_full + 1));
      return;
    end
    foreach (switches[j])
    if (j != n && switches[j].expected == "apply" && switches[j].chain == c &&
        switches[j].at > item.at && switches[j].at < channel[c].arrival_via(
            link, real'(first_full + 2) * FRAME_SAMPLES
        ))
      return;
    second_start = channel[c].arrival_via(link, real'(first_full + 1) * FRAME_SAMPLES);
    if (belongs(c, second_start) != 1) begin
      // A chain that does not serve shows it by its mode when the first data
      // symbol has passed the FFT and the channel estimator, well inside four
      // symbols of the frame's start
      longint due = longint'(second_start) + 4 * SYMBOL_SAMPLES;
      if (mode_in(c, due) != 3)
        fail($sformatf(
             "switch %0d: chain %0d in mode %0d at frame %0d symbol 1, the second full frame",
             n,
             c,
             mode_in(
                 c, due
             ),
             first_full + 1
             ));
      $fdisplay(targets_fd[c], "switch%0d_track_frame %0d %0d %0d", n, first_full + 1,
                first_full + 1, mode_in(c, due) == 3);
      return;
    end
    if (board.symbols_of(c, first_full + 1) != 127)
      fail($sformatf(
           "switch %0d: %0d LLR symbols of chain %0d frame %0d, the second full frame after it",
           n,
           board.symbols_of(
               c, first_full + 1
           ),
           c,
           first_full + 1
           ));
    foreach (board.symbol_cycle[k])
    if (board.symbol_chain[k] == c && board.symbol_cycle[k] > settle &&
        board.symbol_frame[k] < first_full)
      fail($sformatf(
           "switch %0d: frame %0d symbol delivered at cycle %0d, before the first full frame",
           n,
           board.symbol_frame[k],
           board.symbol_cycle[k]
           ));
    $fdisplay(targets_fd[c], "switch%0d_llr_frame %0d %0d 1", n, first_full + 1, first_full + 1);
  endfunction

  // OUTPUT SELECTION
  // Applied HANDOVER entries in the order of their times
  function automatic void applied_handovers(ref tb_switch_item list[$]);
    list.delete();
    foreach (switches[n])
    if (switches[n].handover() && switches[n].expected == "apply" && switches[n].at <= end_cycle)
    begin
      int place = list.size();
      while (place > 0 && list[place-1].at > switches[n].at) place--;
      list.insert(place, switches[n]);
    end
  endfunction

  // Those that move the serving chain. A HANDOVER naming the chain that
  // serves changes nothing, T_h included.
  function automatic void moving_handovers(ref tb_switch_item list[$]);
    tb_switch_item all[$];
    int serving = 0;
    applied_handovers(all);
    list.delete();
    foreach (all[n])
    if (all[n].chain != serving) begin
      serving = all[n].chain;
      list.push_back(all[n]);
    end
  endfunction

  // Whether a frame of chain c that starts at cycle commit belongs to the
  // serving chain by its T when its first data symbol reaches the selector:
  // 1 or 0, and -1 where a HANDOVER lies too close to judge.
  function automatic int belongs(int c, real commit);
    tb_switch_item list[$];
    int serving = 0;
    int previous = 0;
    longint last_at = -1;
    int last_chain = 0;
    moving_handovers(list);
    foreach (list[n]) begin
      if (real'(list[n].at) <= commit + real'(SYMBOL_SAMPLES)) begin
        previous = serving;
        serving = list[n].chain;
        last_at = list[n].at;
        last_chain = list[n].chain;
      end else if (real'(list[n].at) < commit + 30000.0) return -1;
    end
    if (last_at < 0) return c == 0;
    if (abs_real(commit - real'(last_at)) < COMMIT_MARGIN) return -1;
    return (commit >= real'(last_at)) ? c == last_chain : c == previous;
  endfunction

  // Frame number of TUSER or an event, with the frames before TX sample 0 below zero
  function automatic int signed_frame(int frame);
    return (frame >= 32768) ? frame - 65536 : frame;
  endfunction

  // Receive cycle of symbol s of frame f of a chain, which orders the symbols of both chains
  function automatic real symbol_arrival(int c, int f, int s);
    return channel[c].arrival_cycle(real'(f) * FRAME_SAMPLES + real'(s) * SYMBOL_SAMPLES);
  endfunction

  // Value or lo:hi of one chain in a comma-separated per-chain list
  function automatic bit chain_bounds(string key, int c, longint value);
    string items[$];
    string parts[$];
    split_list(cfg.text(key, ""), items);
    if (c >= items.size()) return 1;
    split_text(items[c], ":", parts);
    if (parts.size() == 1) return value == to_long(parts[0]);
    return value >= to_long(parts[0]) && value <= to_long(parts[1]);
  endfunction

  function automatic void check_selection(int unsigned seen[2][string],
                                          int unsigned common[string]);
    tb_switch_item list[$];
    tb_switch_item moving[$];
    bit judged[int];
    int cuts[2], refusals[2], drops[2], distinct[2];
    int serving_end = 0;
    bit events_whole = poll_on && common["EVQ_DROP_COUNT"] == 0;
    string items[$];

    // every delivered frame belongs to the serving chain by its T
    foreach (board.symbol_chain[n]) begin
      int  c = board.symbol_chain[n];
      int  f = signed_frame(board.symbol_frame[n]);
      real commit;
      if (judged.exists(tb_llr_board::key(c, board.symbol_frame[n]))) continue;
      judged[tb_llr_board::key(c, board.symbol_frame[n])] = 1;
      distinct[c]++;
      if (f >= frames[c]) continue;
      commit = channel[c].arrival_cycle(real'(f) * FRAME_SAMPLES);
      if (belongs(c, commit) == 0)
        fail($sformatf(
             "chain %0d frame %0d (start at cycle %.1f) delivered, but the serving chain by its T is the other one",
             c,
             f,
             commit
             ));
    end

    // the selector's events against its counters and the delivered frames
    foreach (event_code[k]) begin
      int c = event_chain[k];
      int f = int'(event_data[k][15:0]);
      if (c >= CHAINS) continue;
      if (event_code[k] == 'h12) begin
        cuts[c]++;
        if (board.symbols_of(c, f) >= 127)
          fail($sformatf(
               "FRAME_CUT of chain %0d frame %0d, whose 127 symbols were all delivered", c, f));
      end
      if (event_code[k] == 'h13) begin
        refusals[c]++;
        if (board.symbols_of(c, f) != 0)
          fail($sformatf(
               "FRAME_REFUSED of chain %0d frame %0d, of which %0d symbols were delivered",
               c,
               f,
               board.symbols_of(
                   c, f
               )
               ));
      end
      if (event_code[k] == 'h10) begin
        drops[c]++;
        if (board.was_delivered(c, int'(event_data[k][22:7]), int'(event_data[k][6:0])))
          fail($sformatf(
               "LLR_DROP of chain %0d frame %0d symbol %0d, which was delivered",
               c,
               event_data[k][22:7],
               event_data[k][6:0]
               ));
      end
    end
    for (int c = 0; c < CHAINS; c++) begin
      $fdisplay(sel_fd, "SEL_CUT_COUNT %0d %0d", c, seen[c]["SEL_CUT_COUNT"]);
      $fdisplay(sel_fd, "SEL_REFUSED_COUNT %0d %0d", c, seen[c]["SEL_REFUSED_COUNT"]);
      $fdisplay(sel_fd, "SEL_PASSED_COUNT %0d %0d", c, seen[c]["SEL_PASSED_COUNT"]);
      if (events_whole && cuts[c] != seen[c]["SEL_CUT_COUNT"])
        fail($sformatf(
             "chain %0d: %0d FRAME_CUT events, SEL_CUT_COUNT %0d",
             c,
             cuts[c],
             seen[c]["SEL_CUT_COUNT"]
             ));
      if (events_whole && refusals[c] != seen[c]["SEL_REFUSED_COUNT"])
        fail($sformatf(
             "chain %0d: %0d FRAME_REFUSED events, SEL_REFUSED_COUNT %0d",
             c,
             refusals[c],
             seen[c]["SEL_REFUSED_COUNT"]
             ));
      if (events_whole && drops[c] != seen[c]["LLR_DROP_COUNT"])
        fail($sformatf(
             "chain %0d: %0d LLR_DROP events, LLR_DROP_COUNT %0d",
             c,
             drops[c],
             seen[c]["LLR_DROP_COUNT"]
             ));
      if (events_whole && board.missing[c] > drops[c])
        fail($sformatf(
             "chain %0d: %0d symbols missing in its sequence, %0d LLR_DROP events",
             c,
             board.missing[c],
             drops[c]
             ));
      if (seen[c]["SEL_PASSED_COUNT"] < distinct[c] || seen[c]["SEL_PASSED_COUNT"] > distinct[c] +
          seen[c]["SEL_CUT_COUNT"])
        fail($sformatf(
             "chain %0d: SEL_PASSED_COUNT %0d with %0d frames delivered and %0d cut",
             c,
             seen[c]["SEL_PASSED_COUNT"],
             distinct[c],
             seen[c]["SEL_CUT_COUNT"]
             ));
      foreach (SEL_EXPECT_KEYS[k]) begin
        string name = SEL_EXPECT_KEYS[k].toupper();
        name = name.substr(11, name.len() - 1);
        if (cfg.has_value(
                SEL_EXPECT_KEYS[k]
            ) && !chain_bounds(
                SEL_EXPECT_KEYS[k], c, seen[c][{"SEL_", name, "_COUNT"}]
            ))
          fail($sformatf(
               "chain %0d: SEL_%s_COUNT %0d, expected %s",
               c,
               name,
               seen[c][{
                 "SEL_", name, "_COUNT"
               }],
               cfg.text(
                   SEL_EXPECT_KEYS[k], ""
               )
               ));
      end
    end

    // the drop flag on the first delivered symbol after every dropped one, whatever its chain
    foreach (event_code[k]) begin
      int  c = event_chain[k];
      real dropped;
      if (event_code[k] != 'h10 || c >= CHAINS) continue;
      dropped =
          symbol_arrival(c, signed_frame(int'(event_data[k][22:7])), int'(event_data[k][6:0]));
      foreach (board.symbol_chain[n])
      if (symbol_arrival(
              board.symbol_chain[n], signed_frame(board.symbol_frame[n]), board.symbol_number[n]
          ) > dropped) begin
        if (!board.symbol_flag[n])
          fail($sformatf(
               "chain %0d frame %0d symbol %0d follows the dropped chain %0d frame %0d symbol %0d without the drop flag",
               board.symbol_chain[n],
               board.symbol_frame[n],
               board.symbol_number[n],
               c,
               event_data[k][22:7],
               event_data[k][6:0]
               ));
        break;
      end
    end

    // HANDOVER entries: selector registers and the not-ready event
    applied_handovers(list);
    moving_handovers(moving);
    foreach (list[n]) begin
      tb_switch_item item = list[n];
      bit moves = 0;
      longint unsigned sw_t = 64'(host.host_t(item.at)) << 16;
      int mode = mode_in(item.chain, item.at);
      bit steady = mode_in(
          item.chain, item.at - 16
      ) == mode && mode_in(
          item.chain, item.at + 16
      ) == mode;
      int found = -1;
      foreach (moving[k]) if (moving[k] == item) moves = 1;
      foreach (event_code[k])
      if (event_code[k] == 'h14 && event_chain[k] == item.chain && event_t[k] >= sw_t &&
          event_t[k] < sw_t + 64'(8 * 65536))
        found = int'(event_data[k][2:0]);
      if (!moves) begin
        if (found >= 0)
          fail($sformatf(
               "HANDOVER to chain %0d at cycle %0d, which serves, raised HANDOVER_NOT_READY",
               item.chain,
               item.at
               ));
        continue;
      end
      serving_end = item.chain;
      if (steady && mode != 3 && found != mode)
        fail($sformatf(
             "HANDOVER to chain %0d at cycle %0d finds mode %0d: HANDOVER_NOT_READY %s",
             item.chain,
             item.at,
             mode,
             (found < 0) ? "missing" : $sformatf(
                 "with mode %0d", found
             )
             ));
      if (steady && mode == 3 && found >= 0)
        fail($sformatf(
             "HANDOVER to chain %0d at cycle %0d finds TRACK, but HANDOVER_NOT_READY came",
             item.chain,
             item.at
             ));
      if (cfg.text(
              "expect_not_ready", ""
          ) != "" && n == 0 && (found >= 0) != (cfg.text(
              "expect_not_ready", ""
          ) == "on"))
        fail($sformatf(
             "HANDOVER_NOT_READY %0s, expected %s",
             (found >= 0) ? "seen" : "not seen",
             cfg.text(
                 "expect_not_ready", ""
             )
             ));
    end
    $fdisplay(sel_fd, "SEL_STATUS - %0d", common["SEL_STATUS"]);
    $fdisplay(sel_fd, "SEL_HANDOVER_T - %0d", {common["SEL_HANDOVER_T_HI"],
                                               common["SEL_HANDOVER_T_LO"]});
    $fdisplay(sel_fd, "SEL_HANDOVER_COUNT - %0d", common["SEL_HANDOVER_COUNT"]);
    if (common["SEL_HANDOVER_COUNT"] != list.size())
      fail($sformatf(
           "SEL_HANDOVER_COUNT %0d, %0d HANDOVER entries applied",
           common["SEL_HANDOVER_COUNT"],
           list.size()
           ));
    if ({common["SEL_HANDOVER_T_HI"], common["SEL_HANDOVER_T_LO"]} != ((moving.size() == 0) ? 0 :
                                                                         64'(host.host_t(
            moving[moving.size()-1].at
        )) << 16))
      fail($sformatf(
           "SEL_HANDOVER_T %0d, the last HANDOVER that moved the serving chain has T %0d",
           {
             common["SEL_HANDOVER_T_HI"], common["SEL_HANDOVER_T_LO"]
           },
           (moving.size() == 0) ? 0 : 64'(host.host_t(
               moving[moving.size()-1].at
           )) << 16
           ));
    if (int'(common["SEL_STATUS"] & 1) != serving_end)
      fail($sformatf(
           "SEL_STATUS 0x%08x, the serving chain is %0d", common["SEL_STATUS"], serving_end));
    for (int c = 0; c < CHAINS; c++) begin
      bit [31:0] status = seen[c]["STATUS"];
      if (status[12] != (c == serving_end))
        fail($sformatf("chain %0d: STATUS 0x%08x, SERVING must be %0d", c, status, c == serving_end
             ));
    end

    // frames that must be whole on the port, and frames that must not appear
    split_list(cfg.text("expect_whole", ""), items);
    foreach (items[n]) begin
      string parts[$];
      split_text(items[n], ":", parts);
      if (board.symbols_of(int'(to_long(parts[0])), int'(to_long(parts[1]))) != 127)
        fail($sformatf(
             "chain %s frame %s: %0d symbols delivered, expected the whole frame",
             parts[0],
             parts[1],
             board.symbols_of(
                 int'(to_long(parts[0])), int'(to_long(parts[1]))
             )
             ));
    end
    split_list(cfg.text("expect_none", ""), items);
    foreach (items[n]) begin
      string parts[$];
      split_text(items[n], ":", parts);
      if (board.symbols_of(int'(to_long(parts[0])), int'(to_long(parts[1]))) != 0)
        fail($sformatf(
             "chain %s frame %s: %0d symbols delivered, expected none",
             parts[0],
             parts[1],
             board.symbols_of(
                 int'(to_long(parts[0])), int'(to_long(parts[1]))
             )
             ));
    end
    check_drops();
    check_event_chains();
  endfunction

  // LLR_DROP events inside the case's chain:frame:first:last bounds, at least
  // one of them, and the drop flag on exactly the chain:frame:symbol items listed
  function automatic void check_drops();
    string bounds[$];
    string items[$];
    int dropped = 0;
    split_list(cfg.text("expect_drops", ""), bounds);
    foreach (event_code[k]) begin
      bit bounded = 0;
      if (event_code[k] != 'h10) continue;
      dropped++;
      foreach (bounds[n]) begin
        string parts[$];
        split_text(bounds[n], ":", parts);
        if (event_chain[k] == to_long(
                parts[0]
            ) && event_data[k][22:7] == to_long(
                parts[1]
            ) && event_data[k][6:0] >= to_long(
                parts[2]
            ) && event_data[k][6:0] <= to_long(
                parts[3]
            ))
          bounded = 1;
      end
      if (cfg.is_set("expect_drops") && !bounded)
        fail($sformatf(
             "LLR_DROP of chain %0d frame %0d symbol %0d, outside %s",
             event_chain[k],
             event_data[k][22:7],
             event_data[k][6:0],
             cfg.text(
                 "expect_drops", ""
             )
             ));
    end
    if (cfg.is_set("expect_drops") && dropped == 0) fail("no LLR_DROP event");
    if (!cfg.is_set("expect_flagged")) return;
    split_list(cfg.text("expect_flagged", ""), items);
    foreach (board.symbol_flag[n]) begin
      bit listed = 0;
      foreach (items[k]) begin
        string parts[$];
        split_text(items[k], ":", parts);
        if (board.symbol_chain[n] == to_long(
                parts[0]
            ) && board.symbol_frame[n] == to_long(
                parts[1]
            ) && board.symbol_number[n] == to_long(
                parts[2]
            ))
          listed = 1;
      end
      if (listed != board.symbol_flag[n])
        fail($sformatf(
             "chain %0d frame %0d symbol %0d: drop flag %0d, expected %0d",
             board.symbol_chain[n],
             board.symbol_frame[n],
             board.symbol_number[n],
             board.symbol_flag[n],
             listed
             ));
    end
  endfunction

  // Each event names the chain that raised it, as its own chain's probes saw it
  function automatic void check_event_chains();
    foreach (event_code[k]) begin
      int c = event_chain[k];
      int code = event_code[k];
      longint at = longint'(event_t[k] >> 16) + host.origin;
      bit ok = 1;
      if (c >= CHAINS) continue;
      case (code)
        'h02, 'h03, 'h04, 'h08, 'h0A, 'h0B: ok = c == 0;
        'h01, 'h0E: begin
          int mode = (code == 'h01) ? int'(event_data[k][2:0]) : 4;
          ok = 0;
          for (int n = 0; n < mode_cycle[c].size(); n++)
          if (mode_value[c][n] == mode && mode_cycle[c][n] >= at - 16 && mode_cycle[c][n] <= at + 16)
            ok = 1;
        end
        // The result moves the mode a cycle or two after it is raised
        'h0C, 'h0D: begin
          int earlier = mode_in(c, at - 32);
          int mode = mode_in(c, at);
          ok = earlier == 1 || earlier == 4 || mode == 1 || mode == 4;
        end
        'h05: begin
          ok = 0;
          for (int n = 0; n < segment_starts[c].size(); n++)
          if (segment_starts[c][n] >= at - 16 && segment_starts[c][n] <= at + 16) ok = 1;
        end
        default: ok = 1;
      endcase
      if (!ok)
        fail($sformatf(
             "event 0x%02x at T %0d (cycle %0d) names chain %0d, whose probes saw no such event",
             code,
             event_t[k],
             at,
             c
             ));
    end
  endfunction

  // TARGETS
  // Figures measured against the channel truth, each with its limit
  function automatic real rms(ref real values[$]);
    real sum = 0.0;
    foreach (values[n]) sum += values[n] * values[n];
    return (values.size() > 0) ? $sqrt(sum / values.size()) : 0.0;
  endfunction

  function automatic void target(int c, string name, real value, real limit, int count);
    bit pass = count > 0 && value <= limit;
    $fdisplay(targets_fd[c], "%s %.6f %.6f %0d", name, value, limit, pass);
    $display("target %s of chain %0d: %.6f over %0d values, limit %.6f", name, c, value, count,
             limit);
    if (!pass)
      fail($sformatf(
           "chain %0d: %s %.6f over %0d values, limit %.6f%s",
           c,
           name,
           value,
           count,
           limit,
           (count == 0) ? " (nothing to measure)" : ""
           ));
  endfunction

  function automatic void check_targets(int c);
    string items[$];
    split_list(cfg.text(chain_key(c, "targets"), ""), items);
    foreach (items[n]) begin
      case (items[n])
        "cfo": target(c, "cfo_rms_hz", rms(cfo_error[c]), 200.0, cfo_error[c].size());
        "timing": begin
          // The window delay is the loop's jitter and is logged as a figure
          $fdisplay(targets_fd[c], "delay_rms_samples %.6f 0 1", rms(delay_error[c]));
          target(c, "arrival_rms_samples", rms(arrival_error[c]), 1.0 / 16.0,
                 arrival_error[c].size());
        end
        "window": target(c, "window_outside", real'(windows_outside[c]), 0.0, windows_checked[c]);
        default: $fatal(1, "unknown target %s", items[n]);
      endcase
    end
    if (windows_checked[c] > 0)
      $fdisplay(
          targets_fd[c], "window_min_margin %.4f 0 %0d", window_margin[c], window_margin[c] >= 0.0
      );
    $fdisplay(targets_fd[c], "phase_step_max_cycles %.6f %.6f %0d", phase_step_max[c],
              PHASE_STEP_LIMIT, phase_steps[c] == 0 && phase_slots[c] > 0);
    $fdisplay(targets_fd[c], "phase_slots %0d 0 %0d", phase_slots[c], phase_slots[c] > 0);
    if (phase_slots[c] == 0)
      fail($sformatf("chain %0d: the NCO phase was never compared between two slots", c));
    $fdisplay(targets_fd[c], "boundary_skips %0d 0 1", boundary_skips[c]);
    $fdisplay(targets_fd[c], "boundary_omissions %0d 0 1", boundary_omits[c]);
    if (cfg.text(
            chain_key(c, "expect_boundary_skip"), "off"
        ) == "on" && boundary_skips[c] + boundary_omits[c] == 0)
      fail($sformatf("chain %0d: no resampler skip or omission fell on a symbol boundary", c));
  endfunction

  // FINAL REPORT
  // Final counters, compared with the driven traffic
  task automatic report();
    bit [31:0] value;
    counter_t counters[$];
    int unsigned seen[2][string];
    int unsigned common[string];
    longint done;
    hold_poll();
    if (poll_on) poll();
    for (int c = 0; c < CHAINS; c++) set_ctrl(c, 0, done);
    repeat (8) @(posedge clk);
    input_on = 0;
    repeat (16) @(posedge clk);
    // The selector checks need every event, the disable's cut included, so
    // the rest of the FIFO is read too
    if (CHAINS > 1)
      repeat (8) begin
        host.read(EVQ_STATUS, value);
        if (value[8]) break;
        poll_events();
      end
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
    if (CHAINS > 1) begin
      counters.push_back('{"SEL_CUT_COUNT", SEL_CUT_COUNT});
      counters.push_back('{"SEL_REFUSED_COUNT", SEL_REFUSED_COUNT});
      counters.push_back('{"SEL_PASSED_COUNT", SEL_PASSED_COUNT});
      counters.push_back('{"SEL_STATUS", SEL_STATUS});
      counters.push_back('{"SEL_HANDOVER_T_LO", SEL_HANDOVER_T_LO});
      counters.push_back('{"SEL_HANDOVER_T_HI", SEL_HANDOVER_T_HI});
      counters.push_back('{"SEL_HANDOVER_COUNT", SEL_HANDOVER_COUNT});
    end
    for (int c = 0; c < CHAINS; c++)
      foreach (counters[n]) begin
        // The common block is read in chain 0's window only
        bit shared = counters[n].offset >= 'h100 && counters[n].offset < 'h180 ||
          counters[n].offset >= 'h700 && counters[n].offset < 'h800;
        if (c > 0 && shared) continue;
        host.read(counters[n].offset, value, c);
        seen[c][counters[n].name] = value;
        if (shared) common[counters[n].name] = value;
        $fdisplay(status_fd[c], "%s %0d", counters[n].name, value);
      end
    for (int c = 0; c < CHAINS; c++) begin
      if (CHAINS > 1) $fdisplay(status_fd[c], "TB_LLR_SYMBOLS %0d", board.delivered_chain[c]);
      else $fdisplay(status_fd[c], "TB_LLR_SYMBOLS %0d", board.delivered);
      $fdisplay(status_fd[c], "TB_LLR_FLAGGED %0d", board.flagged);
      $fdisplay(status_fd[c], "TB_LLR_MISSING %0d", board.missing[c]);
      $fdisplay(status_fd[c], "TB_CYCLES %0d", bus.cycle);
    end

    for (int c = 0; c < CHAINS; c++) check_chain_counters(c, seen[c]);
    if (board.open_in_sent_frame()) fail("an LLR packet was left open");
    if (board.delivered == 0 && cfg.text("expect_llr", "on") == "on")
      fail("no LLR symbol was delivered");
    if (strict && board.delivered > 0 && CHAINS == 1 &&
        seen[0]["LLR_DROP_COUNT"] != board.missing[0] + board.missing_at_end(
            0
        ))
      fail($sformatf(
           "LLR_DROP_COUNT %0d, symbols missing in the sequence %0d",
           seen[0]["LLR_DROP_COUNT"],
           board.missing[0] + board.missing_at_end(
               0
           )
           ));
    if (strict && board.delivered > 0 && cfg.text(
            "acq_bypass", "on"
        ) == "on" && (board.first_frame[0] != 0 || board.first_symbol[0] != 1))
      fail($sformatf(
           "first symbol delivered is frame %0d symbol %0d, expected frame 0 symbol 1",
           board.first_frame[0],
           board.first_symbol[0]
           ));
    for (int c = 0; c < CHAINS; c++) if (configured[c]) check_acquisition(c, seen[c]);
    check_expected(seen[0]);
    check_track_load();
    if (CHAINS == 1) common = seen[0];
    check_switches(common);
    if (CHAINS > 1) check_selection(seen, common);
    else check_absent_chain();
`ifdef TB_STEER
    // The edges of a follow-on load case never lock the time base
    if (cfg.text("load_follow", "off") != "on") check_steering();
`endif
    for (int c = 0; c < CHAINS; c++) if (configured[c]) check_targets(c);
    failures += board.errors + host.errors;
    $display("LLR symbols delivered %0d, flagged %0d, missing %0d and %0d, beats %0d",
             board.delivered, board.flagged, board.missing[0], board.missing[1], board.beats_total);
  endtask

  // Counters of one chain's window against the traffic of its input and its symbols
  function automatic void check_chain_counters(int c, int unsigned seen[string]);
    string name = (CHAINS > 1) ? $sformatf("chain %0d: ", c) : "";
    if (seen["IN_DROP_COUNT"] > expect_drop[c] + drop_slack[c] ||
        seen["IN_DROP_COUNT"] + drop_slack[c] < expect_drop[c])
      fail($sformatf(
           "%sIN_DROP_COUNT %0d, driven while not accepting %0d (slack %0d)",
           name,
           seen["IN_DROP_COUNT"],
           expect_drop[c],
           drop_slack[c]
           ));
    if (seen["IN_GAP_COUNT"] > expect_gap[c] + gap_slack[c] ||
        seen["IN_GAP_COUNT"] + gap_slack[c] < expect_gap[c])
      fail($sformatf(
           "%sIN_GAP_COUNT %0d, gaps driven while accepting %0d (slack %0d)",
           name,
           seen["IN_GAP_COUNT"],
           expect_gap[c],
           gap_slack[c]
           ));
    if (seen["IN_FULLSCALE_COUNT"] != expect_fullscale[c])
      fail($sformatf(
           "%sIN_FULLSCALE_COUNT %0d, driven %0d",
           name,
           seen["IN_FULLSCALE_COUNT"],
           expect_fullscale[c]
           ));
    if (seen["LLR_SYMBOL_COUNT"] != board.delivered_since_reset[c])
      fail($sformatf(
           "%sLLR_SYMBOL_COUNT %0d, delivered %0d",
           name,
           seen["LLR_SYMBOL_COUNT"],
           board.delivered_since_reset[c]
           ));
    if (sink.name != "long" && !cfg.is_set("sink_hold") && seen["LLR_DROP_COUNT"] != 0)
      fail($sformatf(
           "%sLLR_DROP_COUNT %0d with sink stalls that fit the FIFO", name, seen["LLR_DROP_COUNT"]
           ));
  endfunction

  // The single-chain build has no chain 1: an entry naming it is rejected
  // (the switch checks), and its window is unmapped
  task automatic check_absent_chain();
    bit [31:0] value;
    bit slverr;
    bit named = 0;
    foreach (switches[n]) if (switches[n].chain > 0) named = 1;
    if (!named) return;
    host.read_status(STATUS, value, slverr, 1);
    $fdisplay(status_fd[0], "WINDOW1_STATUS_SLVERR %0d", slverr);
    if (!slverr || value != 0)
      fail($sformatf(
           "read of chain 1's STATUS in the single-chain build: PSLVERR %0d, data 0x%08x",
           slverr,
           value
           ));
  endtask

  // Reset actions of the case: kind:cycle:length with kind dp, dpacq, off
  // or block, and a chain digit after dp, dpacq and off
  function automatic void plan_resets();
    string items[$];
    split_list(cfg.text("resets", ""), items);
    foreach (items[n]) begin
      string parts[$];
      string kind;
      int chain = 0;
      split_text(items[n], ":", parts);
      kind = parts[0];
      if (kind.len() > 1 && kind[kind.len()-1] >= "0" && kind[kind.len()-1] <= "9") begin
        chain = kind[kind.len()-1] - "0";
        kind  = kind.substr(0, kind.len() - 2);
      end
      if ((kind != "dp" && kind != "dpacq" && kind != "off" && kind != "block") ||
          parts.size() < 2 || chain >= CHAINS)
        $fatal(1, "bad reset item %s", items[n]);
      reset_kind.push_back(kind);
      reset_chain.push_back(chain);
      reset_at.push_back(parse_time(parts[1]));
      reset_length.push_back(parts.size() > 2 ? longint'(to_real(parts[2])) : 1000);
    end
  endfunction

  // Next frame of each chain whose configuration the host writes, in the
  // middle of the frame before it
  int config_frame[2];

  function automatic longint config_cycle(int c);
    if (!configured[c] || config_frame[c] > frames[c]) return 64'h7FFF_FFFF_FFFF_FFFF;
    if (config_frame[c] == frames[c]) return end_cycle;
    return longint'(channel[c].arrival_cycle(
        real'(config_frame[c]) * FRAME_SAMPLES - FRAME_SAMPLES / 2
    ));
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
    first_dp_cycle = -1;
    first_dp_chain = 0;
    first_block_cycle = -1;
    quiet_from = -1;
    quiet_to = -2;
    llr_after_dp_reset = 0;
    packet_open_after_dp = 0;
    first_cycle_seen = 0;
    t_ring_last = -1;
    steer_steps = 0;
    steer_first = -1;
    poll_hold = 0;
    poll_due = 0;
    last_poll = 0;
    for (int c = 0; c < 2; c++) begin
      ctrl_now[c] = 0;
      enable_edge[c] = -100;
      ingest_latency[c] = -1;
      slot_cycle_last[c] = -10;
      slot_logged[c] = -1;
      mode_now[c] = 0;
      tracking_since[c] = 0;
      saw_holdover[c] = 0;
      tl_corr_samples[c] = 0.0;
      met_last[c] = 0;
      track_polls[c] = 0;
      window_margin[c] = 0.0;
      windows_checked[c] = 0;
      windows_outside[c] = 0;
      txs_cycle_last[c] = -10;
      txs_sample_last[c] = -1;
      phase_valid[c] = 0;
      phase_steps[c] = 0;
      phase_slots[c] = 0;
      phase_step_max[c] = 0.0;
      preamble_now[c] = 0;
      boundary_skips[c] = 0;
      boundary_omits[c] = 0;
      config_frame[c] = 1;
    end
    build();
    for (int c = 0; c < CHAINS; c++) write_truth(c);
    log_switch_plan();
    plan_sink_holds();
    segment_span = cfg.whole("eph_span", 1048576);

    repeat (int'(cfg.whole("reset_cycles", 16))) @(posedge clk);
    release_request = 1;
    @(posedge clk);
    bring_up_base = host.origin;
    if (cfg.is_set("load_epoch")) load_epoch();
    bring_up();
    fork
      run_restarts();
    join_none

    // per-frame configuration, segments, enables and resets until the end
    forever begin
      longint write_at;
      int due;
      write_at = config_cycle(0);
      due = 0;
      for (int c = 1; c < CHAINS; c++)
      if (config_cycle(c) < write_at) begin
        write_at = config_cycle(c);
        due = c;
      end
      if (write_at == 64'h7FFF_FFFF_FFFF_FFFF) break;
      while (bus.cycle < write_at) begin
        longint next_stop;
        next_stop = (write_at < bus.cycle + 50000) ? write_at : bus.cycle + 50000;
        if (reset_at.size() > 0 && reset_at[0] < next_stop) next_stop = reset_at[0];
        if (step_at >= 0 && !step_armed && step_at - 2 * MIN_LEAD < next_stop)
          next_stop = step_at - 2 * MIN_LEAD;
        if (next_switch_cycle() < next_stop) next_stop = next_switch_cycle();
        if (load_edge_cycle >= 0 && !load_done && load_start() < next_stop)
          next_stop = load_start();
        for (int c = 0; c < CHAINS; c++)
        if (enable_at[c] > 0 && enable_at[c] - 2000 < next_stop) next_stop = enable_at[c] - 2000;
        host.wait_cycle(next_stop);
        run_switch_actions();
        for (int c = 0; c < CHAINS; c++)
        if (enable_at[c] > 0 && bus.cycle >= enable_at[c] - 2000) enable_chain(c);
        if (reset_at.size() > 0 && bus.cycle >= reset_at[0]) begin
          string  kind;
          int     chain;
          longint length;
          kind   = reset_kind.pop_front();
          chain  = reset_chain.pop_front();
          length = reset_length.pop_front();
          void'(reset_at.pop_front());
          if (kind == "dp") datapath_reset(chain, length, 1);
          else if (kind == "dpacq") datapath_reset(chain, length, 0);
          else if (kind == "off") disable_pause(chain, length);
          else block_reset(length);
        end
        if (step_at >= 0 && !step_armed && bus.cycle >= step_at - 2 * MIN_LEAD) arm_delay_step();
        if (load_edge_cycle >= 0 && !load_done && bus.cycle >= load_start()) load_in_run();
        for (int c = 0; c < CHAINS; c++) if (configured[c]) service_segments(c);
      end
      if (config_frame[due] < frames[due]) frame_config(due, config_frame[due]);
      config_frame[due]++;
    end
    report();
    if (failures == 0) $display("PASS tb_top %s", dir);
    else $error("FAIL tb_top %s: %0d failures", dir, failures);
    for (int c = 0; c < CHAINS; c++) begin
      $fclose(in_fd[c]);
      $fclose(regs_fd[c]);
      $fclose(eph_fd[c]);
      $fclose(truth_fd[c]);
      $fclose(status_fd[c]);
      $fclose(loop_fd[c]);
      $fclose(met_fd[c]);
      $fclose(win_fd[c]);
      $fclose(slot_fd[c]);
      $fclose(targets_fd[c]);
      $fclose(corr_fd[c]);
      $fclose(acq_fd[c]);
      $fclose(skips_fd[c]);
    end
    $fclose(llr_fd);
    $fclose(obs_fd);
    $fclose(sum_fd);
    $fclose(sw_fd);
    $fclose(evq_fd);
    if (CHAINS > 1) $fclose(sel_fd);
    $finish;
  end

endmodule
