// Top-level time-base testbench: PPS jitter, dropouts and glitches on a shortened second.
`timescale 1ps / 1ps
module tb_top_pps;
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
  localparam int SETTLE_EDGES = 100;  // edges after the frequency step before the bound holds
  localparam real BOUND = 5.0;  // samples, plus one per missing edge in holdover
  localparam real RATE_BOUND = 2.0e-6;

  // CLOCK AND PORTS
  logic clk = 0;
  always #(PERIOD_PS / 2) clk = ~clk;

  tb_host_if bus (.clk(clk));

  logic pps;
  logic rx_tvalid;
  logic [31:0] rx_tdata;
  logic llr_tvalid;
  logic [47:0] llr_tdata;
  logic llr_tlast;
  logic [31:0] llr_tuser;
  logic irq;
  logic obs_valid;
  logic [31:0] obs_data;
  logic [11:0] obs_bin;
  logic [23:0] obs_tag;

  cup_rx_top #(
      .RX_CHAINS (1),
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
      .o_obs_chain  ()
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

  // TICK
  // bus.cycle is the cycle that ends at the current clock edge, 0 for the
  // first cycle after the reset release.
  bit started;
  realtime release_time;
  bit input_on;
  longint driven;

  always @(posedge clk) begin
    if (bus.rst_n === 1'b1) begin
      if (rx_tvalid) driven++;
      bus.cycle <= bus.cycle + 1;
    end
    rx_tvalid <= bus.rst_n === 1'b1 && input_on;
    rx_tdata  <= bus.rst_n === 1'b1 && input_on ? 32'(sample_rng.next()) : 32'h0;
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
    regs_fd = $fopen({dir, "/regs.txt"}, "w");
    eph_fd = $fopen({dir, "/eph.txt"}, "w");
    status_fd = $fopen({dir, "/status.txt"}, "w");
    pps_fd = $fopen({dir, "/pps.txt"}, "w");
    host = new(bus, '{regs_fd, 0}, '{eph_fd, 0});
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

  function automatic real ideal_t(longint cycle, int k_load);
    return real'(epoch) + real'(cycle) / (1.0 + ppm * 1.0e-6) - true_edge(k_load);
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
  endtask

  // SEQUENCE
  // Expected loop state, kept by the testbench from the edge plan
  int k_load;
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
  bit [31:0] frozen_rate;

  task automatic check_edge(int k, snapshot_t s);
    real t_read = real'(s.t) / T_ONE;
    real t_error = t_read - ideal_t(s.done + read_delay, k_load);
    real bound = BOUND + missing_run;
    real last_error = signed_t(64'(signed'(s.last_error)));
    real expect_last = 0.0;
    bit  settled = k_load >= 0 && k >= k_load + SETTLE_EDGES;
    bit  loaded = s.evt_status[1];

    // epoch load event at the frequency edge
    if (loaded && k_load >= 0) fail($sformatf("edge %0d: EPOCH_LOADED again", k));
    if (loaded) begin
      k_load = k;
      if (k != 1) fail($sformatf("epoch loaded at edge %0d, expected at edge 1", k));
      t_error = t_read - ideal_t(s.done + read_delay, k_load);
    end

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

    // edge error from the edge's own stamp, for the edges that update the loop
    if (!dropped[k] && k_load >= 0 && k > k_load) begin
      real t_stamp = t_read - real'(s.done + read_delay - stamp_cycle(k));
      expect_last = t_stamp - (real'(epoch) + real'(k - k_load) * PPS_PERIOD);
      if (abs_real(last_error - expect_last) > 0.05)
        fail($sformatf(
             "edge %0d: TB_LAST_ERROR %.4f, T at the stamp cycle %0d minus target %.4f",
             k,
             last_error,
             stamp_cycle(
                 k
             ),
             expect_last
             ));
    end

    if (k_load >= 0 && k > k_load + 20 && abs_real(t_error) > worst_error)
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

    $fdisplay(pps_fd, "%0d %0d %0d %.4f %.4f %.4f %03b %0d %0d %0d %0d", k,
              dropped[k] ? -1 : stamp_cycle(k), s.done, t_read, t_error, last_error,
              s.tb_status[2:0], s.pps_count, s.outliers, s.missing, signed'(s.rate));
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
    $fdisplay(pps_fd, "# glitch after edge %0d: outliers %0d", k, s.outliers);
  endtask

  initial begin
    bit [31:0] value;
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
    driven = 0;
    k_load = -1;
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
    build();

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

    for (int k = 0; k < edges; k++) begin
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
    host.read(IN_DROP_COUNT, value);
    if (value != driven)
      fail($sformatf("IN_DROP_COUNT %0d, samples driven to the disabled chain %0d", value, driven));
    $fdisplay(status_fd, "TB_STATUS %0d", s.tb_status);
    $fdisplay(status_fd, "TB_PPS_COUNT %0d", s.pps_count);
    $fdisplay(status_fd, "TB_OUTLIER_COUNT %0d", s.outliers);
    $fdisplay(status_fd, "TB_MISSING_COUNT %0d", s.missing);
    $fdisplay(status_fd, "TB_LAST_ERROR %0d", signed'(s.last_error));
    $fdisplay(status_fd, "TB_RATE_OFFSET %0d", signed'(s.rate));
    $fdisplay(status_fd, "IN_DROP_COUNT %0d", value);
    $fdisplay(status_fd, "TB_WORST_T_ERROR %.4f", worst_error);
    $fdisplay(status_fd, "TB_WORST_SETTLED_T_ERROR %.4f", worst_settled);
    $fdisplay(status_fd, "TB_CYCLES %0d", bus.cycle);
    if (k_load < 0) fail("the epoch was never loaded");
    failures += host.errors;
    $display("edges %0d, load at edge %0d, worst T error %.3f after 20 edges, %.3f after %0d",
             edges, k_load, worst_error, worst_settled, SETTLE_EDGES);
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
