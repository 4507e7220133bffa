// Testbench of the ephemeris predictor: drives slots and host commands and logs the outputs.
`timescale 1ns / 1ps
module tb_ephem;
  import cup_pkg::*;

  localparam int unsigned SEGMENTS = 3;
  localparam tstamp_t RATE_STEP = 64'h1_0003;  // T per slot, about +46 ppm
  localparam tstamp_t SAMPLE = 64'h1_0000;
  localparam int EPOCH_LEAD = 400;  // cycles from a load command to its edge
  localparam int ARM_EPOCH_LEAD = 1024;  // the same after a bank change
  localparam int FOLLOW_LAG = 3;  // cycles from a load's first slot to its follow-on epoch

  logic     clk;
  logic     rst_n;
  slot_t    slot;
  tstamp_t  last_t;  // T of the slot presented last
  tstamp_t  load_epoch;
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
      .i_load_epoch   (load_epoch),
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
  always #1.25 clk = ~clk;

  eph_seg_t        segments        [SEGMENTS];
  int              log_file;
  bit              dump_all;
  int unsigned     count_rejected;
  int unsigned     count_activated;
  int unsigned     count_expired;
  int unsigned     errors;
  longint unsigned out_count;

  // OUTPUT LOG
  always @(posedge clk) begin
    if (rst_n) begin
      count_rejected += ev_rejected;
      count_activated += ev_activated;
      count_expired += ev_expired;
      if (eslot.slot.valid) begin
        out_count++;
        if (dump_all || (out_count % 16 == 0))
          $fdisplay(log_file, "S %h %h %h %0d", eslot.slot.t, eslot.fcw, eslot.delay, stale);
      end
    end
  end

  task automatic step(int n);
    repeat (n) begin
      @(posedge clk);
      #0.2;
      last_t     = slot.t;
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

  // Loads and jumps are logged with the T of the slot before them, from
  // which the model tells whether the step is a break
  task automatic jump(tstamp_t to);
    slot.t = to;
    $fdisplay(log_file, "J %h %h", to, last_t);
  endtask

  // The time base gives the load edge the epoch, so its first slot reads the
  // epoch plus eight increments. A load with less lead is either followed
  // from its first slot or marked until it is.
  task automatic epoch_load(tstamp_t epoch, int lead);
    load_epoch = epoch;
    step(lead);
    slot.t = epoch + 8 * RATE_STEP;
    $fdisplay(log_file, "%s %h %h", (lead >= EPOCH_LEAD) ? "E" : "L", slot.t, last_t);
  endtask

  // A load whose first slot lies offset from the T that slot would have had
  // without it, in 2^-16 samples
  task automatic epoch_step(longint offset, int lead);
    epoch_load(slot.t + 64'(lead) * RATE_STEP - 8 * RATE_STEP + tstamp_t'(offset), lead);
  endtask

  // The time base arms its follow-on load for the epoch plus one period a few
  // cycles after the load edge, which can be before the load's first slot
  // reaches the predictor (arm < 0, in cycles from that slot), and takes it
  // at the next edge
  task automatic follow_on_load(tstamp_t epoch, int lead, int arm, int period);
    load_epoch = epoch;
    if (arm < 0) begin
      step(lead + arm);
      load_epoch = epoch + 64'(period) * SAMPLE;
      step(-arm);
    end else begin
      step(lead);
    end
    slot.t = epoch + 8 * RATE_STEP;
    $fdisplay(log_file, "%s %h %h", (lead >= EPOCH_LEAD) ? "E" : "L", slot.t, last_t);
    if (arm >= 0) begin
      step(arm);
      load_epoch = epoch + 64'(period) * SAMPLE;
    end
    step(period - ((arm > 0) ? arm : 0));
    slot.t = epoch + 64'(period) * SAMPLE + 8 * RATE_STEP;
    $fdisplay(log_file, "E %h %h", slot.t, last_t);
  endtask

  task automatic host_arm(int index, tstamp_t start);
    seg = segments[index];
    seg.start = start;
    arm = 1'b1;
    $fdisplay(log_file, "A %0d %h %h", index, slot.t, start);
    step(1);
  endtask

  task automatic host_cancel();
    cancel = 1'b1;
    $fdisplay(log_file, "C %h", slot.t);
    step(1);
  endtask

  task automatic switch_load(int index, tstamp_t start);
    sw_seg = segments[index];
    sw_seg.start = start;
    sw_apply = 1'b1;
    sw_load = 1'b1;
    $fdisplay(log_file, "W %0d %h %h", index, slot.t, start);
    step(1);
  endtask

  task automatic expect_count(string what, int unsigned seen, int unsigned wanted);
    if (seen != wanted) begin
      errors++;
      $error("%s: %0d events, expected %0d", what, seen, wanted);
    end
  endtask

  // EPOCH LOADS
  task automatic run_epoch_loads();
    tstamp_t start;
    tstamp_t pending_start;
    dump_all = 1'b1;
    start = slot.t + 64'd70_000 * SAMPLE + 64'h2345;
    host_arm(0, start);
    step(69_990);
    step(600);
    expect_count("activation", count_activated, 1);

    // forward on the active segment, command at several phases of the block
    for (int k = 0; k < 4; k++) begin
      epoch_load(start + 64'(k + 1) * 64'd150_000_000 * SAMPLE + 64'(k * 4321),
                 EPOCH_LEAD + 97 * k);
      step(1500);
    end

    // commands late for their edges, marked until followed
    epoch_load(start + 64'd900_000_000 * SAMPLE + 64'h777, 20);
    step(1500);
    epoch_load(start + 64'd910_000_000 * SAMPLE + 64'h2468, 5);
    step(1500);
    epoch_load(start + 64'd920_000_000 * SAMPLE + 64'h1357, 2);
    step(1500);

    // follow-on loads of the time base after a late command and after one
    // in time whose follow-on is armed two cycles ahead of its first slot
    follow_on_load(start + 64'd930_000_000 * SAMPLE + 64'h0bcd, 5, FOLLOW_LAG, 40_000);
    step(1500);
    follow_on_load(start + 64'd940_000_000 * SAMPLE + 64'h5a5a, EPOCH_LEAD, -2, 40_000);
    step(1500);

    // onto a pending segment whose start lies between the two time lines
    pending_start = slot.t + 64'd200_000 * SAMPLE + 64'h4000;
    host_arm(1, pending_start);
    step(200);
    epoch_load(pending_start + 64'd3_000_000 * SAMPLE + 64'h1111, ARM_EPOCH_LEAD);
    step(1500);
    expect_count("activation at the load", count_activated, 2);

    // backwards on the active segment
    epoch_load(pending_start + 64'd1_000_000 * SAMPLE + 64'h0abc, EPOCH_LEAD + 150);
    step(1500);
    expect_count("rejections", count_rejected, 0);
    $fdisplay(log_file, "X 2 0");
    step(10);
  endtask

  // SMALL STEPS OF T
  // Loads commanded a few cycles before their edges with steps that the
  // resampler's window continues across and with steps that break it, at
  // several phases of the evaluation block, then four in time
  task automatic run_step_loads();
    tstamp_t start;
    longint  offsets[8];
    int      leads  [8];
    dump_all = 1'b1;
    start = slot.t + 64'd70_000 * SAMPLE + 64'h2345;
    host_arm(0, start);
    step(70_100);
    expect_count("activation", count_activated, 1);

    offsets = '{19_661, 29_491, -19_661, -29_491, 36_045, -36_045, 52_429, 64'd5_000_000 << 16};
    leads   = '{5, 24, 11, 17, 8, 20, 14, 5};
    for (int k = 0; k < 8; k++) begin
      epoch_step(offsets[k], leads[k]);
      step(1500 + 37 * k);
    end

    epoch_step(29_491, ARM_EPOCH_LEAD);
    step(1500);
    epoch_step(-29_491, ARM_EPOCH_LEAD);
    step(1500);

    // in time and back by about a sample, so that the slot before the load
    // also lies within a quarter sample of the epoch result's point
    epoch_step(-52_429, ARM_EPOCH_LEAD);
    step(1500);
    epoch_step(-65_536, ARM_EPOCH_LEAD + 61);
    step(1500);
    expect_count("rejections", count_rejected, 0);
    $fdisplay(log_file, "X 1 0");
    step(10);
  endtask

  initial begin
    string dir;
    int    file;
    tstamp_t start;
    logic [63:0] words[8];
    errors = 0;
    out_count = 0;
    count_rejected = 0;
    count_activated = 0;
    count_expired = 0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "missing +dir");
    file = $fopen({dir, "/segments.txt"}, "r");
    for (int s = 0; s < SEGMENTS; s++) begin
      void'($fscanf(
          file,
          "%h %h %h %h %h %h %h %h",
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          words[5],
          words[6],
          words[7]
      ));
      segments[s] = '0;
      for (int i = 0; i < 4; i++) begin
        segments[s].doppler[i] = words[i];
        segments[s].delay[i]   = words[4+i];
      end
    end
    $fclose(file);
    log_file = $fopen({dir, "/out.txt"}, "w");

    rst_n = 1'b0;
    last_t = '0;
    slot = '0;
    slot.t = 64'h0000_0100_0000_0000;
    load_epoch = '0;
    seg = '0;
    sw_seg = '0;
    arm = 1'b0;
    cancel = 1'b0;
    sw_apply = 1'b0;
    sw_load = 1'b0;
    dump_all = 1'b1;
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1'b1;

    if ($test$plusargs("epoch") || $test$plusargs("step")) begin
      if ($test$plusargs("step")) begin
        run_step_loads();
      end else begin
        run_epoch_loads();
      end
      $fclose(log_file);
      if (errors != 0) $fatal(1, "tb_ephem FAILED");
      $display("tb_ephem done, outputs checked by the model");
      $finish;
    end

    // an arm in the first cycle after reset, too late, then one in time
    host_arm(0, slot.t + 64'd50_000 * SAMPLE);
    step(20);
    start = slot.t + 64'd70_000 * SAMPLE + 64'h1234;
    host_arm(0, start);
    step(20);
    if (!pending_armed) begin
      errors++;
      $error("pending not armed");
    end
    dump_all = 1'b0;
    step(69_000);
    dump_all = 1'b1;
    step(4000);
    dump_all = 1'b0;
    expect_count("activation", count_activated, 1);

    // spots across the segment, up to the end of its validity
    foreach (words[i]) words[i] = '0;
    for (int k = 0; k < 5; k++) begin
      case (k)
        0: jump(start + 64'd100_000_000 * SAMPLE);
        1: jump(start + 64'd1_000_000_000 * SAMPLE);
        2: jump(start + 64'd2_147_483_648 * SAMPLE);
        3: jump(start + 64'd3_000_000_000 * SAMPLE);
        default: jump(start + 64'd4_294_960_000 * SAMPLE);
      endcase
      step(600);
      dump_all = 1'b1;
      step(k == 4 ? 12_000 : 1500);
      dump_all = 1'b0;
    end
    expect_count("expiry", count_expired, 1);

    // cancel, then a new segment that activates exactly
    host_arm(1, slot.t + 64'd90_000 * SAMPLE);
    step(100);
    host_cancel();
    step(5);
    if (pending_armed) begin
      errors++;
      $error("cancel did not disarm");
    end
    start = slot.t + 64'd66_000 * SAMPLE + 64'h8000;
    host_arm(1, start);
    step(65_900);
    dump_all = 1'b1;
    step(3000);
    dump_all = 1'b0;
    expect_count("second activation", count_activated, 2);

    // a switch load discards a pending segment and applies on its own slot
    host_arm(0, slot.t + 64'd70_000 * SAMPLE);
    step(1000);
    dump_all = 1'b1;
    step(100);
    switch_load(2, slot.t);
    step(3000);
    dump_all = 1'b0;
    step(70_000);
    expect_count("no activation after switch", count_activated, 2);
    expect_count("rejections", count_rejected, 1);
    step(10);
    $fclose(log_file);
    if (errors != 0) $fatal(1, "tb_ephem FAILED");
    $display("tb_ephem done, outputs checked by the model");
    $finish;
  end

endmodule
