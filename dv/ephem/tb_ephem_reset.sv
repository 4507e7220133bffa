// Testbench of the ephemeris predictor through block resets in mid-traffic.
module tb_ephem_reset;
  import cup_pkg::*;

  localparam tstamp_t RATE_STEP = 64'h1_0003;
  localparam tstamp_t SAMPLE = 64'h1_0000;
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned SETTLE_SLOTS = 2 * 256 + 16;
  localparam real FCW_TOL = 24.0;  // FCW LSBs, bound of the unit note plus one slope
  localparam real DELAY_TOL = 2.0 ** 26;  // 2^-14 samples in Q24.40
  localparam real HZ = 2.0 ** 64 / 400.0e6;  // Doppler coefficient units per Hz
  localparam real TAU_S = 2.0 ** 24 / 400.0e6;

  logic     clk;
  logic     rst_n;
  slot_t    slot;
  eph_seg_t seg;
  logic     arm;
  logic     cancel;
  logic     sw_apply;
  logic     sw_load;
  eph_seg_t sw_seg;
  eslot_t   eslot;
  logic     stale;
  logic     active_valid;
  logic     pending_armed;
  logic     ev_rejected;
  logic     ev_activated;
  logic     ev_expired;

  cup_ephem dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_slot         (slot),
      .i_load_epoch   ('0),
      .i_seg          (seg),
      .i_arm          (arm),
      .i_cancel       (cancel),
      .i_sw_apply     (sw_apply),
      .i_sw_load      (sw_load),
      .i_sw_seg       (sw_seg),
      .o_eslot        (eslot),
      .o_stale        (stale),
      .o_active_valid (active_valid),
      .o_pending_armed(pending_armed),
      .o_ev_rejected  (ev_rejected),
      .o_ev_activated (ev_activated),
      .o_ev_expired   (ev_expired)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // MODEL
  // The expected output of a slot is the exact cubic of the segment that the
  // testbench knows to be active, or zero while none is.
  eph_seg_t    model_seg;
  bit          model_active;
  tstamp_t     check_from;  // first T checked against the cubic
  int unsigned errors;
  int unsigned checked;
  int unsigned zero_checked;
  int unsigned count_activated;
  int unsigned count_rejected;
  int unsigned count_expired;
  int unsigned rst_cycles;

  function automatic eph_seg_t make_seg(real hz, real hz_per_s, real samples, real rate);
    eph_seg_t s;
    s = '0;
    s.doppler[0] = 64'($rtoi(hz * HZ));
    s.doppler[1] = 64'($rtoi(hz_per_s * TAU_S * HZ));
    s.delay[0] = 64'($rtoi(samples * 2.0 ** 40));
    s.delay[1] = 64'($rtoi(rate * 2.0 ** 24 * 2.0 ** 40));
    return s;
  endfunction

  function automatic real tau_of(tstamp_t t, tstamp_t start);
    return real'(longint'(t - start)) / 2.0 ** 40;
  endfunction

  always @(negedge clk) begin
    real tau;
    real fcw_exact;
    real delay_exact;
    if (!rst_n) begin
      rst_cycles++;
      // the banks and the slot pipeline are cleared from the first reset edge
      if (rst_cycles > 1 && (active_valid || pending_armed || eslot.slot.valid || stale ||
                             eslot.fcw != 0 || eslot.delay != 0)) begin
        errors++;
        $error("state visible in reset: active %b pending %b slot %b", active_valid, pending_armed,
               eslot.slot.valid);
      end
      if (rst_cycles > 1 && (ev_activated || ev_rejected || ev_expired)) begin
        errors++;
        $error("event in reset");
      end
    end else begin
      rst_cycles = 0;
      count_activated += ev_activated;
      count_rejected += ev_rejected;
      count_expired += ev_expired;
      if (eslot.slot.valid) begin
        if (!model_active || longint'(eslot.slot.t - model_seg.start) < 0) begin
          zero_checked++;
          if (eslot.fcw != 0 || eslot.delay != 0) begin
            errors++;
            if (errors < 10) $error("T %h: output without an active segment", eslot.slot.t);
          end
        end else if (longint'(eslot.slot.t - check_from) >= 0) begin
          tau = tau_of(eslot.slot.t, model_seg.start);
          fcw_exact = (real'($signed(model_seg.doppler[0])) +
                       real'($signed(model_seg.doppler[1])) * tau) / 65536.0;
          delay_exact = real'($signed(model_seg.delay[0])) +
              real'($signed(model_seg.delay[1])) * tau;
          checked++;
          if ((real'($signed(
                  eslot.fcw
              )) - fcw_exact > FCW_TOL) || (fcw_exact - real'($signed(
                  eslot.fcw
              )) > FCW_TOL) || (real'($signed(
                  eslot.delay
              )) - delay_exact > DELAY_TOL) || (delay_exact - real'($signed(
                  eslot.delay
              )) > DELAY_TOL)) begin
            errors++;
            if (errors < 10)
              $error(
                  "T %h: fcw %0d exact %.1f delay %0d exact %.1f",
                  eslot.slot.t,
                  eslot.fcw,
                  fcw_exact,
                  eslot.delay,
                  delay_exact
              );
          end
        end
      end
    end
  end

  // STIMULUS
  task automatic step(int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      arm        = 1'b0;
      cancel     = 1'b0;
      sw_apply   = 1'b0;
      sw_load    = 1'b0;
      slot.t     = slot.t + RATE_STEP;
      slot.valid = ($urandom_range(0, 9) != 0);
      slot.gap   = !slot.valid;
      slot.data  = cplx16_t'($urandom);
    end
  endtask

  task automatic host_arm(eph_seg_t segment, tstamp_t start);
    seg = segment;
    seg.start = start;
    arm = 1'b1;
    step();
  endtask

  // The model follows a segment from its start, and checks the cubic once
  // the first evaluation after the start has reached the ramps
  task automatic model_follow(eph_seg_t segment, tstamp_t start);
    model_seg = segment;
    model_seg.start = start;
    model_active = 1'b1;
    check_from = start + SETTLE_SLOTS * RATE_STEP;
  endtask

  task automatic block_reset(int unsigned cycles);
    rst_n = 1'b0;
    model_active = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  initial begin
    eph_seg_t seg_a;
    eph_seg_t seg_b;
    eph_seg_t seg_c;
    eph_seg_t seg_d;
    tstamp_t  start;
    errors = 0;
    checked = 0;
    zero_checked = 0;
    count_activated = 0;
    count_rejected = 0;
    count_expired = 0;
    rst_cycles = 0;
    model_active = 1'b0;
    check_from = '0;
    seg_a = make_seg(450.0e3, -6.0e3, 1.0e6, 23.0e-6);
    seg_b = make_seg(-590.0e3, 6.0e3, 3.0e6, -23.0e-6);
    seg_c = make_seg(-120.0e3, 4.0e3, 2.0e5, 10.0e-6);
    seg_d = make_seg(300.0e3, -2.0e3, 5.0e5, -5.0e-6);
    rst_n = 1'b0;
    slot = '0;
    slot.t = {16'h0042, $urandom, 16'h0000};
    seg = '0;
    sw_seg = '0;
    arm = 1'b0;
    cancel = 1'b0;
    sw_apply = 1'b0;
    sw_load = 1'b0;
    step(4);
    rst_n = 1'b1;

    // segment A active, B pending
    start = slot.t + LEAD_Q + 100 * SAMPLE;
    host_arm(seg_a, start);
    model_follow(seg_a, start);
    step(66_000);
    expect_true(count_activated == 1 && active_valid, "segment A active");
    host_arm(seg_b, slot.t + 2 * LEAD_Q);
    step(3000);
    expect_true(pending_armed, "segment B pending");

    // reset in mid-traffic, an arm in the first cycle after it
    block_reset(5);
    start = slot.t + LEAD_Q + 200_000 * SAMPLE + 64'h4321;
    host_arm(seg_c, start);
    step(2);
    expect_true(pending_armed && !active_valid, "segment C pending after the reset");
    model_follow(seg_c, start);
    step(70_000);
    expect_true(count_activated == 1, "no activation of the cleared segment B");
    step(200_000);
    expect_true(count_activated == 2 && active_valid, "segment C active");
    step(100_000);

    // reset with C active, a late arm in the first cycle after it, then a switch load
    block_reset(3);
    host_arm(seg_a, slot.t + LEAD_Q - SAMPLE);
    step(LATENCY);
    expect_true(count_rejected == 1 && !pending_armed && !active_valid, "late arm after reset");
    step(500);
    sw_seg = seg_d;
    sw_seg.start = slot.t;
    sw_apply = 1'b1;
    sw_load = 1'b1;
    model_follow(seg_d, slot.t);
    step(3000);
    expect_true(active_valid, "switch load after reset");

    // reset in the cycle of a switch load
    sw_seg = seg_b;
    sw_seg.start = slot.t;
    sw_apply = 1'b1;
    sw_load = 1'b1;
    block_reset(2);
    step(2000);
    expect_true(!active_valid && count_activated == 2 && count_expired == 0,
                "switch load lost in the reset");

    expect_true(checked > 50_000 && zero_checked > 50_000, "every phase was checked");
    $display("tb_ephem_reset: %0d slots checked against the cubic, %0d zero slots, %0d errors",
             checked, zero_checked, errors);
    if (errors != 0) $fatal(1, "tb_ephem_reset FAILED");
    $display("tb_ephem_reset PASSED");
    $finish;
  end

endmodule
