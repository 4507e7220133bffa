// Testbench of the receiver-mode machine against a model of the mode table.
module tb_switch;
  import cup_pkg::*;

  logic clk;
  logic rst_n;
  logic enable;
  logic acq_bypass;
  logic comb_init;
  mode_e mode;
  logic anchor;
  logic ev_mode;

  mode_e model_mode;
  logic model_anchor;
  logic model_ev;
  int errors;
  int anchors;
  int events;
  int cycles;
  string test_case;

  cup_switch dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_acq_bypass(acq_bypass),
      .i_comb_init (comb_init),
      .o_mode      (mode),
      .o_anchor    (anchor),
      .o_ev_mode   (ev_mode)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // MODEL
  // Transition table of the interface specification, Receiver modes
  always @(posedge clk) begin
    mode_e next;
    if (!rst_n) begin
      model_mode   <= MODE_DISABLED;
      model_anchor <= 1'b0;
      model_ev     <= 1'b0;
    end else begin
      next = model_mode;
      if (!enable) next = MODE_DISABLED;
      else if (model_mode == MODE_DISABLED) next = acq_bypass ? MODE_SYNC : MODE_ACQUIRE;
      else if (model_mode == MODE_SYNC && comb_init) next = MODE_TRACK;
      model_anchor <= enable && model_mode == MODE_DISABLED && acq_bypass;
      model_ev     <= next != model_mode;
      model_mode   <= next;
    end
  end

  // CHECK
  always @(negedge clk) begin
    if (rst_n && cycles > 0) begin
      if (mode !== model_mode || anchor !== model_anchor || ev_mode !== model_ev) begin
        errors++;
        if (errors < 10)
          $error(
              "cycle %0d: mode %0d anchor %0b event %0b, expected %0d %0b %0b",
              cycles,
              mode,
              anchor,
              ev_mode,
              model_mode,
              model_anchor,
              model_ev
          );
      end
    end
    if (rst_n) begin
      anchors += int'(anchor === 1'b1);
      events += int'(ev_mode === 1'b1);
    end
    cycles++;
  end

  task automatic step(int n);
    repeat (n) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic expect_mode(mode_e expected, string what);
    if (mode !== expected) begin
      errors++;
      $error("%s: mode %0d, expected %0d", what, mode, expected);
    end
  endtask

  // DIRECTED SEQUENCES
  task automatic run_bypass();
    int anchors_before;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
    expect_mode(MODE_DISABLED, "after reset");

    // enable with bypass: SYNC and one anchor
    anchors_before = anchors;
    acq_bypass = 1'b1;
    enable = 1'b1;
    step(5);
    expect_mode(MODE_SYNC, "enable with bypass");
    if (anchors - anchors_before != 1) begin
      errors++;
      $error("%0d anchor pulses on enable, expected 1", anchors - anchors_before);
    end

    // preamble initializes the comb
    comb_init = 1'b1;
    step(1);
    comb_init = 1'b0;
    step(2);
    expect_mode(MODE_TRACK, "comb init");

    // bypass cleared in TRACK changes nothing
    acq_bypass = 1'b0;
    step(4);
    expect_mode(MODE_TRACK, "bypass cleared in TRACK");

    // disable from TRACK
    enable = 1'b0;
    step(2);
    expect_mode(MODE_DISABLED, "disable from TRACK");

    // without bypass the mode waits in ACQUIRE, comb init ignored
    enable = 1'b1;
    step(2);
    comb_init = 1'b1;
    step(3);
    comb_init = 1'b0;
    expect_mode(MODE_ACQUIRE, "enable without bypass");
    acq_bypass = 1'b1;
    step(3);
    expect_mode(MODE_ACQUIRE, "bypass set in ACQUIRE");

    // datapath reset mid-frame from ACQUIRE, then from TRACK
    rst_n = 1'b0;
    step(2);
    expect_mode(MODE_DISABLED, "reset from ACQUIRE");
    rst_n = 1'b1;
    // enable still high: the first cycle after reset starts SYNC
    step(1);
    expect_mode(MODE_SYNC, "first cycle after reset");
    comb_init = 1'b1;
    step(1);
    comb_init = 1'b0;
    step(1);
    expect_mode(MODE_TRACK, "track after reset");
    rst_n = 1'b0;
    step(1);
    expect_mode(MODE_DISABLED, "reset from TRACK");
    rst_n  = 1'b1;
    enable = 1'b0;
    step(3);
    expect_mode(MODE_DISABLED, "disabled after reset");
  endtask

  // RANDOM SEQUENCE
  task automatic run_random(int seed);
    int unsigned draw;
    void'($urandom(seed));
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    for (int i = 0; i < 20000; i++) begin
      draw = $urandom_range(0, 999);
      if (draw < 8) enable = !enable;
      if (draw >= 8 && draw < 12) acq_bypass = !acq_bypass;
      comb_init = (draw >= 20 && draw < 40);
      rst_n = !(draw >= 990);
      step(1);
    end
    rst_n = 1'b1;
    step(2);
  endtask

  initial begin
    errors = 0;
    anchors = 0;
    events = 0;
    cycles = 0;
    rst_n = 1'b0;
    enable = 1'b0;
    acq_bypass = 1'b0;
    comb_init = 1'b0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "bypass";
    case (test_case)
      "bypass": run_bypass();
      "random": run_random(7);
      default: begin
        errors++;
        $error("unknown case %s", test_case);
      end
    endcase
    if (events == 0) begin
      errors++;
      $error("no mode event seen");
    end
    if (errors == 0)
      $display("PASS tb_switch %s: %0d anchors, %0d events", test_case, anchors, events);
    else $error("FAIL tb_switch %s: %0d errors", test_case, errors);
    $finish;
  end

endmodule
