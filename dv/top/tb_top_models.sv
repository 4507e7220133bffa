// Self-test of the testbench models against closed-form values.
module tb_top_models;
  import tb_top_pkg::*;

  int failures = 0;

  task automatic check(string what, real seen, real expected, real tolerance);
    bit good = abs_real(seen - expected) <= tolerance;
    $display("%s %s: seen %.9g expected %.9g tolerance %.3g", good ? "ok  " : "FAIL", what, seen,
             expected, tolerance);
    if (!good) begin
      failures++;
      $error("%s out of tolerance", what);
    end
  endtask

  // ORBIT
  task automatic test_orbit();
    tb_orbit zenith = new(550.0, 0.0, 0.0);
    tb_orbit low = new(550.0, 0.0, -238.0);
    tb_orbit offset = new(550.0, 400.0, -100.0);
    real carrier = 20.0e9;
    real rs = EARTH_RADIUS + 550.0e3;
    real omega = $sqrt(EARTH_MU / (rs * rs * rs));
    real rate = -carrier * rs * EARTH_RADIUS * omega * omega / (550.0e3 * LIGHT_SPEED);
    real beta = 400.0e3 / EARTH_RADIUS;
    real angle = omega * -100.0;
    real range = $sqrt(
        rs * rs + EARTH_RADIUS * EARTH_RADIUS - 2.0 * rs * EARTH_RADIUS * $cos(beta) * $cos(angle)
    );
    real range_rate = rs * EARTH_RADIUS * $cos(beta) * omega * $sin(angle) / range;

    check("zenith delay (s)", zenith.delay_s(0.0), 550.0e3 / LIGHT_SPEED, 1.0e-12);
    // Light time makes the signal received at closest approach older than it
    check("zenith Doppler (Hz)", zenith.doppler_hz(0.0, carrier), -rate * 550.0e3 / LIGHT_SPEED,
          0.1);
    check("zenith Doppler rate (Hz/s)", zenith.doppler_rate_hz_s(0.0, carrier), rate, abs_real(rate
          ) * 1.0e-3);
    check("zenith elevation (deg)", zenith.elevation_deg(0.0), 90.0, 1.0e-6);
    check("offset pass range (m)", offset.range_m(offset.pass_time), range, 1.0e-3);
    check("offset pass Doppler (Hz)", offset.doppler_hz(0.0, carrier),
          -carrier * range_rate / LIGHT_SPEED, 20.0);
    check("10 deg pass delay drift (ppm)", (low.delay_s(0.01) - low.delay_s(-0.01)) / 0.02 * 1.0e6,
          -22.9, 0.3);
    check("10 deg pass elevation (deg)", low.elevation_deg(0.0), 10.0, 0.2);
  endtask

  // SECOND SATELLITE
  // The next satellite in the plane passes every point a fixed time later,
  // and the other beam's satellite leaks in at its programmed level.
  task automatic test_second_satellite();
    tb_orbit first = new(550.0, 400.0, 30.0);
    tb_orbit next = first.trailing(10.0);
    real spacing = 10.0 / 360.0 * 2.0 * PI / first.angular_rate;
    tb_channel beam[2];
    real re[2][$], im[2][$];
    real leak = 0.0;
    real own = 0.0;
    real level = 0.0;
    int blocked_nonzero = 0;
    tb_rng rng = new(13);
    check("next satellite: delay is the first one's, spacing earlier (s)", next.delay_s(0.0),
          first.delay_s(-spacing), 1.0e-12);
    check("next satellite: Doppler (Hz)", next.doppler_hz(0.0, 20.0e9), first.doppler_hz(
          -spacing, 20.0e9), 1.0e-3);
    check("next satellite: Doppler step at 10 deg spacing (kHz)", (next.doppler_hz(0.0, 20.0e9
          ) - first.doppler_hz(0.0, 20.0e9)) / 1.0e3, 536.3, 1.0);
    check("next satellite: delay step (ms)", (next.delay_s(0.0) - first.delay_s(0.0)) * 1.0e3,
          1.4724, 1.0e-3);

    for (int c = 0; c < 2; c++) begin
      tb_orbit sat;
      for (int m = 0; m < 40000; m++) begin
        re[c].push_back((0.5 + 0.5 * c) * rng.gauss());
        im[c].push_back((0.5 + 0.5 * c) * rng.gauss());
      end
      sat = (c == 0) ? first : next;
      beam[c] = new(sat, 20.0e9, -sat.delay_s(0.0) * SAMPLE_RATE - 5000.0, 0.0, 21 + c);
      beam[c].set_tx(re[c], im[c]);
    end
    beam[0].set_leak(beam[1], -10.0);
    beam[1].set_leak(beam[0], -20.0);
    beam[0].set_impairments(0.0, 0, 0.0);
    beam[1].set_impairments(0.0, 0, 0.0);
    beam[0].set_blockage("10000:10500");
    for (int cycle = 0; cycle < 12000; cycle++) begin
      shortint out_i[2], out_q[2];
      real clean_re[2], clean_im[2];
      for (int c = 0; c < 2; c++) beam[c].receive(out_i[c], out_q[c]);
      for (int c = 0; c < 2; c++) beam[c].clean_at(cycle, clean_re[c], clean_im[c]);
      if (cycle >= 10000 && cycle < 10500) begin
        if (out_i[0] != 0 || out_q[0] != 0) blocked_nonzero++;
        continue;
      end
      if (cycle < 1000) continue;
      own += clean_re[0] ** 2 + clean_im[0] ** 2;
      leak += (out_i[0] / beam[0].gain - clean_re[0]) ** 2 + (out_q[0] / beam[0].gain - clean_im[0]) ** 2;
      level += real'(out_i[0]) ** 2 + real'(out_q[0]) ** 2;
    end
    check("leak of the other satellite (dB)", 10.0 * $log10(leak / own), -10.0, 0.2);
    check("input level with the leak (dBFS)", 10.0 * $log10(level / 10500.0 / (FULL_SCALE ** 2)),
          -12.0, 0.2);
    check("blocked beam: samples other than zero", blocked_nonzero, 0, 0);
  endtask

  // INTERPOLATOR
  task automatic test_interpolator();
    tb_orbit orbit = new(550.0, 0.0, 0.0);
    tb_channel channel = new(orbit, 20.0e9, 0.0, 0.0, 7);
    tb_rng rng = new(11);
    real re[$], im[$];
    real error = 0.0;
    real power = 0.0;
    real f1 = 0.385;
    real f2 = -0.21;
    for (int m = 0; m < 20000; m++) begin
      re.push_back($cos(2.0 * PI * f1 * m) + 0.5 * $cos(2.0 * PI * f2 * m + 1.0));
      im.push_back($sin(2.0 * PI * f1 * m) + 0.5 * $sin(2.0 * PI * f2 * m + 1.0));
    end
    channel.set_tx(re, im);
    for (int n = 0; n < 4000; n++) begin
      real x = 1000.0 + 18000.0 * rng.uniform();
      real seen_re, seen_im, want_re, want_im;
      channel.interpolate(x, seen_re, seen_im);
      want_re = $cos(2.0 * PI * f1 * x) + 0.5 * $cos(2.0 * PI * f2 * x + 1.0);
      want_im = $sin(2.0 * PI * f1 * x) + 0.5 * $sin(2.0 * PI * f2 * x + 1.0);
      error += (seen_re - want_re) ** 2 + (seen_im - want_im) ** 2;
      power += want_re ** 2 + want_im ** 2;
    end
    check("interpolator error at 0.385 fs (dB)", 10.0 * $log10(error / power), -90.0, 20.0);
  endtask

  // CHANNEL
  // A tone through the channel must come out shifted by the orbit's Doppler
  // and delayed by its light time, whatever the clock error.
  task automatic test_channel();
    tb_orbit orbit = new(550.0, 0.0, -238.0);
    real ppm = 40.0;
    real epoch = -2400000.0;
    tb_channel channel = new(orbit, 20.0e9, epoch, ppm, 3);
    real re[$], im[$];
    real tone = 0.01;
    real cycle = 300000.0;
    real a_re, a_im, b_re, b_im, turns, expected, want_re, want_im, x;
    for (int m = 0; m < 400000; m++) begin
      re.push_back($cos(2.0 * PI * tone * m));
      im.push_back($sin(2.0 * PI * tone * m));
    end
    channel.set_tx(re, im);
    channel.set_taps("0:0:0");
    channel.clean(cycle, a_re, a_im);
    channel.clean(cycle + 1.0, b_re, b_im);
    turns = $atan2(b_im * a_re - b_re * a_im, b_re * a_re + b_im * a_im) / (2.0 * PI);
    expected = (tone * (1.0 + 22.9e-6) +
                orbit.doppler_hz(cycle / (1.0 + ppm * 1.0e-6) / SAMPLE_RATE, 20.0e9) /
                SAMPLE_RATE) / (1.0 + ppm * 1.0e-6);
    check("tone frequency through channel (cyc/sample)", turns, expected, 2.0e-7);

    // Absolute value: tone at x times the carrier phase of the light time
    x = cycle / (1.0 + ppm * 1.0e-6) -
        orbit.delay_s(cycle / (1.0 + ppm * 1.0e-6) / SAMPLE_RATE) * SAMPLE_RATE - epoch;
    turns = tone * x - 20.0e9 * orbit.delay_s(cycle / (1.0 + ppm * 1.0e-6) / SAMPLE_RATE);
    turns = turns - $floor(turns);
    want_re = $cos(2.0 * PI * turns);
    want_im = $sin(2.0 * PI * turns);
    check("received tone, real part", a_re, want_re, 1.0e-4);
    check("received tone, imaginary part", a_im, want_im, 1.0e-4);

    // Arrival of sample m through the first of two taps
    channel.set_taps("0:0:0,40:-3:90");
    check("tap power centroid (samples)", channel.centroid, 40.0 * 0.5012 / 1.5012, 1.0e-3);
    check("arrival cycle solves the mapping", channel.tx_position(
          channel.arrival_cycle(200000.0), channel.links[0].first_path), 200000.0, 1.0e-6);
  endtask

  // NOISE, SCALING, BLOCKAGE, PHASE NOISE
  task automatic test_noise();
    tb_orbit   orbit = new(550.0, 0.0, 0.0);
    tb_channel channel = new(orbit, 12.0e9, -730000.0, 0.0, 5);
    real re[$], im[$];
    real total = 0.0;
    real blocked_power = 0.0;
    real phase_var = 0.0;
    real last_phase;
    shortint out_i, out_q;
    tb_rng rng = new(9);
    for (int m = 0; m < 200000; m++) begin
      re.push_back(0.1 * rng.gauss());
      im.push_back(0.1 * rng.gauss());
    end
    channel.set_tx(re, im);
    channel.set_impairments(10.0, 1, 1000.0);
    channel.set_blockage("10000:20000");
    for (int c = 0; c < 60000; c++) begin
      last_phase = channel.pn_phase;
      channel.receive(out_i, out_q);
      phase_var += (channel.pn_phase - last_phase) ** 2;
      if (c >= 10000 && c < 20000) blocked_power += real'(out_i) ** 2 + real'(out_q) ** 2;
      else if (c >= 30000) total += real'(out_i) ** 2 + real'(out_q) ** 2;
    end
    check("input level (dBFS)", 10.0 * $log10(total / 30000.0 / (32767.0 ** 2)), -12.0, 0.1);
    check("in-band SNR from blockage noise (dB)", 10.0 * $log10(
          (total / 30000.0 - blocked_power / 10000.0) / (blocked_power / 10000.0 * 3200.0 / 4096.0)
          ), 10.0, 0.2);
    check("Wiener step variance (rad^2)", phase_var / 60000.0, 2.0 * PI * 1000.0 / SAMPLE_RATE,
          2.0 * PI * 1000.0 / SAMPLE_RATE * 0.05);
  endtask

  // EPHEMERIS FIT
  task automatic test_fit();
    tb_orbit orbit = new(550.0, 0.0, -238.0);
    tb_ephem_fit fit = new(orbit, 20.0e9, 0.0, 0.0, 1);
    tb_ephem_fit biased = new(orbit, 20.0e9, 30000.0, 2.5, 1);
    real start = 100000.0;
    real span = 16777216.0;
    real worst_doppler = 0.0;
    real worst_delay = 0.0;
    fit.fit(start, span);
    biased.fit(start, span);
    for (int n = 0; n <= 200; n++) begin
      real t = start + span * n / 200.0;
      worst_doppler = max_real(
          worst_doppler,
          abs_real(
              fit.eval_doppler(t, start) - orbit.doppler_hz(t / SAMPLE_RATE, 20.0e9) / SAMPLE_RATE)
      );
      worst_delay = max_real(
          worst_delay,
          abs_real(
              fit.eval_delay(t, start) - orbit.delay_s(t / SAMPLE_RATE) * SAMPLE_RATE)
      );
    end
    check("cubic fit, worst Doppler error (Hz)", worst_doppler * SAMPLE_RATE, 0.0, 0.05);
    check("cubic fit, worst delay error (samples)", worst_delay, 0.0, 1.0e-3);
    check("injected Doppler error (Hz)", (biased.eval_doppler(start, start) - fit.eval_doppler(
          start, start)) * SAMPLE_RATE, 30000.0, 0.01);
    check("injected delay error (samples)", biased.eval_delay(start, start) - fit.eval_delay(
          start, start), 2.5, 1.0e-6);
  endtask

  // SINK AND PPS
  task automatic test_sources();
    tb_stall_profile none_profile = new("none", 1);
    tb_stall_profile short_profile = new("short", 2);
    tb_stall_profile long_profile = new("long", 3);
    tb_pps_source pps = new(1000.0, 100000.0, 3.0, 10.0, "3,5", 0.0, 4);
    int stalls_none = 0;
    int stalls_short = 0;
    int longest_short = 0;
    int longest_long = 0;
    int run = 0;
    real jitter = 0.0;
    int edges = 0;
    int drops = 0;
    for (int c = 0; c < 1000000; c++) begin
      if (!none_profile.next_ready()) stalls_none++;
      if (!short_profile.next_ready()) begin
        stalls_short++;
        run++;
        longest_short = (run > longest_short) ? run : longest_short;
      end else run = 0;
    end
    run = 0;
    for (int c = 0; c < 2000000; c++)
      if (!long_profile.next_ready()) begin
        run++;
        longest_long = (run > longest_long) ? run : longest_long;
      end else run = 0;
    check("sink none, stalled cycles", stalls_none, 0, 0);
    check("sink short, stalled fraction", stalls_short / 1.0e6, 0.16, 0.03);
    check("sink short, longest stall", longest_short, 16, 0);
    check("sink long, a stall of 4000..12000", longest_long, 8000, 4000);
    for (int k = 0; k < 2000; k++) begin
      real edge_ps = pps.edge_time_ps(k);
      if (edge_ps < 0.0) drops++;
      else begin
        edges++;
        jitter += (edge_ps / 2500.0 - pps.edge_cycle(k)) ** 2;
      end
    end
    check("PPS dropped edges", drops, 2, 0);
    check("PPS jitter RMS (ns)", $sqrt(jitter / edges) * 2.5, 3.0, 0.3);
    check("PPS edge stretched by the clock error (cycles)", pps.edge_cycle(10),
          (1000.0 + 10 * 100000.0) * (1.0 + 10.0e-6), 1.0e-6);
  endtask

  initial begin
    test_orbit();
    test_second_satellite();
    test_interpolator();
    test_channel();
    test_noise();
    test_fit();
    test_sources();
    if (failures == 0) $display("PASS tb_top_models");
    else $display("FAIL tb_top_models: %0d checks", failures);
    $finish;
  end

endmodule
