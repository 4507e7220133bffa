// Closed-loop testbench of the tracking loops against a model of the loop equations.
`timescale 1ns / 1ps
module tb_loops;
  import cup_pkg::*;

  localparam real FS = 400.0e6;
  localparam real T_SYM = real'(SYM_LEN) / FS;
  localparam real PI = 3.14159265358979;
  localparam real FCW_PER_HZ = 281474976710656.0 / FS;  // 2^48 / fs
  localparam real DELAY_ONE = 1099511627776.0;  // 2^40
  localparam real NVAR_LEVEL = 256000.0;  // 1000 LSB^2 in Q24.8
  localparam int unsigned PILOTS = 267;
  localparam real BOOST = 16.0 / 9.0;

  // Absolute bounds after settling, well inside the receiver targets
  localparam real FREQ_RMS_BOUND = 50.0;  // Hz
  localparam real TIMING_RMS_BOUND = 0.1;  // samples
  localparam real REACQ_FREQ_BOUND = 400.0;  // Hz, right after an acquisition
  localparam int unsigned SETTLE_SYMBOLS = 1500;  // TRACK updates before measuring
  // Gear 0 alone overshoots a 2.7-sample step by about 0.6 samples at 20 dB,
  // and narrowing on the update count alone by about 1.45
  localparam real PULLIN_OVERSHOOT_BOUND = 1.25;  // samples
  // One frame's offset spreads by about 0.07 samples RMS at 10 dB
  localparam real OFFSET_BOUND = 0.3;  // samples

  // Wrap of the timing error, 4096/12 samples in 2^-16 units
  localparam longint PERIOD = 22369621;
  localparam longint HALF = 11184810;

  logic clk;
  logic rst_n;
  disc_t disc;
  mode_e mode;
  acq_result_t acq;
  logic sw_reset;
  logic commit;
  loop_cfg_t cfg;
  loop_corr_t corr;
  logic acq_applied;
  logic lol;
  loop_status_t status;
  prof_result_t prof;
  tl_state_t tl;

  cup_loops dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_disc       (disc),
      .i_mode       (mode),
      .i_acq        (acq),
      .i_sw_reset   (sw_reset),
      .i_commit     (commit),
      .i_cfg        (cfg),
      .i_prof       (prof),
      .o_corr       (corr),
      .o_acq_applied(acq_applied),
      .o_lol        (lol),
      .o_status     (status),
      .o_tl         (tl)
  );

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int errors;
  string test_case;
  bit verbose;

  task automatic fail(string message);
    errors++;
    if (errors < 30) $error("%s", message);
  endtask

  // CONFIGURATION
  // Register defaults of the interface specification, Tracking loops
  task automatic default_cfg();
    cfg.freq_hold   = 1'b0;
    cfg.timing_hold = 1'b0;
    for (int g = 0; g < 4; g++) begin
      cfg.fl_gear[g].k1 = 5'(4 + g);
      cfg.fl_gear[g].k2 = 5'(8 + 2 * g);
      cfg.fl_gear[g].k3 = 5'(14 + 2 * g);
      cfg.tl_gear[g].k1 = 5'(4 + g);
      cfg.tl_gear[g].k2 = 5'(8 + 2 * g);
    end
    cfg.gear_len[0] = 16'd16;
    cfg.gear_len[1] = 16'd64;
    cfg.gear_len[2] = 16'd256;
    cfg.lock_threshold = 16'h0400;
    cfg.lock_count = 8'd8;
    cfg.lol_threshold = 16'h0100;
    cfg.lol_count = 8'd16;
    cfg.fl_lock_threshold = 16'h0100;
    cfg.fl_lock_count = 8'd8;
    cfg.fl_lol_threshold = 16'h1000;
    cfg.fl_lol_count = 8'd16;
    cfg.tl_lock_threshold = 16'h0080;
    cfg.tl_lock_count = 8'd8;
    cfg.tl_lol_threshold = 16'h0800;
    cfg.tl_lol_count = 8'd16;
  endtask

  // REFERENCE MODEL
  // Loop equations of the unit note, in the register formats
  typedef struct {
    logic [PHASE_W-1:0] fcw;
    delay_t delay;
    logic acq;
    logic tl;
    delay_t rate;
  } expect_t;

  // Lock detector on one measure, counts of zero acting as one
  typedef struct {
    int good;
    int bad;
    bit locked;
  } detector_t;

  expect_t expected[$];
  longint m_rate, m_freq, m_fcw, m_speed, m_delay;
  int m_freq_count, m_timing_count;
  int m_lol_total;
  detector_t m_snr, m_fl, m_tl;
  longint m_lost_count;
  longint m_offset;  // b, Q16.16
  bit m_aligned;  // b known, so the timing loop steers
  bit m_step_pending;
  bit m_step_armed;  // step made, steering from the next preamble record
  longint m_step;  // first step, Q16.16
  int steps_seen;
  longint m_sum[int];  // v per frame, 2^-16 samples
  int m_records[int];
  longint offset_ready;  // cycle by which the unit has applied the last offset update

  function automatic logic [1:0] gear_of(int count);
    int b0, b1, b2;
    b0 = int'(cfg.gear_len[0]);
    b1 = b0 + int'(cfg.gear_len[1]);
    b2 = b1 + int'(cfg.gear_len[2]);
    if (count < b0) return 2'd0;
    if (count < b1) return 2'd1;
    if (count < b2) return 2'd2;
    return 2'd3;
  endfunction

  function automatic longint term(logic signed [15:0] value, int shift);
    longint v;
    v = longint'(value);
    return v <<< shift;
  endfunction

  task automatic push_expect(bit is_acq, bit is_tl);
    expect_t e;
    e.fcw   = PHASE_W'(m_fcw >>> 16);
    e.delay = m_delay;
    e.acq   = is_acq;
    e.tl    = is_tl;
    e.rate  = m_speed >>> 8;
    expected.push_back(e);
  endtask

  function automatic int least_one(logic [7:0] count);
    return (count == 0) ? 1 : int'(count);
  endfunction

  // One record on a detector; returns 1 on loss of lock
  function automatic bit detect(inout detector_t d, input bit lock_side, input bit lol_side,
                                input logic [7:0] lock_count, input logic [7:0] lol_count);
    if (lock_side) begin
      d.good = (d.good < 255) ? d.good + 1 : 255;
      if (d.good >= least_one(lock_count)) d.locked = 1;
    end else begin
      d.good = 0;
    end
    if (!lol_side) begin
      d.bad++;
      if (d.bad >= least_one(lol_count)) return 1;
    end else begin
      d.bad = 0;
    end
    return 0;
  endfunction

  task automatic clear_detectors();
    m_snr = '{0, 0, 0};
    m_fl  = '{0, 0, 0};
    m_tl  = '{0, 0, 0};
  endtask

  task automatic model_lose();
    m_lol_total++;
    if (m_lost_count != 64'hFFFF_FFFF) m_lost_count++;
    clear_detectors();
  endtask

  task automatic model_clear_track();
    m_freq_count   = 0;
    m_timing_count = 0;
    clear_detectors();
  endtask

  task automatic model_zero();
    m_rate   = 0;
    m_freq   = 0;
    m_fcw    = 0;
    m_speed  = 0;
    m_delay  = 0;
    m_offset = 0;
    m_aligned = 0;
    m_step_pending = 0;
    m_step_armed = 0;
    m_step = 0;
    m_sum.delete();
    m_records.delete();
    model_clear_track();
  endtask

  function automatic longint wrap_offset(longint x);
    while (x > HALF) x -= PERIOD;
    while (x < -HALF) x += PERIOD;
    return x;
  endfunction

  function automatic longint magnitude_int(longint x);
    return (x < 0) ? -x : x;
  endfunction

  task automatic model_disc(disc_t d);
    bit f_en, t_en, t_take, qualified, lost;
    fl_gear_t fg;
    tl_gear_t tg;
    longint lock_lhs, lock_rhs, lol_rhs;
    longint slope, diff, wide_error, value, cpe_mag, error_mag;
    logic signed [17:0] error;
    int frame;
    if (d.valid && d.preamble && m_step_armed) begin
      m_aligned = 1;
      m_step_armed = 0;
    end
    if (!d.valid || d.preamble || (mode != MODE_TRACK)) return;
    lock_lhs = longint'(d.pilot_power) * 256;
    lock_rhs = longint'(cfg.lock_threshold) * longint'(d.nvar);
    lol_rhs = longint'(cfg.lol_threshold) * longint'(d.nvar);

    // timing error against the offset, wrapped, and v = b + e
    slope = longint'(d.timing_wrapped) <<< 8;
    diff = slope - m_offset;
    if (diff > HALF) begin
      wide_error = diff - PERIOD;
      value = slope - PERIOD;
    end else if (diff < -HALF) begin
      wide_error = diff + PERIOD;
      value = slope + PERIOD;
    end else begin
      wide_error = diff;
      value = slope;
    end
    error = 18'((wide_error + 128) >>> 8);
    error_mag = magnitude_int(longint'(error));
    cpe_mag = magnitude_int(longint'(d.cpe));

    // a record below the loss-of-lock threshold moves no loop
    qualified = (lock_lhs >= lol_rhs);
    f_en = !cfg.freq_hold && qualified;
    t_take = !cfg.timing_hold && qualified;
    t_en = t_take && m_aligned;
    if (f_en || t_take) begin
      fg = cfg.fl_gear[gear_of(m_freq_count)];
      tg = cfg.tl_gear[gear_of(m_timing_count)];
      if (f_en) begin
        m_rate = m_rate + term(d.cpe, 34 - int'(fg.k3));
        m_freq = m_freq + term(d.cpe, 36 - int'(fg.k2)) + m_rate;
        m_fcw  = m_freq + term(d.cpe, 37 - int'(fg.k1));
        m_freq_count++;
      end
      if (t_en) begin
        m_speed = m_speed + (longint'(error) <<< (39 - int'(tg.k2)));
        m_delay = m_delay + (longint'(error) <<< (32 - int'(tg.k1))) + (m_speed >>> 8);
        if (error_mag <= longint'(cfg.tl_lock_threshold)) m_timing_count++;
      end
      if (t_take) begin
        frame = int'(d.tag.frame);
        if (m_records.exists(frame)) begin
          m_sum[frame] += value;
          m_records[frame]++;
        end else begin
          m_sum[frame] = value;
          m_records[frame] = 1;
        end
      end
      push_expect(0, t_en);
    end

    // detectors: pilot SNR on every record, the loops on the records they take
    lost = detect(m_snr, lock_lhs >= lock_rhs, qualified, cfg.lock_count, cfg.lol_count);
    if (f_en)
      lost |= detect(
          m_fl,
          cpe_mag <= longint'(cfg.fl_lock_threshold),
          cpe_mag <= longint'(cfg.fl_lol_threshold),
          cfg.fl_lock_count,
          cfg.fl_lol_count
      );
    if (t_en)
      lost |= detect(
          m_tl,
          error_mag <= longint'(cfg.tl_lock_threshold),
          error_mag <= longint'(cfg.tl_lol_threshold),
          cfg.tl_lock_count,
          cfg.tl_lol_count
      );
    if (lost) model_lose();
  endtask

  task automatic model_acq(fcw_t cfo, delay_t timing, delay_t offset);
    m_fcw = m_fcw + (longint'(cfo) <<< 16);
    m_freq = m_fcw;
    m_delay = m_delay + timing;
    m_offset = longint'($signed(offset[55:24]));
    m_aligned = 1;
    m_step_pending = 0;
    m_step_armed = 0;
    m_sum.delete();
    m_records.delete();
    push_expect(1, 0);
  endtask

  // First step at a frame commit in TRACK, in parts of at most one sample,
  // or dropped outside TRACK
  task automatic model_commit();
    longint part;
    if (!m_step_pending) return;
    m_step_pending = 0;
    if (mode != MODE_TRACK) return;
    do begin
      part = (m_step > 65536) ? 65536 : ((m_step < -65536) ? -65536 : m_step);
      m_delay = m_delay + (part <<< 24);
      m_step = m_step - part;
      push_expect(0, 0);
    end while (m_step != 0);
    m_step_armed = 1;
    steps_seen++;
  endtask

  // Holdover drops the last proportional term of the frequency loop
  task automatic model_hold();
    m_fcw = m_freq;
    push_expect(0, 0);
  endtask

  // Profile result of a frame: the offset update, and OUTSIDE as a timing loss of lock
  task automatic model_prof(prof_result_t r);
    int frame;
    longint mean;
    frame = int'(r.frame);
    if (r.found && m_records.exists(frame)) begin
      mean = m_sum[frame] / longint'(m_records[frame]);
      m_offset = wrap_offset(mean - longint'(r.mean_path) + (longint'(r.backoff) <<< 16));
      offset_ready = cycle + 80;
      if (!m_aligned && !m_step_pending && !cfg.timing_hold) begin
        m_step_pending = 1;
        m_step = longint'(r.mean_path) - (longint'(r.backoff) <<< 16);
      end
    end
    if (m_records.exists(frame)) begin
      m_sum.delete(frame);
      m_records.delete(frame);
    end
    if (r.outside && (mode == MODE_TRACK)) model_lose();
  endtask

  // CORRECTION MONITOR
  int updates_seen;
  int acq_applied_seen;
  int lol_seen;
  int tl_seen;
  mode_e prev_mode;

  // Resets take effect on the model at the clock edge where the unit samples them
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      model_zero();
      m_lost_count = 0;
      prev_mode = MODE_DISABLED;
    end else begin
      if (lol) lol_seen++;
      if (acq_applied) acq_applied_seen++;
      if (tl.update) tl_seen++;
      if (tl.update && !corr.update)
        fail($sformatf("cycle %0d: timing-loop state pulse without an update", cycle));
      if (corr.update) begin
        updates_seen++;
        if (expected.size() == 0) begin
          fail($sformatf("cycle %0d: unexpected correction update", cycle));
        end else begin
          expect_t e;
          e = expected.pop_front();
          if ((corr.fcw !== e.fcw) || (corr.delay !== e.delay) || (acq_applied !== e.acq))
            fail($sformatf(
                 "cycle %0d: correction fcw %h delay %h acq %b, model %h %h %b",
                 cycle,
                 corr.fcw,
                 corr.delay,
                 acq_applied,
                 e.fcw,
                 e.delay,
                 e.acq
                 ));
          if ((tl.update !== e.tl) || (e.tl && (tl.rate !== e.rate)))
            fail($sformatf(
                 "cycle %0d: timing-loop state %b rate %h, model %b %h",
                 cycle,
                 tl.update,
                 tl.rate,
                 e.tl,
                 e.rate
                 ));
        end
      end
      // a switch clears the loops without an update pulse
      if (sw_reset) begin
        expected.delete();
        model_zero();
      end else if ((mode == MODE_HOLDOVER) && (prev_mode != MODE_HOLDOVER)) begin
        model_hold();
      end
      prev_mode = mode;
    end
  end

  // STIMULUS HELPERS
  task automatic send_disc(disc_t d);
    @(negedge clk);
    disc = d;
    model_disc(d);
    @(negedge clk);
    disc = '0;
  endtask

  task automatic send_acq(fcw_t cfo, delay_t timing, delay_t offset);
    @(negedge clk);
    acq.valid = 1'b1;
    acq.ok = 1'b1;
    acq.cfo = cfo;
    acq.timing = timing;
    acq.offset = offset;
    acq.frame = 16'(cycle);
    model_acq(cfo, timing, offset);
    @(negedge clk);
    acq = '0;
  endtask

  task automatic send_prof(prof_result_t r);
    @(negedge clk);
    prof = r;
    model_prof(r);
    @(negedge clk);
    prof = '0;
  endtask

  task automatic send_commit();
    @(negedge clk);
    commit = 1'b1;
    model_commit();
    @(negedge clk);
    commit = 1'b0;
    repeat (400) if (expected.size() != 0) @(negedge clk);
  endtask

  task automatic send_acq_fail();
    @(negedge clk);
    acq.valid = 1'b1;
    acq.ok = 1'b0;
    acq.cfo = fcw_t'($urandom);
    acq.timing = delay_t'({$urandom, $urandom});
    acq.offset = delay_t'({$urandom, $urandom});
    @(negedge clk);
    acq = '0;
  endtask

  task automatic send_sw_reset();
    @(negedge clk);
    sw_reset = 1'b1;
    @(negedge clk);
    sw_reset = 1'b0;
    mode = MODE_ACQUIRE;
  endtask

  // Datapath reset with an acquisition result in the first cycle after it
  task automatic dp_reset(int length, fcw_t cfo, delay_t timing, delay_t offset);
    @(negedge clk);
    rst_n = 1'b0;
    mode  = MODE_DISABLED;
    repeat (length) @(negedge clk);
    if (status.timing_offset !== '0) fail("offset not cleared by the datapath reset");
    rst_n = 1'b1;
    mode = MODE_ACQUIRE;
    acq.valid = 1'b1;
    acq.ok = 1'b1;
    acq.cfo = cfo;
    acq.timing = timing;
    acq.offset = offset;
    model_acq(cfo, timing, offset);
    @(negedge clk);
    acq = '0;
  endtask

  // Mode machine of the switch controller, as far as the loops see it
  always @(posedge clk) begin
    if (rst_n) begin
      if (lol && (mode == MODE_TRACK)) begin
        mode <= MODE_HOLDOVER;
        model_clear_track();
      end else if (acq_applied) begin
        mode <= MODE_SYNC;
        model_clear_track();
      end
    end
  end

  // CHANNEL AND DISCRIMINATOR MODEL
  real f0, rate, theta0, drift_ppm;
  real slope_bias;  // slope zero against the first path, from the echoes
  int  backoff;
  real snr_db;
  real psi, psi_ref, prev_residual;
  real acq_freq_sigma, acq_timing_sigma;
  int slot_cycles, disc_at;
  bit blocked;

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0 - 0.5;
  endfunction

  function automatic real true_freq(int symbol);
    return f0 + rate * real'(symbol) * T_SYM;
  endfunction

  function automatic real true_delay(int symbol);
    return theta0 + drift_ppm * 1.0e-6 * real'(symbol * SYM_LEN);
  endfunction

  function automatic real corr_freq();
    return real'($signed(corr.fcw)) / FCW_PER_HZ;
  endfunction

  function automatic real corr_delay();
    return real'($signed(corr.delay)) / DELAY_ONE;
  endfunction

  function automatic real magnitude(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic real wrap(real x);
    return x - $floor(x + 0.5);
  endfunction

  function automatic real wrap_samples(real x);
    real period;
    period = 4096.0 / 12.0;
    return x - period * $floor(x / period + 0.5);
  endfunction

  // Discriminators of one symbol from the phase and delay it was received with.
  // The slope delay tau of the first path, B samples into the window, is
  // ambiguous modulo 4096/12 samples; the set carries tau - B saturated and wrapped.
  function automatic disc_t measure(int symbol, real residual_delay);
    disc_t d;
    real snr, cpe_sigma, timing_sigma, cpe, timing, tau;
    d = '0;
    d.valid = 1'b1;
    d.tag.symbol = 7'(symbol % SYMS_PER_FRAME);
    d.tag.frame = 16'(symbol / SYMS_PER_FRAME);
    if (symbol % SYMS_PER_FRAME == 0) begin
      d.preamble = 1'b1;
      return d;
    end
    snr = BOOST * (10.0 ** (snr_db / 10.0));
    cpe_sigma = 1.0 / (2.0 * PI * $sqrt(2.0 * real'(PILOTS) * snr));
    timing_sigma = 4096.0 / (2.0 * PI * 12.0) * $sqrt((1.0 / snr + 0.5 / (snr * snr)) / 265.0);
    if (blocked) begin
      cpe = uniform();
      timing = 40.0 * uniform();
    end else begin
      cpe = wrap(psi - psi_ref + cpe_sigma * gauss());
      timing = residual_delay + slope_bias + timing_sigma * gauss();
    end
    d.cpe = 16'($rtoi($floor(cpe * 65536.0 + 0.5)));
    tau = wrap_samples(real'(backoff) + timing);
    timing = tau - real'(backoff);
    d.timing_wrapped = TIMING_WRAPPED_W'($rtoi($floor(wrap_samples(timing) * 256.0 + 0.5)));
    if (timing > 127.99) timing = 127.99;
    if (timing < -128.0) timing = -128.0;
    d.timing = 16'($rtoi($floor(timing * 256.0 + 0.5)));
    d.nvar = NVAR_W'($rtoi(NVAR_LEVEL));
    d.pilot_power = NVAR_W'($rtoi(NVAR_LEVEL * (blocked ? 0.3 : snr)));
    return d;
  endfunction

  // MEASUREMENT
  int track_updates;
  real freq_sq, timing_sq, freq_peak, timing_peak;
  int measured;

  task automatic clear_stats();
    freq_sq = 0.0;
    timing_sq = 0.0;
    freq_peak = 0.0;
    timing_peak = 0.0;
    measured = 0;
  endtask

  // SYMBOL LOOP
  // Slot s carries symbol s at the derotator with the correction present at
  // its start; the discriminator of symbol s - 1 arrives inside it.
  int symbol;
  disc_t pending_disc;
  bit pending_valid;
  int acq_due;
  bit acq_armed;
  real acq_residual_f, acq_residual_t, acq_offset;
  real acq_timing_extra;
  bit check_bounds;

  // First path of each frame's profile symbols taken in TRACK
  real path_sum[int];
  int path_count[int];
  bit outside_next;

  function automatic delay_t to_delay(real samples);
    return delay_t'(longint'(samples * 65536.0)) <<< 24;
  endfunction

  // Result of the frame before the current one, a few slots after it closed
  task automatic frame_result();
    prof_result_t r;
    int frame;
    real path;
    frame = symbol / SYMS_PER_FRAME - 1;
    if (!path_count.exists(frame)) return;
    path = real'(backoff) + path_sum[frame] / real'(path_count[frame]) + 0.02 * gauss();
    r = '0;
    r.valid = 1'b1;
    r.frame = 16'(frame);
    r.found = 1'b1;
    r.outside = outside_next;
    r.count = 8'(path_count[frame]);
    r.backoff = BACKOFF_W'(backoff);
    r.mean_path = 32'($rtoi($floor(path * 65536.0 + 0.5)));
    // the line's first path differs, so an update from the wrong field shows
    r.first_path = r.mean_path + 32'sd32768;
    path_sum.delete(frame);
    path_count.delete(frame);
    outside_next = 0;
    send_prof(r);
  endtask

  task automatic run_symbols(int count);
    real residual, residual_delay, f_err, t_err;
    disc_t d;
    for (int n = 0; n < count; n++) begin
      if (symbol % SYMS_PER_FRAME == 0) send_commit();

      // correction in effect for this symbol
      @(negedge clk);
      residual = true_freq(symbol) - corr_freq();
      residual_delay = true_delay(symbol) - corr_delay();
      psi = psi + 0.5 * (prev_residual + residual) * T_SYM;
      prev_residual = residual;
      if (symbol % SYMS_PER_FRAME == 0) psi_ref = psi;
      d = measure(symbol, residual_delay);
      if (verbose)
        $display(
            "symbol %0d mode %s f_err %.2f t_err %.4f cpe %0d timing %0d",
            symbol,
            mode.name(),
            residual,
            residual_delay,
            $signed(
                d.cpe
            ),
            $signed(
                d.timing
            )
        );

      // mode machine: a preamble in SYNC initializes the comb
      if ((symbol % SYMS_PER_FRAME == 1) && (mode == MODE_SYNC)) mode = MODE_TRACK;

      // acquisition measures a preamble in ACQUIRE or HOLDOVER and reports four symbols later
      if ((symbol % SYMS_PER_FRAME == 0) && !blocked &&
          ((mode == MODE_ACQUIRE) || (mode == MODE_HOLDOVER)) && !acq_armed) begin
        acq_armed = 1;
        acq_due = symbol + 4;
        acq_residual_f = residual + acq_freq_sigma * gauss();
        acq_residual_t = residual_delay + acq_timing_sigma * gauss();
        acq_offset = wrap_samples(slope_bias + 0.1 * gauss() - (acq_residual_t - residual_delay));
        acq_residual_t = acq_residual_t - acq_timing_extra;
      end

      // profile symbols of pilot phase 3
      if ((mode == MODE_TRACK) && (symbol % 4 == 0) && (symbol % SYMS_PER_FRAME != 0)) begin
        if (!path_count.exists(symbol / SYMS_PER_FRAME)) begin
          path_sum[symbol/SYMS_PER_FRAME]   = 0.0;
          path_count[symbol/SYMS_PER_FRAME] = 0;
        end
        path_sum[symbol/SYMS_PER_FRAME] += residual_delay;
        path_count[symbol/SYMS_PER_FRAME]++;
      end

      // statistics and status checks at the slot start, after a job started late in the slot
      repeat (16) if (expected.size() != 0) @(negedge clk);
      if (mode == MODE_TRACK) begin
        if (track_updates >= SETTLE_SYMBOLS) begin
          f_err = residual;
          t_err = residual_delay;
          freq_sq += f_err * f_err;
          timing_sq += t_err * t_err;
          if (magnitude(f_err) > freq_peak) freq_peak = magnitude(f_err);
          if (magnitude(t_err) > timing_peak) timing_peak = magnitude(t_err);
          measured++;
        end
      end
      check_status();

      repeat (disc_at) @(negedge clk);
      if (acq_armed && (symbol == acq_due)) begin
        acq_armed = 0;
        send_acq(fcw_t'(longint'(acq_residual_f * FCW_PER_HZ)), to_delay(acq_residual_t), to_delay(
                 acq_offset));
        path_sum.delete();
        path_count.delete();
      end
      if (pending_valid) begin
        if ((mode == MODE_TRACK) && !pending_disc.preamble) track_updates++;
        send_disc(pending_disc);
      end
      if (symbol % SYMS_PER_FRAME == 2) begin
        repeat (10) @(negedge clk);
        frame_result();
      end
      pending_disc  = d;
      pending_valid = 1;
      while (cycle % slot_cycles != 0) @(negedge clk);
      symbol++;
    end
  endtask

  // STATUS CHECK
  task automatic check_status();
    if (!rst_n) return;
    if (expected.size() != 0) fail($sformatf("symbol %0d: correction update missing", symbol));
    if (status.freq_gear !== gear_of(m_freq_count))
      fail($sformatf(
           "symbol %0d: frequency gear %0d, model %0d after %0d updates",
           symbol,
           status.freq_gear,
           gear_of(
               m_freq_count
           ),
           m_freq_count
           ));
    if (status.timing_gear !== gear_of(m_timing_count))
      fail($sformatf(
           "symbol %0d: timing gear %0d, model %0d after %0d updates",
           symbol,
           status.timing_gear,
           gear_of(
               m_timing_count
           ),
           m_timing_count
           ));
    if (status.freq_locked !== (m_fl.locked && !cfg.freq_hold))
      fail($sformatf(
           "symbol %0d: FREQ_LOCKED %b, model %b",
           symbol,
           status.freq_locked,
           m_fl.locked && !cfg.freq_hold
           ));
    if (status.timing_locked !== (m_tl.locked && !cfg.timing_hold))
      fail($sformatf(
           "symbol %0d: TIMING_LOCKED %b, model %b",
           symbol,
           status.timing_locked,
           m_tl.locked && !cfg.timing_hold
           ));
    if ((cycle >= offset_ready) && (status.timing_offset !== (delay_t'(m_offset) <<< 24)))
      fail($sformatf(
           "symbol %0d: timing offset %h, model %h",
           symbol,
           status.timing_offset,
           delay_t'(m_offset) <<< 24
           ));
    if (lol_seen != m_lol_total)
      fail($sformatf("symbol %0d: %0d loss-of-lock pulses, model %0d", symbol, lol_seen, m_lol_total
           ));
    if (status.lock_lost_count !== count_t'(m_lost_count))
      fail(
          $sformatf(
          "symbol %0d: lock lost count %0d, model %0d", symbol, status.lock_lost_count, m_lost_count
          ));
    if ((status.freq_corr !== corr.fcw) || (status.delay_corr !== corr.delay))
      fail($sformatf("symbol %0d: status corrections differ from the outputs", symbol));
  endtask

  task automatic report_stats(string label, bit bounded);
    real f_rms, t_rms;
    if (measured == 0) begin
      fail($sformatf("%s: no symbol measured", label));
      return;
    end
    f_rms = $sqrt(freq_sq / real'(measured));
    t_rms = $sqrt(timing_sq / real'(measured));
    $display(
        "%s: %0d symbols, residual frequency %.2f Hz RMS (peak %.2f), timing %.4f samples RMS (peak %.4f)",
        label, measured, f_rms, freq_peak, t_rms, timing_peak);
    if (bounded) begin
      if (f_rms > FREQ_RMS_BOUND) fail($sformatf("%s: frequency error %.2f Hz RMS", label, f_rms));
      if (t_rms > TIMING_RMS_BOUND) fail($sformatf("%s: timing error %.4f RMS", label, t_rms));
    end
  endtask

  // Frequency error right after an acquisition result has been added
  task automatic check_reacquired(string label);
    real f_err;
    f_err = true_freq(symbol) - corr_freq();
    $display("%s: frequency error %.1f Hz after the acquisition result", label, f_err);
    if (magnitude(f_err) > REACQ_FREQ_BOUND)
      fail($sformatf("%s: frequency error %.1f Hz after acquisition", label, f_err));
  endtask

  task automatic wait_mode(mode_e target, int limit, string label);
    int start;
    start = symbol;
    while ((mode != target) && (symbol < start + limit)) run_symbols(1);
    if (mode != target) fail($sformatf("%s: mode %s not reached", label, target.name()));
  endtask

  // SCENARIOS
  task automatic start_channel(real f_start, real f_rate, real delay_start, real ppm);
    f0 = f_start;
    rate = f_rate;
    theta0 = delay_start;
    drift_ppm = ppm;
    psi = 0.0;
    psi_ref = 0.0;
    prev_residual = 0.0;
  endtask

  // Acquisition, SYNC and TRACK to the end, with the bounds checked
  task automatic scenario_track(int frames);
    track_updates = 0;
    wait_mode(MODE_SYNC, 2 * SYMS_PER_FRAME, "acquisition");
    check_reacquired("first acquisition");
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    clear_stats();
    run_symbols(frames * SYMS_PER_FRAME);
    report_stats(test_case, 1);
    check_offset(test_case);
  endtask

  // The offset settles on the slope bias, so the loop holds the first path
  task automatic check_offset(string label);
    real b;
    b = real'($signed(status.timing_offset)) / DELAY_ONE;
    $display("%s: offset %.4f samples, slope bias %.4f", label, b, slope_bias);
    if (magnitude(wrap_samples(b - slope_bias)) > OFFSET_BOUND)
      fail($sformatf("%s: offset %.4f, slope bias %.4f", label, b, slope_bias));
  endtask

  // A profile result with a kept tap outside the span is a timing loss of lock at once
  task automatic scenario_outside();
    int lost_before;
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    run_symbols(2 * SYMS_PER_FRAME);
    if (!status.timing_locked) fail("timing loop not locked before the outside result");
    lost_before  = lol_seen;
    outside_next = 1;
    wait_mode(MODE_HOLDOVER, 2 * SYMS_PER_FRAME, "timing loss of lock");
    if (lol_seen != lost_before + 1) fail("outside result did not give one loss of lock");
    if (status.timing_locked) fail("timing lock kept after the outside result");
    wait_mode(MODE_SYNC, 2 * SYMS_PER_FRAME, "reacquisition");
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync after reacquisition");
    run_symbols(2 * SYMS_PER_FRAME);
    check_offset(test_case);
  endtask

  // A timing pull-in from TRACK entry: the acquisition misses the first path by
  // the step and takes the offset right, so the loop starts in gear 0 with the
  // whole step as its error
  task automatic scenario_pullin(real step);
    real peak, err;
    acq_timing_extra = step;
    wait_mode(MODE_SYNC, 2 * SYMS_PER_FRAME, "acquisition");
    acq_timing_extra = 0.0;
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    peak = 0.0;
    for (int n = 0; n < 3 * SYMS_PER_FRAME; n++) begin
      run_symbols(1);
      err = (true_delay(symbol) - corr_delay()) * ((step < 0.0) ? 1.0 : -1.0);
      if (err > peak) peak = err;
    end
    $display("%s: step %.2f samples, overshoot %.3f samples", test_case, step, peak);
    if (peak > PULLIN_OVERSHOOT_BOUND)
      fail($sformatf("%s: overshoot %.3f samples after a %.2f-sample step", test_case, peak, step));
  endtask

  // TRACK entry without acquisition: the timing loop waits for the first
  // profile result, then steps at the frame commit after it
  task automatic scenario_bypass();
    real err, peak;
    f0 = 0.0;
    wait_mode(MODE_TRACK, 2, "bypass entry");
    while ((steps_seen == 0) && (symbol < 4 * SYMS_PER_FRAME)) begin
      run_symbols(1);
      if ((steps_seen == 0) && (corr.delay !== '0))
        fail($sformatf("symbol %0d: timing loop moved before its first step", symbol));
    end
    if (steps_seen != 1) fail($sformatf("%0d first steps", steps_seen));
    if (symbol != 2 * SYMS_PER_FRAME + 1)
      fail($sformatf("first step in symbol %0d, not at the commit of frame 2", symbol - 1));
    err = true_delay(symbol) - corr_delay();
    $display("%s: step to %.4f samples, error %.4f after it", test_case, corr_delay(), err);
    if (magnitude(err) > 0.25)
      fail($sformatf("%s: error %.4f after the first step", test_case, err));
    peak = 0.0;
    for (int n = 0; n < 3 * SYMS_PER_FRAME; n++) begin
      run_symbols(1);
      err = true_delay(symbol) - corr_delay();
      if (magnitude(err) > peak) peak = magnitude(err);
    end
    $display("%s: peak timing error %.4f samples after the step", test_case, peak);
    if (peak > 0.5) fail($sformatf("%s: peak error %.4f after the first step", test_case, peak));
    if (lol_seen != 0) fail($sformatf("%0d loss-of-lock pulses", lol_seen));
    if (acq_applied_seen != 0) fail($sformatf("%0d acquisitions applied", acq_applied_seen));
    if (steps_seen != 1) fail($sformatf("%0d first steps", steps_seen));
    check_offset(test_case);
  endtask

  // Schedule with a zero-length gear and hold bits toggled in TRACK
  task automatic scenario_gears();
    cfg.gear_len[0] = 16'd3;
    cfg.gear_len[1] = 16'd0;
    cfg.gear_len[2] = 16'd12;
    wait_mode(MODE_TRACK, 3 * SYMS_PER_FRAME, "sync");
    run_symbols(10);
    cfg.freq_hold = 1'b1;
    run_symbols(12);
    if (status.freq_gear == status.timing_gear) fail("gears did not separate under FREQ_HOLD");
    cfg.timing_hold = 1'b1;
    run_symbols(8);
    cfg.freq_hold = 1'b0;
    run_symbols(10);
    cfg.timing_hold = 1'b0;
    cfg.gear_len[2] = 16'd2;  // shortened while running
    repeat (3) @(negedge clk);
    run_symbols(40);
    if (status.freq_gear != 2'd3) fail("frequency loop did not reach gear 3");
    track_updates = SETTLE_SYMBOLS;
    clear_stats();
    run_symbols(2 * SYMS_PER_FRAME);
    report_stats(test_case, 0);
  endtask

  // SNR drop to loss of lock, blockage in HOLDOVER and reacquisition
  task automatic scenario_blockage();
    logic [PHASE_W-1:0] held_fcw;
    delay_t held_delay;
    real run_snr_db;

    // Lead the loops into lock at 20 dB. At 10 dB a record meets the timing lock threshold only
    // about a third of the time, so eight in a row are a matter of the noise seed.
    run_snr_db = snr_db;
    snr_db = 20.0;
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    run_symbols(3 * SYMS_PER_FRAME);
    if (!status.freq_locked || !status.timing_locked) fail("loops not locked before the blockage");
    snr_db  = run_snr_db;
    blocked = 1;
    wait_mode(MODE_HOLDOVER, 40, "loss of lock");
    repeat (20) @(negedge clk);
    if (corr.fcw !== PHASE_W'(m_freq >>> 16)) fail("holdover kept the proportional term");
    held_fcw   = corr.fcw;
    held_delay = corr.delay;
    run_symbols(2 * SYMS_PER_FRAME + 30);
    if ((corr.fcw !== held_fcw) || (corr.delay !== held_delay))
      fail("corrections changed in HOLDOVER");
    blocked = 0;
    wait_mode(MODE_SYNC, 2 * SYMS_PER_FRAME, "reacquisition");
    check_reacquired("reacquisition");
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync after blockage");
    track_updates = 0;
    clear_stats();
    run_symbols(22 * SYMS_PER_FRAME);
    report_stats(test_case, 1);
    if (lol_seen != 1) fail($sformatf("%0d loss-of-lock pulses, expected 1", lol_seen));
  endtask

  // Switch reset with a job in flight and in TRACK, then a full reacquisition
  task automatic scenario_sw_reset();
    disc_t d;
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    run_symbols(SYMS_PER_FRAME);
    for (int k = 0; k < 12; k++) begin
      d = measure(symbol, 0.0);
      d.preamble = 1'b0;
      send_disc(d);
      repeat (k) @(negedge clk);
      send_sw_reset();
      repeat (20) @(negedge clk);
      if ((corr.fcw !== '0) || (corr.delay !== '0)) fail("corrections not zero after switch reset");
      if (status.timing_offset !== '0) fail("offset not cleared by the switch reset");
      if (status.freq_locked || status.timing_locked) fail("lock flags kept over a switch reset");
      mode = MODE_TRACK;
      model_clear_track();
    end
    // an acquisition result in the same cycle as the reset is dropped
    fork
      send_sw_reset();
      begin
        @(negedge clk);
        acq.valid = 1'b1;
        acq.ok = 1'b1;
        acq.cfo = fcw_t'(48'd12345);
        @(negedge clk);
        acq = '0;
      end
    join
    repeat (20) @(negedge clk);
    psi_ref = psi;
    pending_valid = 0;
    scenario_track(22);
  endtask

  // Datapath reset in the middle of jobs, then a full reacquisition
  task automatic scenario_dp_reset();
    disc_t d;
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    run_symbols(SYMS_PER_FRAME);
    for (int k = 0; k < 10; k++) begin
      mode = MODE_TRACK;
      model_clear_track();
      d = measure(symbol, 0.0);
      d.preamble = 1'b0;
      send_disc(d);
      repeat (k) @(negedge clk);
      dp_reset(1 + k % 3, fcw_t'(48'd1000 * k), delay_t'(64'd77 << 32), to_delay(real'(k) - 4.0));
      if ((corr.fcw !== '0) || (corr.delay !== '0) || corr.update)
        fail("corrections not zero after datapath reset");
      if (status.timing_offset !== to_delay(real'(k) - 4.0))
        fail("offset not loaded by the result in the first cycle after the reset");
      repeat (20) @(negedge clk);
      mode = MODE_ACQUIRE;
    end
    send_sw_reset();
    repeat (20) @(negedge clk);
    pending_valid = 0;
    scenario_track(22);
  endtask

  // Requests that meet: disc and result in one cycle, result during an update,
  // failed results, discriminators outside TRACK
  task automatic scenario_collide();
    disc_t d;
    fcw_t cfo;
    int applied_before;
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    run_symbols(30);
    applied_before = acq_applied_seen;
    for (int k = 0; k < 12; k++) begin
      d = measure(symbol, 0.0);
      d.preamble = 1'b0;
      cfo = fcw_t'(48'd5000 - 48'(k * 900));
      if (k == 0) begin
        // same cycle: the update is applied first
        @(negedge clk);
        disc = d;
        model_disc(d);
        acq.valid = 1'b1;
        acq.ok = 1'b1;
        acq.cfo = cfo;
        acq.timing = delay_t'(64'd1 << 30);
        acq.offset = to_delay(-3.5);
        model_acq(cfo, acq.timing, acq.offset);
        @(negedge clk);
        disc = '0;
        acq  = '0;
      end else begin
        send_disc(d);
        repeat (k - 1) @(negedge clk);
        send_acq(cfo, delay_t'(64'(k) << 30), to_delay(real'(k) * 14.25 - 80.0));
      end
      repeat (30) @(negedge clk);
      send_acq_fail();
      repeat (30) @(negedge clk);
    end
    for (int m = 0; m < 5; m++) begin
      mode = mode_e'(m);
      model_clear_track();
      if (mode == MODE_TRACK) continue;
      d = measure(symbol, 0.0);
      d.preamble = 1'b0;
      send_disc(d);
      repeat (20) @(negedge clk);
    end
    d = measure(0, 0.0);
    mode = MODE_TRACK;
    model_clear_track();
    send_disc(d);  // preamble in TRACK
    repeat (20) @(negedge clk);
    if (acq_applied_seen != applied_before + 12)
      fail($sformatf("%0d results applied, expected 12", acq_applied_seen - applied_before));
  endtask

  // Both loops held from reset, so no record reaches a loop detector
  task automatic scenario_held();
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    run_symbols(2 * SYMS_PER_FRAME);
    if (mode != MODE_TRACK) fail("held loops left TRACK");
    if (lol_seen != 0) fail($sformatf("%0d loss-of-lock pulses with both loops held", lol_seen));
    if (status.freq_locked || status.timing_locked) fail("a held loop reports lock");
  endtask

  // Pilot SNR exactly on each threshold passes that test
  task automatic scenario_snr_edge();
    disc_t d;
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    run_symbols(SYMS_PER_FRAME);
    for (int k = 0; k < 2 * int'(cfg.lol_count); k++) begin
      d = measure(symbol, 0.0);
      d.preamble = 1'b0;
      d.nvar = NVAR_W'(1000 + 37 * k);
      d.pilot_power = NVAR_W'((longint'(cfg.lol_threshold) * longint'(d.nvar)) >>> 8);
      send_disc(d);
      repeat (20) @(negedge clk);
    end
    check_status();
    if (lol_seen != 0) fail("loss of lock on records at the threshold");
    // CPE exactly on the frequency lock threshold, timing on the offset
    for (int k = 0; k < 2 * int'(cfg.fl_lock_count); k++) begin
      d = measure(symbol, 0.0);
      d.preamble = 1'b0;
      d.cpe = (k % 2 == 0) ? cfg.fl_lock_threshold : -cfg.fl_lock_threshold;
      d.timing = 16'((m_offset + 128) >>> 8);
      d.timing_wrapped = TIMING_WRAPPED_W'(d.timing);
      d.nvar = NVAR_W'(1000 + 37 * k);
      d.pilot_power = NVAR_W'((longint'(cfg.lock_threshold) * longint'(d.nvar)) >>> 8);
      send_disc(d);
      repeat (20) @(negedge clk);
      check_status();
    end
    if (!status.freq_locked || !status.timing_locked) fail("no lock on records at the threshold");

    // one record past the loss threshold of each loop detector is not yet a loss
    d = measure(symbol, 0.0);
    d.preamble = 1'b0;
    d.cpe = cfg.fl_lol_threshold + 16'd1;
    d.timing = 16'(((m_offset + 128) >>> 8) + longint'(cfg.tl_lol_threshold) + 1);
    d.timing_wrapped = TIMING_WRAPPED_W'(d.timing);
    send_disc(d);
    repeat (20) @(negedge clk);
    check_status();
    if (lol_seen != 0) fail("loss of lock after one record past the loop thresholds");
  endtask

  // Each loop detector alone reaches its loss of lock on qualified records
  task automatic scenario_detectors();
    disc_t d;
    for (int loop = 0; loop < 2; loop++) begin
      wait_mode(MODE_TRACK, 3 * SYMS_PER_FRAME, "sync");
      run_symbols(SYMS_PER_FRAME);
      if (lol_seen != loop) fail($sformatf("%0d loss-of-lock pulses before the run", lol_seen));
      if (loop == 0) begin
        // with both loops held no detector counts, whatever the last record left
        d = measure(symbol, 0.0);
        d.preamble = 1'b0;
        d.cpe = cfg.fl_lol_threshold + 16'd1;
        send_disc(d);
        repeat (40) @(negedge clk);
        cfg.freq_hold   = 1'b1;
        cfg.timing_hold = 1'b1;
        for (int k = 0; k < int'(cfg.fl_lol_count) + 2; k++) begin
          d = measure(symbol, 0.0);
          d.preamble = 1'b0;
          send_disc(d);
          repeat (40) @(negedge clk);
        end
        check_status();
        if (lol_seen != 0) fail("loss of lock from records with both loops held");
        cfg.freq_hold   = 1'b0;
        cfg.timing_hold = 1'b0;
      end
      for (int k = 0; k < int'(loop ? cfg.tl_lol_count : cfg.fl_lol_count); k++) begin
        d = measure(symbol, 0.0);
        d.preamble = 1'b0;
        if (loop == 0) begin
          d.cpe = (k % 2 == 0) ? cfg.fl_lol_threshold + 16'd1 : -cfg.fl_lol_threshold - 16'd1;
        end else begin
          d.timing = 16'(((m_offset + 128) >>> 8) + ((k % 2 == 0) ? 1 : -1) *
                         (longint'(cfg.tl_lol_threshold) + 2));
          d.timing_wrapped = TIMING_WRAPPED_W'(d.timing);
        end
        send_disc(d);
        repeat (40) @(negedge clk);
        check_status();
      end
      if (lol_seen != loop + 1)
        fail($sformatf(
             "%s detector: %0d loss-of-lock pulses", loop ? "timing" : "frequency", lol_seen));
      if (mode != MODE_HOLDOVER) fail("no holdover after a loop loss of lock");
      pending_valid = 0;
    end
  endtask

  // Symbol spacing of the receiver, so every job runs with its real idle time
  task automatic scenario_spacing(int frames);
    wait_mode(MODE_SYNC, 2 * SYMS_PER_FRAME, "acquisition");
    check_reacquired("first acquisition");
    wait_mode(MODE_TRACK, 2 * SYMS_PER_FRAME, "sync");
    track_updates = SETTLE_SYMBOLS;
    clear_stats();
    run_symbols(frames * SYMS_PER_FRAME);
    report_stats(test_case, 0);
  endtask

  // MAIN
  initial begin
    int  frames;
    int  k1;
    int  k2;
    real f_sign;
    real drift;
    real step;
    if (!$value$plusargs("case=%s", test_case)) test_case = "track";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("slot=%d", slot_cycles)) slot_cycles = 64;
    if (!$value$plusargs("frames=%d", frames)) frames = 8;
    if (!$value$plusargs("snr=%f", snr_db)) snr_db = 10.0;
    if (!$value$plusargs("sign=%f", f_sign)) f_sign = 1.0;
    disc_at = slot_cycles - 24;
    if (slot_cycles >= 1000) disc_at = slot_cycles - 208;
    acq_freq_sigma   = 100.0;
    acq_timing_sigma = 0.25;
    default_cfg();
    if ($value$plusargs("tl3_k1=%d", k1)) cfg.tl_gear[3].k1 = 5'(k1);
    if ($value$plusargs("tl3_k2=%d", k2)) cfg.tl_gear[3].k2 = 5'(k2);
    disc = '0;
    acq = '0;
    sw_reset = 1'b0;
    commit = 1'b0;
    steps_seen = 0;
    mode = MODE_DISABLED;
    rst_n = 1'b0;
    cycle = 0;
    model_zero();
    m_lost_count = 0;
    if (!$value$plusargs("ppm=%f", drift)) drift = 23.0;
    if (!$value$plusargs("bias=%f", slope_bias)) slope_bias = 0.0;
    if (!$value$plusargs("step=%f", step)) step = 2.7;
    if (!$value$plusargs("backoff=%d", backoff)) backoff = int'(BACKOFF_DEFAULT);
    prof = '0;
    offset_ready = 0;
    outside_next = 0;
    acq_timing_extra = 0.0;
    start_channel(f_sign * 30.0e3, f_sign * 6.0e3, -f_sign * 3.2, f_sign * drift);
    if (test_case == "held") begin
      cfg.freq_hold   = 1'b1;
      cfg.timing_hold = 1'b1;
    end
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    mode  = (test_case == "bypass") ? MODE_SYNC : MODE_ACQUIRE;
    while (cycle % slot_cycles != 0) @(negedge clk);
    symbol = 0;

    case (test_case)
      "track": scenario_track(frames);
      "gears": scenario_gears();
      "blockage": scenario_blockage();
      "held": scenario_held();
      "snr_edge": scenario_snr_edge();
      "sw_reset": scenario_sw_reset();
      "dp_reset": scenario_dp_reset();
      "collide": scenario_collide();
      "spacing": scenario_spacing(frames);
      "outside": scenario_outside();
      "detectors": scenario_detectors();
      "pullin": scenario_pullin(step);
      "bypass": scenario_bypass();
      default: fail($sformatf("unknown case %s", test_case));
    endcase

    repeat (40) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d correction updates missing", expected.size()));
    $display("%s: %0d updates, %0d acquisitions applied, %0d loss-of-lock pulses", test_case,
             updates_seen, acq_applied_seen, lol_seen);
    if (errors == 0) $display("PASS %s", test_case);
    else $error("FAIL %s with %0d errors", test_case, errors);
    $finish;
  end

endmodule
