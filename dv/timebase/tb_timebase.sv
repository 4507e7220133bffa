// Self-checking testbench of the PPS-disciplined time base.
`timescale 1ns / 1ps
module tb_timebase;
  import cup_pkg::*;

  // Scaled second, so that a run of a few hundred edges stays short
  localparam int unsigned PERIOD = 200_000;
  localparam int unsigned ACQ_WINDOW = 40;
  localparam int unsigned KP_SHIFT = 13;
  localparam int unsigned KI_SHIFT = 19;
  localparam int unsigned FREQ_SHIFT = 9;
  // Kp = 1/16 and Ki = 1/1024 per edge at this period
  localparam logic [15:0] KP = 16'd42950;
  localparam logic [15:0] KI = 16'd42950;
  localparam logic [15:0] WINDOW = 16'd64;
  localparam logic [3:0] GOOD_EDGES = 4'd3;
  localparam real LOCK_BOUND = 5.0;  // samples, edge error after settling
  localparam real HOLD_BOUND_PER_EDGE = 1.0;  // samples of extra drift per missing edge
  localparam real RATE_BOUND_PPM = 2.0;
  localparam int unsigned SETTLE_EDGES = 100;

  logic               clk;
  logic               rst_n;
  logic               pps;
  tstamp_t            epoch;
  logic               epoch_load;
  logic        [15:0] kp;
  logic        [15:0] ki;
  logic        [15:0] pps_window;
  logic        [ 3:0] good_edges;
  tstamp_t            t;
  tb_status_t         status;
  logic               ev_missing;
  logic               ev_outlier;
  logic signed [31:0] outlier_error;
  logic               ev_loaded;
  logic               load_ahead;
  tstamp_t            load_t;

  cup_timebase #(
      .PPS_PERIOD(PERIOD),
      .ACQ_WINDOW(ACQ_WINDOW),
      .KP_SHIFT  (KP_SHIFT),
      .KI_SHIFT  (KI_SHIFT),
      .FREQ_SHIFT(FREQ_SHIFT)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_pps             (pps),
      .i_epoch           (epoch),
      .i_epoch_load      (epoch_load),
      .i_kp              (kp),
      .i_ki              (ki),
      .i_pps_window      (pps_window),
      .i_good_edges      (good_edges),
      .o_t               (t),
      .o_status          (status),
      .o_ev_pps_missing  (ev_missing),
      .o_ev_pps_outlier  (ev_outlier),
      .o_ev_outlier_error(outlier_error),
      .o_ev_epoch_loaded (ev_loaded),
      .o_load_ahead      (load_ahead),
      .o_load_t          (load_t)
  );

  // CLOCK AND CYCLE COUNT
  // Time in the testbench is counted in block cycles, so a clock error is a
  // PPS period of PERIOD * (1 + ppm) cycles.
  longint cycle;
  initial clk = 1'b0;
  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned errors;
  bit verbose;
  int unsigned checks;
  int unsigned events_missing;
  int unsigned events_outlier;
  int unsigned events_dropped;
  int unsigned dropped_expected;
  logic signed [31:0] last_outlier_error;
  int unsigned events_loaded;

  always @(posedge clk) begin
    if (rst_n) begin
      events_missing += ev_missing;
      events_outlier += ev_outlier;
      // a dropped edge carries zero, an evaluated outlier its clipped error
      if (ev_outlier) begin
        if ($isunknown(outlier_error)) fail("outlier event with an unknown error");
        else if (outlier_error == 0) events_dropped++;
        else last_outlier_error = outlier_error;
      end
      events_loaded += ev_loaded;
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors < 20) $error("%s", message);
  endtask

  // PPS MODEL
  real    ppm;
  real    jitter_cycles;
  real    edge_origin;  // cycle of true second 0
  longint target_origin;  // Q48.16 target of true second 0
  longint second_of_load;

  function automatic real edge_time(int second);
    return edge_origin + real'(second) * real'(PERIOD) * (1.0 + ppm * 1.0e-6);
  endfunction

  // Error of T in samples at the cycle that samples the true instant
  function automatic real t_error(tstamp_t stamp, int second);
    longint target;
    target = target_origin + longint'(second) * (longint'(PERIOD) <<< 16);
    return real'($signed(stamp - tstamp_t'(target))) / 65536.0;
  endfunction

  task automatic wait_cycle(longint limit);
    while (cycle < limit) @(posedge clk);
  endtask

  // Drive one pulse inside cycle floor(instant); return T of that cycle
  task automatic pulse_at(real instant, output tstamp_t stamp);
    wait_cycle(longint'($floor(instant)));
    #0.4;
    pps = 1'b1;
    @(posedge clk);
    stamp = t;
    repeat (200) @(posedge clk);
    pps = 1'b0;
  endtask

  // T sampled in the cycle of an instant without a pulse
  task automatic sample_at(real instant, output tstamp_t stamp);
    wait_cycle(longint'($floor(instant)));
    @(posedge clk);
    stamp = t;
  endtask

  // The first edges can be given a fixed jitter, so that a case does not
  // depend on the simulator's random numbers
  int unsigned jitter_calls;
  real forced_jitter[$];

  function automatic real jitter();
    jitter_calls++;
    if (jitter_calls <= forced_jitter.size()) return forced_jitter[jitter_calls-1];
    return real'(int'($urandom_range(0, 2000)) - 1000) / 1000.0 * jitter_cycles;
  endfunction

  task automatic host_load(tstamp_t value);
    @(negedge clk);
    epoch = value;
    epoch_load = 1'b1;
    @(negedge clk);
    epoch_load = 1'b0;
  endtask

  // Run true seconds first..last, checking each after settling
  task automatic run_seconds(int first, int last, int check_from, ref real worst);
    tstamp_t stamp;
    real error;
    for (int second = first; second <= last; second++) begin
      pulse_at(edge_time(second) + jitter(), stamp);
      error = t_error(stamp, second);
      if (verbose)
        $display(
            "second %0d error %f rate %0d last %0d locked %b",
            second,
            error,
            status.rate_offset,
            status.last_error,
            status.locked
        );
      if (second >= check_from) begin
        checks++;
        if (error > worst) worst = error;
        if (-error > worst) worst = -error;
        if ((error > LOCK_BOUND) || (error < -LOCK_BOUND))
          fail($sformatf("second %0d T error %f samples", second, error));
      end
    end
  endtask

  longint load_edge_cycle;  // value of cycle while the load edge's pulse is sampled

  // Epoch load at the second after the pulse, checked against the counter math.
  // Without command the load must already be pending from an earlier pulse.
  task automatic check_load(int second, tstamp_t value, bit command = 1'b1);
    tstamp_t stamp;
    longint  step;
    real     instant;
    tstamp_t preview [5:7];
    if (command) host_load(value);
    instant = edge_time(second) + jitter();
    load_edge_cycle = longint'($floor(instant)) + 1;
    wait_cycle(longint'($floor(instant)));
    #0.4;
    pps = 1'b1;
    @(posedge clk);
    // T of the edge cycle is c; o_t follows the new time line from c + 8,
    // which the time base offers in cycles c + 5 to c + 7
    for (int j = 1; j <= 7; j++) begin
      @(posedge clk);
      if (load_ahead !== (j >= 5)) fail($sformatf("load preview %b at edge + %0d", load_ahead, j));
      if (j >= 5) preview[j] = load_t;
    end
    for (int j = 8; j <= 10; j++) begin
      @(posedge clk);
      if (load_ahead !== 1'b0) fail($sformatf("load preview %b at edge + %0d", load_ahead, j));
      if (j == 8) begin
        for (int k = 5; k <= 7; k++) begin
          if (preview[k] !== t)
            fail($sformatf("load preview %h at edge + %0d, T %h", preview[k], k, t));
        end
      end
      step = (longint'(j) * ((64'sd1 <<< 40) + longint'(status.rate_offset))) >>> 24;
      if (t !== value + tstamp_t'(step))
        fail($sformatf("load: T %h at edge + %0d, expected %h", t, j, value + tstamp_t'(step)));
    end
    repeat (190) @(posedge clk);
    pps = 1'b0;
    target_origin = longint'(value) - longint'(second) * (longint'(PERIOD) <<< 16);
  endtask

  task automatic check_status(string where, logic locked, logic missing, logic holdover);
    if ((status.locked !== locked) || (status.pps_missing !== missing) ||
        (status.holdover !== holdover))
      fail($sformatf(
           "%s: locked %b missing %b holdover %b, expected %b %b %b",
           where,
           status.locked,
           status.pps_missing,
           status.holdover,
           locked,
           missing,
           holdover
           ));
  endtask

  task automatic check_counts(string where, int unsigned pulses, int unsigned outliers,
                              int unsigned missing);
    // Accepted edges: every pulse but the outliers
    if (status.pps_count != pulses - outliers)
      fail($sformatf("%s: pps count %0d expected %0d", where, status.pps_count, pulses - outliers));
    if ((status.outlier_count != outliers) || (events_outlier != outliers))
      fail($sformatf(
           "%s: outliers %0d events %0d expected %0d",
           where,
           status.outlier_count,
           events_outlier,
           outliers
           ));
    if ((status.missing_count != missing) || (events_missing != missing))
      fail($sformatf(
           "%s: missing %0d events %0d expected %0d",
           where,
           status.missing_count,
           events_missing,
           missing
           ));
  endtask

  task automatic check_rate(string where);
    real rate_ppm;
    real ideal_ppm;
    rate_ppm  = real'(status.rate_offset) / (2.0 ** 40) * 1.0e6;
    ideal_ppm = (1.0 / (1.0 + ppm * 1.0e-6) - 1.0) * 1.0e6;
    if ((rate_ppm - ideal_ppm > RATE_BOUND_PPM) || (ideal_ppm - rate_ppm > RATE_BOUND_PPM))
      fail($sformatf("%s: rate %f ppm, ideal %f ppm", where, rate_ppm, ideal_ppm));
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    events_missing = 0;
    events_outlier = 0;
    events_dropped = 0;
    events_loaded = 0;
  endtask

  // SCENARIOS
  task automatic scenario_lock();
    real worst;
    tstamp_t stamp;
    worst = 0.0;
    edge_origin = real'(cycle) + 5000.0;
    pulse_at(edge_time(0) + jitter(), stamp);
    check_status("after first edge", 1'b0, 1'b0, 1'b0);
    check_load(1, 64'h0000_1234_0000_0000);
    check_status("after frequency edge", 1'b1, 1'b0, 1'b0);
    run_seconds(2, SETTLE_EDGES + 60, SETTLE_EDGES, worst);
    check_rate("locked");
    check_counts("locked", SETTLE_EDGES + 61, 0, 0);
    if (events_loaded != 1) fail("epoch load event missing");
    $display("lock: ppm %f worst error %f samples over %0d edges", ppm, worst, checks);
  endtask

  task automatic scenario_holdover();
    real worst;
    real error;
    tstamp_t stamp;
    int unsigned pulses;
    int unsigned outliers;
    int unsigned missing;
    int second;
    worst = 0.0;
    edge_origin = real'(cycle) + 5000.0;
    pulse_at(edge_time(0) + jitter(), stamp);
    check_load(1, 64'h0000_0100_0000_0000);
    run_seconds(2, SETTLE_EDGES, SETTLE_EDGES, worst);
    pulses   = SETTLE_EDGES + 1;
    outliers = 0;
    missing  = 0;
    second   = SETTLE_EDGES + 1;

    // dropout of four seconds
    for (int k = 1; k <= 4; k++) begin
      sample_at(edge_time(second) + jitter(), stamp);
      error = t_error(stamp, second);
      if ((error > LOCK_BOUND + k * HOLD_BOUND_PER_EDGE) ||
          (error < -(LOCK_BOUND + k * HOLD_BOUND_PER_EDGE)))
        fail($sformatf("holdover second %0d T error %f", k, error));
      $display("holdover: second %0d error %f samples", k, error);
      second++;
      missing++;
    end
    wait_cycle(longint'(edge_time(second) - 1000.0));
    check_status("holdover", 1'b0, 1'b1, 1'b1);
    check_counts("holdover", pulses, outliers, missing);

    // return: the flag clears on the first good edge, holdover after three
    run_seconds(second, second, second, worst);
    second++;
    pulses++;
    check_status("first good edge", 1'b0, 1'b0, 1'b1);
    run_seconds(second, second + 1, second, worst);
    second += 2;
    pulses += 2;
    check_status("back to discipline", 1'b1, 1'b0, 1'b0);

    // glitch pulse in mid-second, then a late edge outside the window
    run_seconds(second, second + 20, second, worst);
    second += 21;
    pulses += 21;
    pulse_at(edge_time(second) - real'(PERIOD) / 2.0, stamp);
    pulses++;
    outliers++;
    run_seconds(second, second, second, worst);
    second++;
    pulses++;
    pulse_at(edge_time(second) + 300.0, stamp);
    pulses++;
    outliers++;
    missing++;
    second++;
    run_seconds(second, second + 5, second, worst);
    second += 6;
    pulses += 6;
    check_counts("outliers", pulses, outliers, missing);

    // a second epoch load while disciplined
    check_load(second, 64'h0000_0200_0000_0000 + (tstamp_t'(second) << 16));
    pulses++;
    second++;
    run_seconds(second, second + 10, second, worst);
    pulses += 11;
    check_counts("second load", pulses, outliers, missing);
    check_rate("after holdover");
    $display("holdover: ppm %f worst error %f samples", ppm, worst);
  endtask

  // Reset in mid-run: T restarts at zero in the first cycle, and a host load
  // in that first cycle is kept for the next edge
  task automatic scenario_reset();
    real worst;
    tstamp_t stamp;
    tstamp_t first;
    worst = 0.0;
    edge_origin = real'(cycle) + 5000.0;
    pulse_at(edge_time(0) + jitter(), stamp);
    check_load(1, 64'h0000_0300_0000_0000);
    run_seconds(2, 40, 41, worst);
    wait_cycle(longint'(edge_time(41) - real'(PERIOD) / 3.0));
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    events_missing = 0;
    events_outlier = 0;
    events_dropped = 0;
    events_loaded = 0;
    // first cycle after reset: T reads 0, then steps by exactly 1.0
    epoch = 64'h0000_0400_0000_0000;
    epoch_load = 1'b1;
    @(posedge clk);
    first = t;
    #0.1;
    epoch_load = 1'b0;
    if (first !== '0) fail($sformatf("T %h in the first cycle after reset", first));
    for (int j = 1; j <= 5; j++) begin
      @(posedge clk);
      if (t !== tstamp_t'(j) << 16) fail($sformatf("T %h in cycle %0d after reset", t, j));
    end
    if (status !== '0) fail("status not cleared by reset");
    // the pending load applies at the second edge, the first one after the reference
    pulse_at(edge_time(41) + jitter(), stamp);
    pulse_at(edge_time(42) + jitter(), stamp);
    target_origin = longint'(64'h0000_0400_0000_0000) - 42 * (longint'(PERIOD) <<< 16);
    if (events_loaded != 1) fail("load after reset not applied");
    run_seconds(43, 43 + SETTLE_EDGES + 20, 43 + SETTLE_EDGES, worst);
    check_counts("after reset", SETTLE_EDGES + 23, 0, 0);
    $display("reset: worst error %f samples", worst);
  endtask

  // Pulses of half the spacing each, the first inside cycle floor(instant)
  task automatic burst_at(real instant, int pulses, int spacing);
    wait_cycle(longint'($floor(instant)));
    for (int n = 0; n < pulses; n++) begin
      #0.4;
      pps = 1'b1;
      repeat (spacing / 2) @(posedge clk);
      #0.4;
      pps = 1'b0;
      repeat (spacing - spacing / 2 - 1) @(posedge clk);
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
  endtask

  // Three edges a few cycles apart while locked: the first is evaluated, the
  // second waits in the holding register, and the third finds both taken
  task automatic scenario_busy();
    real worst;
    tstamp_t stamp;
    int unsigned pulses;
    int unsigned outliers;
    int spacing[2] = '{4, 5};
    tstamp_t waiting_stamp;
    longint expected_error;
    int second;
    worst = 0.0;
    edge_origin = real'(cycle) + 5000.0;
    pulse_at(edge_time(0) + jitter(), stamp);
    check_load(1, 64'h0000_0500_0000_0000);
    run_seconds(2, 59, SETTLE_EDGES + 1000, worst);
    pulses   = 60;
    outliers = 0;
    second   = 60;
    foreach (spacing[k]) begin
      burst_at(edge_time(second) + jitter(), 3, spacing[k]);
      pulses += 3;
      outliers += 2;
      check_counts($sformatf("three edges %0d cycles apart", spacing[k]), pulses, outliers, 0);
      dropped_expected++;
      if (events_dropped != dropped_expected || last_outlier_error !== 32'sh8000_0000)
        fail($sformatf(
             "three edges %0d cycles apart: %0d events with zero error, last error %0d",
             spacing[k],
             events_dropped,
             last_outlier_error
             ));
      if (status.last_error !== 32'sh8000_0000)
        fail($sformatf(
             "last error %0d after the waiting edge, expected the clipped error of an edge one period early",
             status.last_error
             ));
      check_status("after three close edges", 1'b1, 1'b0, 1'b0);
      second++;
      run_seconds(second, second + 19, SETTLE_EDGES + 1000, worst);
      pulses += 20;
      second += 20;
    end
    run_seconds(second, SETTLE_EDGES + 40, SETTLE_EDGES, worst);
    pulses += SETTLE_EDGES + 41 - second;
    check_counts("after the close edges", pulses, outliers, 0);
    check_rate("after the close edges");

    // an outlier 70 cycles early, then the edge inside the window 10 cycles
    // later, which waits and is evaluated with its own stamp
    second = SETTLE_EDGES + 41;
    wait_cycle(longint'($floor(edge_time(second))) - 70);
    for (int n = 0; n < 2; n++) begin
      #0.4;
      pps = 1'b1;
      @(posedge clk);
      waiting_stamp = t;
      repeat (4) @(posedge clk);
      #0.4;
      pps = 1'b0;
      repeat (5) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    pulses += 2;
    outliers++;
    check_counts("outlier and a waiting good edge", pulses, outliers, 0);
    expected_error = $signed(
        waiting_stamp - tstamp_t'(target_origin + longint'(second) * (longint'(PERIOD) <<< 16)));
    if (status.last_error !== 32'(expected_error))
      fail($sformatf(
           "last error %0d after the waiting edge, expected %0d from its stamp",
           status.last_error,
           expected_error
           ));
    $display("busy: ppm %f worst error %f samples over %0d edges", ppm, worst, checks);
  endtask

  // Holdover with the PPS phase moved far outside the window: only a load
  // edge recovers, whatever its distance from the expected time
  task automatic scenario_holdover_load();
    real worst;
    tstamp_t stamp;
    int unsigned pulses;
    int unsigned outliers;
    int unsigned missing;
    int unsigned loaded;
    int unsigned outlier_events;
    logic signed [31:0] rate;
    int distance[4] = '{300, -20_000, 90_000, -60_000};
    int second;
    worst = 0.0;
    edge_origin = real'(cycle) + 5000.0;
    pulse_at(edge_time(0) + jitter(), stamp);
    check_load(1, 64'h0000_0600_0000_0000);
    run_seconds(2, SETTLE_EDGES + 10, SETTLE_EDGES, worst);
    pulses   = SETTLE_EDGES + 11;
    outliers = 0;
    missing  = 0;
    second   = SETTLE_EDGES + 11;
    foreach (distance[k]) begin
      // two missing edges
      repeat (2) begin
        sample_at(edge_time(second) + jitter(), stamp);
        second++;
        missing++;
      end
      wait_cycle(longint'(edge_time(second) - 1000.0));
      check_status($sformatf("holdover before the %0d-cycle shift", distance[k]), 1'b0, 1'b1, 1'b1);

      // the PPS phase moves; an edge without a load is an outlier and its second is missing
      edge_origin += real'(distance[k]);
      pulse_at(edge_time(second) + jitter(), stamp);
      if (distance[k] < 0) wait_cycle(longint'(edge_time(second) - real'(distance[k]) + 1000.0));
      second++;
      pulses++;
      outliers++;
      missing++;
      check_counts($sformatf("edge %0d cycles off in holdover", distance[k]), pulses, outliers,
                   missing);

      // the load edge
      rate = status.rate_offset;
      loaded = events_loaded;
      outlier_events = events_outlier;
      check_load(second, 64'h0000_0700_0000_0000 + (tstamp_t'(k) << 40));
      second++;
      pulses++;
      if (distance[k] > int'(WINDOW)) missing++;
      if (events_loaded != loaded + 1)
        fail($sformatf("load edge %0d cycles off: no EPOCH_LOADED", distance[k]));
      if (events_outlier != outlier_events)
        fail($sformatf("load edge %0d cycles off raised an outlier event", distance[k]));
      if (status.rate_offset !== rate)
        fail($sformatf(
             "load edge %0d cycles off moved the held rate from %0d to %0d",
             distance[k],
             rate,
             status.rate_offset
             ));
      check_counts($sformatf("load edge %0d cycles off", distance[k]), pulses, outliers, missing);

      // good edges on the loaded time line end the holdover
      run_seconds(second, second + 3, second, worst);
      second += 4;
      pulses += 4;
      check_status($sformatf("four good edges after the %0d-cycle load", distance[k]), 1'b1, 1'b0,
                   1'b0);
      check_counts($sformatf("after the %0d-cycle load", distance[k]), pulses, outliers, missing);
    end
    $display("holdover load: ppm %f worst error %f samples over %0d edges", ppm, worst, checks);
  endtask

  // A load edge in holdover clears the missing flag and is the first of the
  // good edges that end the holdover, on time and far from the expected edge.
  // With one good edge (or zero) the load edge alone ends it.
  task automatic scenario_holdover_good();
    real worst;
    tstamp_t stamp;
    int unsigned pulses;
    int unsigned missing;
    int second;
    real shift[4] = '{0.0, -20_000.0, 0.0, -7_000.0};
    logic [3:0] good[4] = '{4'd3, 4'd3, 4'd1, 4'd0};
    worst = 0.0;
    edge_origin = real'(cycle) + 5000.0;
    pulse_at(edge_time(0) + jitter(), stamp);
    check_load(1, 64'h0000_0900_0000_0000);
    run_seconds(2, SETTLE_EDGES + 10, SETTLE_EDGES + 1000, worst);
    pulses  = SETTLE_EDGES + 11;
    missing = 0;
    second  = SETTLE_EDGES + 11;
    foreach (shift[k]) begin
      good_edges = good[k];
      repeat (2) begin
        sample_at(edge_time(second) + jitter(), stamp);
        second++;
        missing++;
      end
      edge_origin += shift[k];
      wait_cycle(longint'(edge_time(second) - 1000.0));
      check_status($sformatf("holdover before load %0d", k), 1'b0, 1'b1, 1'b1);
      check_load(second, 64'h0000_0a00_0000_0000 + (tstamp_t'(k) << 40));
      second++;
      pulses++;
      check_counts($sformatf("load edge %0d in holdover", k), pulses, 0, missing);
      if (good[k] <= 1) begin
        check_status($sformatf("load edge %0d with %0d good edges", k, good[k]), 1'b1, 1'b0, 1'b0);
      end else begin
        check_status($sformatf("load edge %0d in holdover", k), 1'b0, 1'b0, 1'b1);
        run_seconds(second, second, second, worst);
        second++;
        pulses++;
        check_status($sformatf("one good edge after load %0d", k), 1'b0, 1'b0, 1'b1);
        run_seconds(second, second, second, worst);
        second++;
        pulses++;
        check_status($sformatf("two good edges after load %0d", k), 1'b1, 1'b0, 1'b0);
      end
      run_seconds(second, second + 3, second, worst);
      second += 4;
      pulses += 4;
      check_counts($sformatf("after load %0d", k), pulses, 0, missing);
    end
    good_edges = GOOD_EDGES;
    check_rate("after the loads in holdover");
    $display("holdover good: ppm %f worst error %f samples over %0d edges", ppm, worst, checks);
  endtask

  // Load edge in ACQ, early and far outside the acquisition window
  task automatic scenario_acq_load();
    real worst;
    tstamp_t stamp;
    worst = 0.0;
    edge_origin = real'(cycle) + 5000.0;
    pulse_at(edge_time(0) + jitter(), stamp);
    edge_origin -= 5000.0;
    check_load(1, 64'h0000_0800_0000_0000);
    check_counts("load edge 5,000 cycles early in ACQ", 2, 0, 0);
    if (events_loaded != 1) fail("load edge in ACQ: no EPOCH_LOADED");
    run_seconds(2, SETTLE_EDGES + 30, SETTLE_EDGES + 2, worst);
    check_status("after the load in ACQ", 1'b1, 1'b0, 1'b0);
    check_counts("after the load in ACQ", SETTLE_EDGES + 31, 0, 0);
    check_rate("after the load in ACQ");
    $display("acq load: ppm %f worst error %f samples over %0d edges", ppm, worst, checks);
  endtask

  // LOAD_EPOCH DURING A LOAD
  // Cycles of the second pulse after the load edge's cycle c: the flight
  // (c to c + 7, before T reads the epoch), the two cycles after it, and the
  // edge's evaluation, which arms the follow-on load in ACQ
  int flight_offsets[13] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 16, 20};

  // Pulse i_epoch_load in cycle c + offset of the next PPS edge, with the
  // epoch held afterwards as the register file holds it
  task automatic command_in_flight(int offset, tstamp_t value);
    @(posedge pps);
    repeat (offset) @(posedge clk);
    host_load(value);
  endtask

  // Pulse i_epoch_load in the cycle before the next edge that check_load drives
  task automatic command_before_edge(tstamp_t value);
    longint edge_cycle;
    wait (load_edge_cycle >= 0);
    edge_cycle = load_edge_cycle;
    wait (cycle == edge_cycle - 1);
    host_load(value);
    if (pps !== 1'b1 || cycle != edge_cycle)
      fail($sformatf("command placed in cycle %0d, the edge in %0d", edge_cycle - 1, cycle));
  endtask

  // A command in the flight of a load is kept for the next edge, which
  // loads it exactly, and the load in flight keeps its own value
  task automatic scenario_load_in_flight();
    real worst;
    tstamp_t stamp;
    tstamp_t value;
    tstamp_t next;
    int unsigned loaded;
    int second;
    bit command;

    // locked: each load edge carries the next command in its flight
    worst = 0.0;
    edge_origin = real'(cycle) + 5000.0;
    pulse_at(edge_time(0) + jitter(), stamp);
    second  = 1;
    value   = 64'h0000_0c00_0000_0000;
    command = 1'b1;
    foreach (flight_offsets[k]) begin
      next   = 64'h0000_0c00_0000_0000 + (tstamp_t'(k + 1) << 40);
      loaded = events_loaded;
      $display("load edge %0d, command at c + %0d", second, flight_offsets[k]);
      fork
        check_load(second, value, command);
        command_in_flight(flight_offsets[k], next);
      join
      if (events_loaded != loaded + 1)
        fail($sformatf(
             "load edge %0d with a command at c + %0d: %0d EPOCH_LOADED",
             second,
             flight_offsets[k],
             events_loaded - loaded
             ));
      value   = next;
      command = 1'b0;
      second++;
    end

    // two commands in one flight: the later one is kept
    next = 64'h0000_0c00_0000_0000 + (tstamp_t'($size(flight_offsets) + 1) << 40);
    $display("load edge %0d, commands at c + 3 and c + 6", second);
    fork
      check_load(second, value, 1'b0);
      command_in_flight(3, next + (tstamp_t'(1) << 36));
      command_in_flight(6, next);
    join
    value = next;
    second++;
    check_load(second, value, 1'b0);
    check_counts("loads with a command in flight", second + 1, 0, 0);
    second++;
    if (events_loaded != $size(flight_offsets) + 2)
      fail($sformatf("%0d EPOCH_LOADED for %0d loads", events_loaded, $size(flight_offsets) + 2));

    // a pulse in the cycle before the edge replaces the pending command, and
    // the edge after it loads nothing
    host_load(64'h0000_0e00_0000_0000);
    value = 64'h0000_0e10_0000_0000;
    $display("load edge %0d, second command at c - 1", second);
    load_edge_cycle = -1;
    fork
      check_load(second, value, 1'b0);
      command_before_edge(value);
    join
    second++;
    run_seconds(second, second, second, worst);
    second++;
    if (events_loaded != $size(flight_offsets) + 3)
      fail($sformatf("%0d EPOCH_LOADED after a second command before the edge", events_loaded));
    run_seconds(second, second + SETTLE_EDGES + 20, second + SETTLE_EDGES, worst);
    check_status("after the loads in flight", 1'b1, 1'b0, 1'b0);
    check_counts("after the loads in flight", second + SETTLE_EDGES + 21, 0, 0);
    check_rate("after the loads in flight");
    if (events_loaded != $size(flight_offsets) + 3) fail("EPOCH_LOADED without a command");

    // ACQ: a load edge far outside the window with a command in its flight;
    // the command wins over the follow-on load of the epoch plus one period
    foreach (flight_offsets[k]) begin
      reset_block();
      value = 64'h0000_0d00_0000_0000 + (tstamp_t'(k) << 40);
      next = value + (tstamp_t'(1) << 36);
      edge_origin = real'(cycle) + 5000.0;
      pulse_at(edge_time(0) + jitter(), stamp);
      edge_origin -= 5000.0;
      $display("ACQ load edge, command at c + %0d", flight_offsets[k]);
      fork
        check_load(1, value, 1'b1);
        command_in_flight(flight_offsets[k], next);
      join
      check_status($sformatf("ACQ load edge, command at c + %0d", flight_offsets[k]), 1'b0, 1'b0,
                   1'b0);
      check_load(2, next, 1'b0);
      check_status($sformatf("frequency edge, command at c + %0d", flight_offsets[k]), 1'b1, 1'b0,
                   1'b0);
      run_seconds(3, 4, 5, worst);
      check_counts($sformatf("ACQ load, command at c + %0d", flight_offsets[k]), 5, 0, 0);
      if (events_loaded != 2)
        fail($sformatf(
             "ACQ load, command at c + %0d: %0d EPOCH_LOADED, expected 2",
             flight_offsets[k],
             events_loaded
             ));
    end
    $display("load in flight: ppm %f worst error %f samples over %0d edges", ppm, worst, checks);
  endtask

  // PPS HIGH THROUGH THE RESET
  // A pulse that rose before i_rst_n ends is no edge. The first edge is the
  // next rise, which only sets the reference, and the load edge after it
  // locks. A release within ACQ_WINDOW of the rise would otherwise lock on a
  // false rate at the next edge, and a later one would make it an outlier.
  task automatic scenario_pps_at_reset();
    real worst;
    tstamp_t stamp;
    int release_delay[2] = '{20, 150};
    foreach (release_delay[k]) begin
      worst = 0.0;
      @(posedge clk);
      #0.1;
      rst_n = 1'b0;
      edge_origin = real'(cycle) + 100.0;
      wait_cycle(longint'($floor(edge_time(0))));
      #0.4;
      pps = 1'b1;
      repeat (release_delay[k]) @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      events_missing = 0;
      events_outlier = 0;
      events_dropped = 0;
      events_loaded = 0;
      repeat (200) @(posedge clk);
      #0.4;
      pps = 1'b0;
      repeat (200) @(posedge clk);
      check_counts($sformatf("pulse %0d cycles into it at the release", release_delay[k]), 0, 0, 0);
      check_status("pulse high at the release", 1'b0, 1'b0, 1'b0);

      pulse_at(edge_time(1) + jitter(), stamp);
      check_counts("first rise after the release", 1, 0, 0);
      check_status("first rise after the release", 1'b0, 1'b0, 1'b0);
      check_load(2, 64'h0000_0f00_0000_0000 + (tstamp_t'(k) << 40));
      check_status("load edge after the release", 1'b1, 1'b0, 1'b0);
      // the release inside the capture range is the case that locked on a false rate
      if (k == 0) begin
        run_seconds(3, SETTLE_EDGES + 20, SETTLE_EDGES, worst);
        check_rate($sformatf("release %0d cycles into the pulse", release_delay[k]));
        check_counts($sformatf("release %0d cycles into the pulse", release_delay[k]),
                     SETTLE_EDGES + 20, 0, 0);
        $display("pps at reset: release %0d cycles into the pulse, worst error %f samples",
                 release_delay[k], worst);
      end else begin
        run_seconds(3, 12, 13, worst);
        check_counts($sformatf("release %0d cycles into the pulse", release_delay[k]), 12, 0, 0);
        $display("pps at reset: release %0d cycles into the pulse, locked", release_delay[k]);
      end
      check_status("locked after the release", 1'b1, 1'b0, 1'b0);
    end
  endtask

  // EDGES AROUND A FOLLOW-ON LOAD
  // Pulse with a single high sample in cycle floor(instant); return T of that cycle
  task automatic short_pulse_at(real instant, output tstamp_t stamp);
    wait_cycle(longint'($floor(instant)));
    #0.4;
    pps = 1'b1;
    @(posedge clk);
    stamp = t;
    #0.4;
    pps = 1'b0;
  endtask

  // Two such pulses, the second first sampled high spacing cycles after the first
  task automatic pulse_pair(real instant, int spacing, output tstamp_t first,
                            output tstamp_t second);
    short_pulse_at(instant, first);
    repeat (spacing - 1) @(posedge clk);
    #0.4;
    pps = 1'b1;
    @(posedge clk);
    second = t;
    #0.4;
    pps = 1'b0;
  endtask

  // Load edge A takes the follow-on load of an earlier load edge L and arms
  // the next, and edge B comes d cycles after A. A B stamped before T reads
  // A's epoch (d up to 7) is dropped. From d = 8 on it is on the loaded time
  // line, waits and takes the next follow-on load. Edge C, too close to be
  // the next second, takes one more, and edge D one second after C locks on
  // the epoch plus one second per load edge since L.
  localparam int unsigned LOAD_GAP = 60;
  localparam int unsigned CLOSE_GAP = 70;  // C against the expected edge of a B taken as reference

  task automatic scenario_follow_close();
    tstamp_t            stamp;
    tstamp_t            stamp_a;
    tstamp_t            stamp_b;
    tstamp_t            epoch_l;
    real                instant;
    real                worst;
    int                 follow;
    int                 pulses;
    int                 outliers;
    logic signed [31:0] last_error;
    for (int d = 2; d <= 8; d++) begin
      reset_block();
      epoch_l = 64'h0000_1100_0000_0000 + (tstamp_t'(d) << 40);
      instant = real'(cycle) + 5000.0;
      short_pulse_at(instant, stamp);
      host_load(epoch_l);
      short_pulse_at(instant + LOAD_GAP, stamp);
      pulse_pair(instant + 2 * LOAD_GAP, d, stamp_a, stamp_b);
      last_error = status.last_error;
      if (d <= 7 && stamp_b - stamp_a !== tstamp_t'(d) << 16)
        fail($sformatf("B %0d cycles after A: stamps %h and %h", d, stamp_a, stamp_b));
      short_pulse_at(instant + 2 * LOAD_GAP + d + CLOSE_GAP, stamp);
      repeat (300) @(posedge clk);

      follow   = (d <= 7) ? 2 : 3;
      pulses   = 5;
      outliers = (d <= 7) ? 1 : 0;
      check_status($sformatf("C with B %0d cycles after A", d), 1'b0, 1'b0, 1'b0);
      check_counts($sformatf("C with B %0d cycles after A", d), pulses, outliers, 0);
      if (events_loaded != 1 + follow)
        fail($sformatf(
             "B %0d cycles after A: %0d EPOCH_LOADED, expected %0d", d, events_loaded, 1 + follow));
      if (events_dropped != outliers)
        fail($sformatf(
             "B %0d cycles after A: %0d dropped edges, expected %0d", d, events_dropped, outliers));
      if (d <= 7 && status.last_error !== last_error)
        fail($sformatf("dropped B %0d cycles after A changed the last error", d));

      edge_origin = instant + 2 * LOAD_GAP + d + CLOSE_GAP - real'(PERIOD) * (1.0 + ppm * 1.0e-6);
      check_load(2, epoch_l + tstamp_t'(follow + 1) * (tstamp_t'(PERIOD) << 16), 1'b0);
      check_status($sformatf("D with B %0d cycles after A", d), 1'b1, 1'b0, 1'b0);
      run_seconds(3, 4, 5, worst);
      check_counts($sformatf("after D with B %0d cycles after A", d), pulses + 3, outliers, 0);
      check_status($sformatf("after D with B %0d cycles after A", d), 1'b1, 1'b0, 1'b0);
      checks++;
      $display("follow close: B %0d cycles after A, %0d follow-on loads before D", d, follow);
    end
    dropped_expected = events_dropped;
  endtask

  // Load edge A waits behind edge X, and edge W waits behind A with a stamp on
  // A's time line. W takes no follow-on load and is judged as an ordinary
  // edge, and the frequency edge F one second after A takes A's follow-on
  // load. When W takes a second command instead, that load wins and F takes
  // W's follow-on load.
  task automatic scenario_follow_held();
    tstamp_t stamp;
    tstamp_t epoch_a;
    tstamp_t epoch_w;
    longint  x;
    for (int variant = 0; variant < 2; variant++) begin
      reset_block();
      epoch_a = 64'h0000_1300_0000_0000 + (tstamp_t'(variant) << 40);
      epoch_w = epoch_a + (tstamp_t'(1) << 36);
      edge_origin = real'(cycle) + 5000.0;
      short_pulse_at(edge_time(0), stamp);
      x = longint'($floor(edge_time(0))) + 300;

      // the command comes with X's first high sample, so A takes it
      wait_cycle(x);
      #0.4;
      pps = 1'b1;
      epoch = epoch_a;
      epoch_load = 1'b1;
      @(posedge clk);
      #0.4;
      pps = 1'b0;
      epoch_load = 1'b0;
      short_pulse_at(real'(x + 3), stamp);
      if (variant == 1) begin
        wait_cycle(x + 8);
        #0.4;
        epoch = epoch_w;
        epoch_load = 1'b1;
        @(posedge clk);
        #0.4;
        epoch_load = 1'b0;
      end
      short_pulse_at(real'(x + 14), stamp);
      repeat (300) @(posedge clk);
      check_status($sformatf("W, variant %0d", variant), 1'b0, 1'b0, 1'b0);
      check_counts($sformatf("W, variant %0d", variant), 4, 2 - variant, 0);
      if (events_loaded != 1 + variant)
        fail($sformatf("W, variant %0d: %0d EPOCH_LOADED", variant, events_loaded));

      edge_origin = real'(x + 3);
      check_load(1, ((variant == 0) ? epoch_a : epoch_w) + (tstamp_t'(PERIOD) << 16), 1'b0);
      check_status($sformatf("F, variant %0d", variant), 1'b1, 1'b0, 1'b0);
      check_counts($sformatf("F, variant %0d", variant), 5, 2 - variant, 0);
      if (events_loaded != 2 + variant)
        fail($sformatf("F, variant %0d: %0d EPOCH_LOADED", variant, events_loaded));
      checks++;
      $display("follow held: variant %0d", variant);
    end
  endtask

  initial begin
    string scenario;
    string jitter_name[2] = '{"first_jitter_milli", "second_jitter_milli"};
    int seed;
    int ppm_milli;
    errors  = 0;
    checks  = 0;
    cycle   = 0;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "lock";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ppm_milli=%d", ppm_milli)) ppm_milli = 0;
    void'($urandom(seed));
    ppm = real'(ppm_milli) / 1000.0;
    if (ppm_milli == 0) ppm = real'($urandom_range(0, 100000)) / 1000.0 - 50.0;
    jitter_cycles = 1.2;  // 3 ns
    jitter_calls = 0;
    dropped_expected = 0;
    last_outlier_error = '0;
    foreach (jitter_name[n]) begin
      int milli;
      if ($value$plusargs({jitter_name[n], "=%d"}, milli))
        forced_jitter.push_back(real'(milli) / 1000.0);
    end
    pps = 1'b0;
    epoch = '0;
    epoch_load = 1'b0;
    kp = KP;
    ki = KI;
    pps_window = WINDOW;
    good_edges = GOOD_EDGES;
    reset_block();
    case (scenario)
      "lock": scenario_lock();
      "holdover": scenario_holdover();
      "reset": scenario_reset();
      "busy": scenario_busy();
      "acq_load": scenario_acq_load();
      "holdover_load": scenario_holdover_load();
      "holdover_good": scenario_holdover_good();
      "load_in_flight": scenario_load_in_flight();
      "pps_at_reset": scenario_pps_at_reset();
      "follow_close": scenario_follow_close();
      "follow_held": scenario_follow_held();
      default: fail({"unknown scenario ", scenario});
    endcase
    if (events_dropped != dropped_expected)
      fail($sformatf(
           "%0d outlier events with zero error, expected %0d", events_dropped, dropped_expected));
    $display("tb_timebase %s ppm %f checks %0d errors %0d", scenario, ppm, checks, errors);
    if (checks == 0) fail("no edge was checked");
    if (errors != 0) $fatal(1, "tb_timebase FAILED");
    $display("tb_timebase PASSED");
    $finish;
  end

endmodule
