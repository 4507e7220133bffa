// Testbench of the register file against a register model taken from the interface specification.
module tb_regs #(
    parameter int unsigned RX_CHAINS = 1
);
  import cup_pkg::*;

  localparam int ACC_RW = 1;
  localparam int ACC_RO = 2;
  localparam int ACC_WO = 3;
  localparam int ACC_W1C = 4;
  localparam int WINDOWS = 16;
  localparam logic [15:0] STRIDE = 16'h1000;

  // Chain whose window and ports the scalar stimulus and probes below stand for
  int test_chain;

  // REGISTER MODEL
  typedef struct {
    logic [15:0] offset;
    string       name;
    int access;
    logic [31:0] reset;
    logic [31:0] mask;
    bit          impl;
    bit          common;
  } reg_entry_t;

  reg_entry_t model[$];
  int by_name[string];
  int by_offset[int];

  task automatic add_reg(logic [15:0] offset, string name, int access, logic [31:0] reset,
                         logic [31:0] mask, bit impl, bit common);
    reg_entry_t entry;
    entry.offset = offset;
    entry.name = name;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    entry.impl = impl;
    entry.common = common;
    by_name[name] = model.size();
    by_offset[int'(offset)] = model.size();
    model.push_back(entry);
  endtask

  `include "regmodel.svh"

  // A common register lies in the first page, a chain register in the window of the chain under test
  function automatic logic [15:0] addr_of(string name);
    if (!by_name.exists(name)) $fatal(1, "register %s not in the specification", name);
    return model[by_name[name]].offset
        + (model[by_name[name]].common ? 16'h0 : STRIDE * 16'(test_chain));
  endfunction

  function automatic logic [15:0] addr_in(string name, int window);
    if (!by_name.exists(name)) $fatal(1, "register %s not in the specification", name);
    return model[by_name[name]].offset + STRIDE * 16'(window);
  endfunction

  // Whether an address is mapped in a build of RX_CHAINS chains
  function automatic bit mapped_at(int addr);
    int window;
    int offset;
    window = addr / int'(STRIDE);
    offset = addr % int'(STRIDE);
    offset = offset - offset % 4;
    if (window >= int'(RX_CHAINS) || !by_offset.exists(offset)) return 0;
    return window == 0 || !model[by_offset[offset]].common;
  endfunction

  // Reset value of a register in a window; STATUS shows SERVING in the serving chain's window
  function automatic logic [31:0] reset_of(int index, int window);
    logic [31:0] value;
    value = model[index].impl ? model[index].reset : 32'h0;
    if (model[index].name == "STATUS" && window == 0) value[12] = 1'b1;
    return value;
  endfunction

  // DUT
  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  tstamp_t t;
  tb_status_t tb_status;
  tstamp_t tb_epoch;
  logic tb_epoch_load;
  logic [15:0] tb_kp;
  logic [15:0] tb_ki;
  logic [15:0] tb_pps_window;
  logic [3:0] tb_good_edges;
  sw_cfg_t sw_cfg;
  sw_cmd_t sw_cmd;
  sw_status_t sw_status;
  eph_seg_t sw_eph_seg;
  sel_status_t sel_status;
  obs_t obs;

  // Ports of the chain under test
  logic enable;
  logic dp_reset;
  logic acq_bypass;
  logic accept;
  count_t in_gap_count;
  count_t in_drop_count;
  count_t in_fullscale_count;
  eph_seg_t eph_seg;
  logic eph_arm;
  logic eph_cancel;
  logic eph_active_valid;
  logic eph_pending_armed;
  logic phase_load;
  logic [47:0] phase_value;
  count_t derot_sat_count;
  tstamp_t tx_epoch;
  logic commit;
  logic commit_gen;
  tstamp_t preamble_t;
  tstamp_t commit_t;
  count_t rs_skip_count;
  count_t rs_omit_count;
  count_t rs_anchor_count;
  count_t rs_window_error_count;
  frame_cfg_tab_t frame_cfg;
  count_t fft_sat_count;
  count_t fft_discard_count;
  logic coef_we;
  logic [9:0] coef_addr;
  logic [15:0] coef_wdata;
  disc_t disc;
  logic comb_valid;
  count_t ch_overrun_count;
  count_t llr_drop_count;
  count_t llr_symbol_count;
  count_t sel_cut_count;
  count_t sel_refused_count;
  count_t sel_passed_count;
  mode_e mode;
  acq_cfg_t acq_cfg;
  acq_status_t acq_status;
  loop_cfg_t loop_cfg;
  loop_status_t loop_status;
  logic [15:0] holdover_timeout;
  sw_apply_t sw_apply;
  ev_vec_t events;
  fcw_t fcw_ephem;
  prof_result_t prof;
  logic [15:0] prof_threshold;

  // Events of the other chains, zero unless a case drives them
  ev_vec_t other_events[RX_CHAINS];

  // Port buses of every chain
  logic [RX_CHAINS-1:0] enable_bus;
  logic [RX_CHAINS-1:0] dp_reset_bus;
  logic [RX_CHAINS-1:0] acq_bypass_bus;
  logic [RX_CHAINS-1:0] accept_bus;
  count_t [RX_CHAINS-1:0] in_gap_count_bus;
  count_t [RX_CHAINS-1:0] in_drop_count_bus;
  count_t [RX_CHAINS-1:0] in_fullscale_count_bus;
  eph_seg_t [RX_CHAINS-1:0] eph_seg_bus;
  logic [RX_CHAINS-1:0] eph_arm_bus;
  logic [RX_CHAINS-1:0] eph_cancel_bus;
  logic [RX_CHAINS-1:0] eph_active_valid_bus;
  logic [RX_CHAINS-1:0] eph_pending_armed_bus;
  logic [RX_CHAINS-1:0] phase_load_bus;
  logic [RX_CHAINS-1:0][47:0] phase_value_bus;
  count_t [RX_CHAINS-1:0] derot_sat_count_bus;
  tstamp_t [RX_CHAINS-1:0] tx_epoch_bus;
  logic [RX_CHAINS-1:0] commit_bus;
  logic [RX_CHAINS-1:0] commit_gen_bus;
  tstamp_t [RX_CHAINS-1:0] preamble_t_bus;
  tstamp_t [RX_CHAINS-1:0] commit_t_bus;
  count_t [RX_CHAINS-1:0] rs_skip_count_bus;
  count_t [RX_CHAINS-1:0] rs_omit_count_bus;
  count_t [RX_CHAINS-1:0] rs_anchor_count_bus;
  count_t [RX_CHAINS-1:0] rs_window_error_count_bus;
  frame_cfg_tab_t [RX_CHAINS-1:0] frame_cfg_bus;
  count_t [RX_CHAINS-1:0] fft_sat_count_bus;
  count_t [RX_CHAINS-1:0] fft_discard_count_bus;
  logic [RX_CHAINS-1:0] coef_we_bus;
  logic [RX_CHAINS-1:0][9:0] coef_addr_bus;
  logic [RX_CHAINS-1:0][15:0] coef_wdata_bus;
  disc_t [RX_CHAINS-1:0] disc_bus;
  logic [RX_CHAINS-1:0] comb_valid_bus;
  count_t [RX_CHAINS-1:0] ch_overrun_count_bus;
  count_t [RX_CHAINS-1:0] llr_drop_count_bus;
  count_t [RX_CHAINS-1:0] llr_symbol_count_bus;
  count_t [RX_CHAINS-1:0] sel_cut_count_bus;
  count_t [RX_CHAINS-1:0] sel_refused_count_bus;
  count_t [RX_CHAINS-1:0] sel_passed_count_bus;
  mode_e [RX_CHAINS-1:0] mode_bus;
  acq_cfg_t [RX_CHAINS-1:0] acq_cfg_bus;
  acq_status_t [RX_CHAINS-1:0] acq_status_bus;
  prof_result_t [RX_CHAINS-1:0] prof_bus;
  logic [RX_CHAINS-1:0][15:0] prof_threshold_bus;
  loop_cfg_t [RX_CHAINS-1:0] loop_cfg_bus;
  loop_status_t [RX_CHAINS-1:0] loop_status_bus;
  logic [RX_CHAINS-1:0][15:0] holdover_timeout_bus;
  sw_apply_t [RX_CHAINS-1:0] sw_apply_bus;
  ev_vec_t [RX_CHAINS-1:0] events_bus;
  fcw_t [RX_CHAINS-1:0] fcw_ephem_bus;

  // Background of a chain not under test: every counter and status input is
  // distinct and not zero, so a read of the wrong window shows
  function automatic count_t background(int chain, int input_index);
    return 32'hB000_0000 | (32'(chain) << 16) | 32'(input_index);
  endfunction

  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (c == test_chain) begin
        in_gap_count_bus[c]          = in_gap_count;
        in_drop_count_bus[c]         = in_drop_count;
        in_fullscale_count_bus[c]    = in_fullscale_count;
        eph_active_valid_bus[c]      = eph_active_valid;
        eph_pending_armed_bus[c]     = eph_pending_armed;
        derot_sat_count_bus[c]       = derot_sat_count;
        commit_bus[c]                = commit;
        commit_gen_bus[c]            = commit_gen;
        preamble_t_bus[c]            = preamble_t;
        commit_t_bus[c]              = commit_t;
        rs_skip_count_bus[c]         = rs_skip_count;
        rs_omit_count_bus[c]         = rs_omit_count;
        rs_anchor_count_bus[c]       = rs_anchor_count;
        rs_window_error_count_bus[c] = rs_window_error_count;
        fft_sat_count_bus[c]         = fft_sat_count;
        fft_discard_count_bus[c]     = fft_discard_count;
        disc_bus[c]                  = disc;
        comb_valid_bus[c]            = comb_valid;
        ch_overrun_count_bus[c]      = ch_overrun_count;
        llr_drop_count_bus[c]        = llr_drop_count;
        llr_symbol_count_bus[c]      = llr_symbol_count;
        sel_cut_count_bus[c]         = sel_cut_count;
        sel_refused_count_bus[c]     = sel_refused_count;
        sel_passed_count_bus[c]      = sel_passed_count;
        mode_bus[c]                  = mode;
        acq_status_bus[c]            = acq_status;
        prof_bus[c]                  = prof;
        loop_status_bus[c]           = loop_status;
        sw_apply_bus[c]              = sw_apply;
        events_bus[c]                = events;
        fcw_ephem_bus[c]             = fcw_ephem;
      end else begin
        in_gap_count_bus[c]                = background(c, 1);
        in_drop_count_bus[c]               = background(c, 2);
        in_fullscale_count_bus[c]          = background(c, 3);
        eph_active_valid_bus[c]            = 1'b1;
        eph_pending_armed_bus[c]           = 1'b1;
        derot_sat_count_bus[c]             = background(c, 4);
        commit_bus[c]                      = 1'b0;
        commit_gen_bus[c]                  = 1'b0;
        preamble_t_bus[c]                  = {background(c, 5), background(c, 6)};
        commit_t_bus[c]                    = {background(c, 7), background(c, 8)};
        rs_skip_count_bus[c]               = background(c, 9);
        rs_omit_count_bus[c]               = background(c, 10);
        rs_anchor_count_bus[c]             = background(c, 11);
        rs_window_error_count_bus[c]       = background(c, 12);
        fft_sat_count_bus[c]               = background(c, 13);
        fft_discard_count_bus[c]           = background(c, 14);
        disc_bus[c]                        = '0;
        comb_valid_bus[c]                  = 1'b1;
        ch_overrun_count_bus[c]            = background(c, 15);
        llr_drop_count_bus[c]              = background(c, 16);
        llr_symbol_count_bus[c]            = background(c, 17);
        sel_cut_count_bus[c]               = background(c, 18);
        sel_refused_count_bus[c]           = background(c, 19);
        sel_passed_count_bus[c]            = background(c, 20);
        mode_bus[c]                        = MODE_HOLDOVER;
        acq_status_bus[c]                  = '0;
        acq_status_bus[c].fail_count       = background(c, 21);
        prof_bus[c]                        = '0;
        loop_status_bus[c]                 = '0;
        loop_status_bus[c].lock_lost_count = background(c, 22);
        loop_status_bus[c].freq_corr       = {background(c, 23), 16'h0};
        sw_apply_bus[c]                    = '0;
        events_bus[c]                      = other_events[c];
        fcw_ephem_bus[c]                   = '0;
      end
    end
  end

  always_comb begin
    enable           = enable_bus[test_chain];
    dp_reset         = dp_reset_bus[test_chain];
    acq_bypass       = acq_bypass_bus[test_chain];
    accept           = accept_bus[test_chain];
    eph_seg          = eph_seg_bus[test_chain];
    eph_arm          = eph_arm_bus[test_chain];
    eph_cancel       = eph_cancel_bus[test_chain];
    phase_load       = phase_load_bus[test_chain];
    phase_value      = phase_value_bus[test_chain];
    tx_epoch         = tx_epoch_bus[test_chain];
    frame_cfg        = frame_cfg_bus[test_chain];
    coef_we          = coef_we_bus[test_chain];
    coef_addr        = coef_addr_bus[test_chain];
    coef_wdata       = coef_wdata_bus[test_chain];
    acq_cfg          = acq_cfg_bus[test_chain];
    prof_threshold   = prof_threshold_bus[test_chain];
    loop_cfg         = loop_cfg_bus[test_chain];
    holdover_timeout = holdover_timeout_bus[test_chain];
  end

  cup_regs #(
      .RX_CHAINS(RX_CHAINS)
  ) dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_apb_psel             (psel),
      .i_apb_penable          (penable),
      .i_apb_pwrite           (pwrite),
      .i_apb_paddr            (paddr),
      .i_apb_pwdata           (pwdata),
      .i_apb_pstrb            (pstrb),
      .i_apb_pprot            (pprot),
      .o_apb_pready           (pready),
      .o_apb_prdata           (prdata),
      .o_apb_pslverr          (pslverr),
      .o_irq                  (irq),
      .o_enable               (enable_bus),
      .o_dp_reset             (dp_reset_bus),
      .o_acq_bypass           (acq_bypass_bus),
      .o_accept               (accept_bus),
      .i_t                    (t),
      .i_tb_status            (tb_status),
      .o_tb_epoch             (tb_epoch),
      .o_tb_epoch_load        (tb_epoch_load),
      .o_tb_kp                (tb_kp),
      .o_tb_ki                (tb_ki),
      .o_tb_pps_window        (tb_pps_window),
      .o_tb_good_edges        (tb_good_edges),
      .i_in_gap_count         (in_gap_count_bus),
      .i_in_drop_count        (in_drop_count_bus),
      .i_in_fullscale_count   (in_fullscale_count_bus),
      .o_eph_seg              (eph_seg_bus),
      .o_eph_arm              (eph_arm_bus),
      .o_eph_cancel           (eph_cancel_bus),
      .i_eph_active_valid     (eph_active_valid_bus),
      .i_eph_pending_armed    (eph_pending_armed_bus),
      .o_phase_load           (phase_load_bus),
      .o_phase_value          (phase_value_bus),
      .i_derot_sat_count      (derot_sat_count_bus),
      .o_tx_epoch             (tx_epoch_bus),
      .i_commit               (commit_bus),
      .i_commit_gen           (commit_gen_bus),
      .i_preamble_t           (preamble_t_bus),
      .i_commit_t             (commit_t_bus),
      .i_rs_skip_count        (rs_skip_count_bus),
      .i_rs_omit_count        (rs_omit_count_bus),
      .i_rs_anchor_count      (rs_anchor_count_bus),
      .i_rs_window_error_count(rs_window_error_count_bus),
      .o_frame_cfg            (frame_cfg_bus),
      .i_fft_sat_count        (fft_sat_count_bus),
      .i_fft_discard_count    (fft_discard_count_bus),
      .o_coef_we              (coef_we_bus),
      .o_coef_addr            (coef_addr_bus),
      .o_coef_wdata           (coef_wdata_bus),
      .i_disc                 (disc_bus),
      .i_comb_valid           (comb_valid_bus),
      .i_ch_overrun_count     (ch_overrun_count_bus),
      .i_llr_drop_count       (llr_drop_count_bus),
      .i_llr_symbol_count     (llr_symbol_count_bus),
      .i_sel_status           (sel_status),
      .i_sel_cut_count        (sel_cut_count_bus),
      .i_sel_refused_count    (sel_refused_count_bus),
      .i_sel_passed_count     (sel_passed_count_bus),
      .i_mode                 (mode_bus),
      .o_acq_cfg              (acq_cfg_bus),
      .i_acq_status           (acq_status_bus),
      .i_prof                 (prof_bus),
      .o_prof_threshold       (prof_threshold_bus),
      .o_loop_cfg             (loop_cfg_bus),
      .i_loop_status          (loop_status_bus),
      .o_holdover_timeout     (holdover_timeout_bus),
      .o_sw_cfg               (sw_cfg),
      .o_sw_cmd               (sw_cmd),
      .i_sw_status            (sw_status),
      .o_sw_eph_seg           (sw_eph_seg),
      .i_sw_apply             (sw_apply_bus),
      .i_events               (events_bus),
      .i_obs                  (obs),
      .i_fcw_ephem            (fcw_ephem_bus)
  );

  // Internal probes of each window
  logic [RX_CHAINS-1:0][15:0] err_probe;
  logic [RX_CHAINS-1:0][15:0] err_count_set_probe;
  logic [RX_CHAINS-1:0] met_ready_probe;

  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_probe
    assign err_probe[c] = dut.g_window[c].u_window.u_core.err_r;
    assign err_count_set_probe[c] = dut.g_window[c].u_window.u_core.i_err_count_set;
    assign met_ready_probe[c] = dut.g_window[c].u_window.u_met.o_ready;
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  int errors;
  int checks;
  int cycle;
  string test_case;

  always @(posedge clk) cycle++;

  // Time base runs every cycle
  logic run_t;
  always @(posedge clk) if (run_t) t <= t + 64'h1_0000;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endtask

  // MONITORS
  always @(negedge clk) begin
    if (!rst_n) check(!pready, "PREADY high during reset");
  end

  int coef_writes;
  always @(negedge clk) if (coef_we === 1'b1) coef_writes++;

  // APB DRIVER
  // Inputs change at the falling edge; the DUT samples at the rising edge.
  // A task with delays is compiled by Verilator into every place that calls it, so
  // the access tasks only hand a request to this one process. A whole transfer
  // at each call site made the coverage build of the testbench about twice as
  // long.
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          expect_err;
    bit          compare;
    logic [31:0] expected;
    string       name;
  } request_t;

  bit commit_in_access;
  bit commit_in_access_gen;
  bit apply_in_access;
  sw_apply_t apply_in_access_value;
  int last_access_cycle;
  request_t request;
  bit request_pending;
  logic [31:0] response;

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  initial begin : apb_driver
    int waits;
    forever begin
      wait (request_pending);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = request.write;
      paddr = request.addr;
      pwdata = request.write ? request.data : 32'hDEAD_BEEF;
      pstrb = request.write ? request.strb : 4'h0;
      pprot = 3'($urandom);
      @(negedge clk);
      penable = 1'b1;
      if (commit_in_access) begin
        commit = 1'b1;
        commit_gen = commit_in_access_gen;
      end
      if (apply_in_access) begin
        sw_apply = apply_in_access_value;
        sw_apply.apply = 1'b1;
      end
      waits = 0;
      while (pready !== 1'b1) begin
        @(negedge clk);
        commit = 1'b0;
        waits++;
        if (waits > 4) begin
          check(0, $sformatf("no PREADY for %0h", request.addr));
          break;
        end
      end
      check(waits == (request.write ? 0 : 1), $sformatf(
            "%0d wait states on %s of %0h", waits, request.write ? "write" : "read", request.addr));
      check(pslverr === request.expect_err, $sformatf(
            "%s %0h: PSLVERR %b, expected %b",
            request.write ? "write" : "read",
            request.addr,
            pslverr,
            request.expect_err
            ));
      if (request.compare)
        check(prdata === request.expected, $sformatf(
              "%s reads %08h, expected %08h", request.name, prdata, request.expected));
      response = prdata;
      last_access_cycle = cycle;
      @(negedge clk);
      commit = 1'b0;
      if (apply_in_access) sw_apply = '0;
      psel = 1'b0;
      penable = 1'b0;
      request_pending = 1'b0;
    end
  end

  task automatic transfer(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                          bit expect_err, output logic [31:0] rdata);
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.expect_err = expect_err;
    request.compare = 1'b0;
    request_pending = 1'b1;
    wait (!request_pending);
    rdata = response;
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_err = 0);
    logic [31:0] rdata;
    transfer(1, addr, data, strb, expect_err, rdata);
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    transfer(0, addr, '0, '0, expect_err, data);
  endtask

  task automatic expect_reg(string name, logic [31:0] expected);
    request.write = 1'b0;
    request.addr = addr_of(name);
    request.expect_err = 1'b0;
    request.compare = 1'b1;
    request.expected = expected;
    request.name = name;
    request_pending = 1'b1;
    wait (!request_pending);
  endtask

  // UNIT INPUTS
  task automatic quiet_inputs();
    t = '0;
    tb_status = '0;
    {in_gap_count, in_drop_count, in_fullscale_count} = '0;
    {eph_active_valid, eph_pending_armed} = '0;
    derot_sat_count = '0;
    {commit, commit_gen} = '0;
    preamble_t = '0;
    commit_t = '0;
    {rs_skip_count, rs_omit_count, rs_anchor_count, rs_window_error_count} = '0;
    {fft_sat_count, fft_discard_count} = '0;
    disc = '0;
    comb_valid = 1'b0;
    {ch_overrun_count, llr_drop_count, llr_symbol_count} = '0;
    {sel_cut_count, sel_refused_count, sel_passed_count} = '0;
    sel_status = '0;
    mode = MODE_DISABLED;
    acq_status = '0;
    loop_status = '0;
    sw_status = '0;
    sw_apply = '0;
    events = '0;
    foreach (other_events[c]) other_events[c] = '0;
    obs = '0;
    fcw_ephem = '0;
    prof = '0;
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    quiet_inputs();
    idle(4);
    rst_n = 1'b1;
  endtask

  // CASE: RESET VALUES, ACCESS TYPES, PSLVERR, PSTRB
  task automatic run_map();
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] value;
    logic [31:0] old_value;
    logic [31:0] strobe_mask;
    logic [ 3:0] strb;
    reset_block();
    idle(1);

    // reset values in every window of the build
    for (int window = 0; window < int'(RX_CHAINS); window++) begin
      foreach (model[i]) begin
        if (window > 0 && model[i].common) continue;
        read_reg(addr_in(model[i].name, window), data);
        expected = reset_of(i, window);
        check(data === expected, $sformatf(
              "%s of window %0d reset %08h, expected %08h", model[i].name, window, data, expected));
      end
    end

    // unmapped addresses: every word of the first two pages and a sample above
    for (int addr = 0; addr < 2 * int'(STRIDE); addr += 4) begin
      if (!mapped_at(addr)) begin
        read_reg(16'(addr), data, 1);
        check(data === 0, $sformatf("unmapped read %0h returned %08h", addr, data));
        write_reg(16'(addr), $urandom, 4'hF, 1);
      end
    end
    for (int i = 0; i < 64; i++) begin
      value = 32'($urandom_range(2 * int'(STRIDE), 16'hFFFF));
      read_reg(16'(value), data, !mapped_at(int'(value)));
    end

    // low address bits are ignored
    read_reg(addr_of("ID") | 16'h3, data);
    check(data === model[by_name["ID"]].reset, "ID read with PADDR[1:0] set");

    // access types and byte strobes
    for (int pass = 0; pass < 3; pass++) begin
      foreach (model[i]) begin
        case (model[i].access)
          ACC_RW: begin
            if (model[i].name == "CTRL") continue;
            read_reg(model[i].offset, old_value);
            value = $urandom;
            strb  = (pass == 0) ? 4'hF : 4'($urandom);
            write_reg(model[i].offset, value, strb);
            read_reg(model[i].offset, data);
            strobe_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
            if (model[i].impl)
              expected = (old_value & ~(model[i].mask & strobe_mask))
                  | (value & model[i].mask & strobe_mask);
            else expected = 0;
            check(data === expected, $sformatf(
                  "%s after write %08h strobe %h reads %08h, expected %08h",
                  model[i].name,
                  value,
                  strb,
                  data,
                  expected
                  ));
          end
          ACC_RO: begin
            read_reg(model[i].offset, old_value);
            write_reg(model[i].offset, $urandom, 4'hF, 1);
            read_reg(model[i].offset, data);
            check(data === old_value, $sformatf("%s changed by a refused write", model[i].name));
          end
          ACC_WO: begin
            write_reg(model[i].offset, 32'h0);
            read_reg(model[i].offset, data);
            check(data === 0, $sformatf("WO %s reads %08h", model[i].name, data));
          end
          default: begin
            read_reg(model[i].offset, data);
            write_reg(model[i].offset, 32'hFFFF_FFFF);
          end
        endcase
      end
    end

    // write with PSTRB zero changes nothing
    write_reg(addr_of("FRAME_CFG1"), 32'h0123_0456);
    write_reg(addr_of("FRAME_CFG1"), 32'hFFFF_FFFF, 4'h0);
    expect_reg("FRAME_CFG1", 32'h0123_0456 & model[by_name["FRAME_CFG1"]].mask);

    // CTRL fields reach the outputs
    write_reg(addr_of("CTRL"), 32'h5);
    idle(1);
    check(enable && !dp_reset && acq_bypass && accept, "CTRL outputs after 0x5");
    expect_reg("CTRL", 32'h5);
    write_reg(addr_of("CTRL"), 32'hFFFF_FFF8);
    expect_reg("CTRL", 32'h0);
  endtask

  // CASE: SHADOW COMMIT
  function automatic frame_cfg_t cfg_of(logic [31:0] cfg0, logic [31:0] cfg1);
    frame_cfg_t cfg;
    cfg.modulation = mod_e'(cfg0[1:0]);
    cfg.wiener_set = cfg0[4];
    cfg.zc_root = cfg0[26:16];
    cfg.llr_scale = cfg1[11:0];
    cfg.backoff = cfg1[24:16];
    return cfg;
  endfunction

  task automatic expect_table(frame_cfg_t entry0, frame_cfg_t entry1, string what);
    logic [31:0] data;
    check(frame_cfg[0] === entry0 && frame_cfg[1] === entry1, $sformatf(
          "%s: table %h %h, expected %h %h", what, frame_cfg[0], frame_cfg[1], entry0, entry1));
    read_reg(addr_of("FRAME_TAB0_CFG0"), data);
    check(cfg_of(data, '0).zc_root === entry0.zc_root && mod_e'(data[1:0]) === entry0.modulation,
          $sformatf("%s: FRAME_TAB0_CFG0 %08h", what, data));
    read_reg(addr_of("FRAME_TAB1_CFG1"), data);
    check(data[11:0] === entry1.llr_scale && data[24:16] === entry1.backoff, $sformatf(
          "%s: FRAME_TAB1_CFG1 %08h", what, data));
  endtask

  task automatic pulse_commit(bit gen);
    commit = 1'b1;
    commit_gen = gen;
    @(negedge clk);
    commit = 1'b0;
  endtask

  task automatic run_commit();
    frame_cfg_t defaults;
    frame_cfg_t cfg_a;
    frame_cfg_t cfg_b;
    frame_cfg_t cfg_c;
    logic [31:0] cfg0_a = 32'h0007_0013;  // 256-QAM, set 1, root 7
    logic [31:0] cfg1_a = 32'h00C8_0050;
    logic [31:0] cfg0_b = 32'h0641_0001;  // 16-QAM, root 1601
    logic [31:0] cfg0_c = 32'h0003_0002;
    reset_block();
    idle(1);
    defaults = cfg_of(32'h0001_0000, 32'h0020_0040);
    cfg_a = cfg_of(cfg0_a, cfg1_a);
    cfg_b = cfg_of(cfg0_b, cfg1_a);
    cfg_c = cfg_of(cfg0_c, cfg1_a);
    expect_table(defaults, defaults, "after reset");

    // disabled: both entries follow the shadow
    write_reg(addr_of("FRAME_CFG0"), cfg0_a);
    write_reg(addr_of("FRAME_CFG1"), cfg1_a);
    @(negedge clk);
    expect_table(cfg_a, cfg_a, "disabled follow");

    // running: writes stay in the shadow until a commit
    write_reg(addr_of("CTRL"), 32'h1);
    write_reg(addr_of("FRAME_CFG0"), cfg0_b);
    idle(3);
    expect_table(cfg_a, cfg_a, "shadow write while running");
    pulse_commit(1);
    expect_table(cfg_a, cfg_b, "commit into entry 1");
    pulse_commit(0);
    expect_table(cfg_b, cfg_b, "commit into entry 0");

    // write completing in the commit cycle: the commit takes the old shadow
    commit_in_access = 1;
    commit_in_access_gen = 1;
    write_reg(addr_of("FRAME_CFG0"), cfg0_c);
    commit_in_access = 0;
    expect_table(cfg_b, cfg_b, "commit in the write cycle");
    expect_reg("FRAME_CFG0", cfg0_c);
    pulse_commit(0);
    expect_table(cfg_c, cfg_b, "next commit after the collision");
    pulse_commit(1);
    expect_table(cfg_c, cfg_c, "second commit after the collision");

    // datapath reset: both entries follow again, exactly one cycle behind
    write_reg(addr_of("FRAME_CFG0"), cfg0_a);
    expect_table(cfg_c, cfg_c, "shadow write before the datapath reset");
    write_reg(addr_of("CTRL"), 32'h3);
    @(negedge clk);
    check(frame_cfg[0] === cfg_a && frame_cfg[1] === cfg_a, "datapath reset follow");
    pulse_commit(0);
    check(frame_cfg[0] === cfg_a, "commit ignored while disabled");

    // follow timing while disabled: a write shows in the table one cycle later
    write_reg(addr_of("CTRL"), 32'h0);
    write_reg(addr_of("FRAME_CFG0"), cfg0_b);
    check(frame_cfg[0] === cfg_a && frame_cfg[1] === cfg_a, "table changed with the shadow");
    @(negedge clk);
    check(frame_cfg[0] === cfg_b && frame_cfg[1] === cfg_b, "follow one cycle behind");
  endtask

  // CASE: STICKY STATUS AND INTERRUPT
  // One event of the chain under test, raised for one cycle
  task automatic pulse_code(logic [7:0] code);
    events.raise[code-1] = 1'b1;
    @(negedge clk);
    events.raise = '0;
  endtask

  task automatic run_sticky();
    logic [31:0] data;
    reset_block();
    idle(1);
    check(!irq, "irq after reset");
    pulse_code(8'h06);  // SEG_REJECTED
    pulse_code(8'h02);  // PPS_MISSING
    pulse_code(8'h03);  // PPS_OUTLIER
    pulse_code(8'h01);  // MODE_CHANGE
    pulse_code(8'h04);  // EPOCH_LOADED
    pulse_code(8'h05);  // SEG_ACTIVATED
    pulse_code(8'h07);  // SEG_EXPIRED
    idle(3);
    expect_reg("ERR_STATUS", 32'h0007);
    // the events are in the FIFO too, so EVQ_NOT_EMPTY shows
    expect_reg("EVT_STATUS", 32'h008F);
    check(!irq, "irq without enable");

    // counter changes, each in its own bit
    in_gap_count = 1;
    idle(3);
    expect_reg("ERR_STATUS", 32'h000F);
    in_drop_count = 5;
    derot_sat_count = 1;
    fft_sat_count = 2;
    fft_discard_count = 1;
    rs_window_error_count = 1;
    ch_overrun_count = 9;
    llr_drop_count = 3;
    in_fullscale_count = 7;
    rs_skip_count = 4;
    llr_symbol_count = 100;
    idle(3);
    expect_reg("ERR_STATUS", 32'h07FF);

    // set timing: two cycles after the counter changes
    write_reg(addr_of("ERR_STATUS"), 32'h0000_0010);
    expect_reg("ERR_STATUS", 32'h07EF);
    @(negedge clk);
    in_drop_count = 6;
    @(negedge clk);
    check(err_probe[test_chain][4] === 1'b0, "drop bit set one cycle after the change");
    @(negedge clk);
    check(err_probe[test_chain][4] === 1'b1, "drop bit not set two cycles after the change");

    // counter cleared by the datapath reset sets nothing
    write_reg(addr_of("ERR_STATUS"), 32'hFFFF_FFFF);
    expect_reg("ERR_STATUS", 32'h0);
    fft_sat_count = 0;
    idle(4);
    expect_reg("ERR_STATUS", 32'h0);

    // W1C with byte strobes
    pulse_code(8'h06);
    pulse_code(8'h02);
    in_gap_count   = 2;
    llr_drop_count = 4;
    idle(3);
    expect_reg("ERR_STATUS", 32'h040B);
    write_reg(addr_of("ERR_STATUS"), 32'hFFFF_FFFF, 4'b0010);
    expect_reg("ERR_STATUS", 32'h000B);
    write_reg(addr_of("ERR_STATUS"), 32'h0000_0002);
    expect_reg("ERR_STATUS", 32'h0009);

    // interrupt follows the enabled bits
    write_reg(addr_of("ERR_ENABLE"), 32'h0000_0008);
    @(negedge clk);
    check(irq, "irq with an enabled sticky bit");
    write_reg(addr_of("ERR_STATUS"), 32'h0000_0008);
    @(negedge clk);
    check(!irq, "irq after clearing");
    write_reg(addr_of("EVT_ENABLE"), 32'h0000_0001);
    check(!irq, "irq in the cycle of the enable write");
    @(negedge clk);
    check(irq, "irq from EVT_STATUS");
    write_reg(addr_of("EVT_STATUS"), 32'h0000_00FF);
    @(negedge clk);
    check(!irq, "irq after EVT clear");

    // a counter set in the clearing cycle wins
    expect_reg("ERR_STATUS", 32'h0000_0001);
    write_reg(addr_of("ERR_STATUS"), 32'h0000_0001);
    expect_reg("ERR_STATUS", 32'h0000_0000);
    in_gap_count = 3;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr_of("ERR_STATUS");
    pwdata = 32'h0000_0008;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    check(pready, "W1C write access cycle");
    check(err_count_set_probe[test_chain][3] === 1'b1, "count set not in the clearing cycle");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_reg("ERR_STATUS", 32'h0000_0008);
  endtask

  // CASE: SNAPSHOTS AND READ BANKS
  task automatic run_snapshot();
    logic [31:0] low;
    logic [31:0] high;
    tstamp_t t_at_read;
    disc_t set_a;
    disc_t set_b;
    reset_block();
    idle(1);

    // T near a carry of the low half
    t = 64'h0000_1234_FFFF_0000 - 64'h0004_0000;
    run_t = 1;
    for (int i = 0; i < 6; i++) begin
      fork
        read_reg(addr_of("TB_T_LO"), low);
        begin
          @(negedge clk);
          t_at_read = t;
        end
      join
      idle(i);
      read_reg(addr_of("TB_T_HI"), high);
      check({high, low} === t_at_read, $sformatf(
            "TB_T read %08h_%08h, expected %016h", high, low, t_at_read));
    end
    run_t = 0;

    // predicted preamble time
    preamble_t = 64'hAAAA_0001_5555_0002;
    read_reg(addr_of("RS_PREAMBLE_T_LO"), low);
    preamble_t = 64'hBBBB_0001_6666_0002;
    read_reg(addr_of("RS_PREAMBLE_T_HI"), high);
    check({high, low} === 64'hAAAA_0001_5555_0002, "RS_PREAMBLE_T snapshot");

    // discriminator read bank
    set_a = '0;
    set_a.valid = 1'b1;
    set_a.tag.frame = 16'h1234;
    set_a.tag.symbol = 7'd5;
    set_a.cpe = -16'sd300;
    set_a.timing = 16'sh0123;
    set_a.nvar = 32'h0001_0000;
    set_a.pilot_power = 32'h0100_0000;
    set_b = set_a;
    set_b.tag.symbol = 7'd6;
    set_b.cpe = 16'sd77;
    set_b.nvar = 32'h0002_0000;
    expect_reg("CH_DISC_TAG", 32'h0);
    disc = set_a;
    @(negedge clk);
    disc = '0;
    idle(2);
    expect_reg("CH_DISC_TAG", {1'b1, 6'd0, 1'b0, 1'b0, 16'h1234, 7'd5});
    disc = set_b;
    @(negedge clk);
    disc = '0;
    expect_reg("CH_CPE", 32'hFFFF_FED4);
    expect_reg("CH_TIMING", 32'h0000_0123);
    expect_reg("CH_NVAR", 32'h0001_0000);
    expect_reg("CH_PILOT_POWER", 32'h0100_0000);
    expect_reg("CH_DISC_TAG", {1'b1, 6'd0, 1'b0, 1'b0, 16'h1234, 7'd6});
    expect_reg("CH_CPE", 32'h0000_004D);
    expect_reg("CH_NVAR", 32'h0002_0000);
  endtask

  // CASE: COMMANDS AND UNIT OUTPUTS
  localparam int EPOCH_HOLD_CYCLES = 12;  // cycles watched after the last TB_EPOCH write

  // Random word that differs from both given words
  function automatic logic [31:0] fresh_word(logic [31:0] first, logic [31:0] second);
    logic [31:0] word;
    word = $urandom;
    while (word == first || word == second) word = $urandom;
    return word;
  endfunction

  // One TB_EPOCH half (0 low, 1 high) written with a word new to both copies
  task automatic rewrite_epoch_half(int half, logic [63:0] loaded, inout logic [63:0] written);
    logic [31:0] word;
    word = fresh_word(loaded[32*half+:32], written[32*half+:32]);
    write_reg(half == 0 ? addr_of("TB_EPOCH_LO") : addr_of("TB_EPOCH_HI"), word);
    written[32*half+:32] = word;
  endtask

  task automatic run_commands();
    logic [31:0] words[18];
    int writes_before;
    logic [63:0] epoch_written;  // TB_EPOCH as written
    logic [63:0] epoch_loaded;  // load register after the last LOAD_EPOCH
    logic [63:0] epoch_before;
    string stage;
    string rewrite;
    bit writes_done;
    int cycles_after;
    int command_access;
    int command_cycle;
    reset_block();
    idle(1);
    check(
        tb_kp === 16'hABCC && tb_ki === 16'hABCC && tb_pps_window === 16'h0040
          && tb_good_edges === 4'h3,
        "time-base defaults at the outputs");

    // EPOCH LOAD REGISTER
    // Until the first LOAD_EPOCH the load register keeps the reset value of TB_EPOCH.
    // Every rewrite below differs from the loaded value in the half it writes, so an
    // output that follows TB_EPOCH in any cycle is seen.
    epoch_written = {model[by_name["TB_EPOCH_HI"]].reset, model[by_name["TB_EPOCH_LO"]].reset};
    epoch_loaded  = epoch_written;
    check(tb_epoch === epoch_loaded && tb_epoch_load === 1'b0, $sformatf(
          "epoch %016h, load %b after reset, expected %016h", tb_epoch, tb_epoch_load, epoch_loaded
          ));
    for (int load = 0; load < 3; load++) begin
      stage = load == 0 ? "before any command" : $sformatf("after command %0d", load);

      // command, then both halves rewritten in the next two accesses
      // The rewrites follow TB_CMD with no idle cycle, so a load that samples TB_EPOCH
      // late, or an output that follows it while the load pulse is high, is seen.
      if (load > 0) begin
        epoch_before = epoch_loaded;
        epoch_loaded = epoch_written;
        writes_done  = 1'b0;
        cycles_after = 0;
        fork
          begin
            write_reg(addr_of("TB_CMD"), 32'h1);
            command_access = last_access_cycle;
            for (int half = 0; half < 2; half++) begin
              rewrite_epoch_half(half, epoch_loaded, epoch_written);
              check(last_access_cycle == command_access + 2 * (half + 1), $sformatf(
                    "command %0d: TB_EPOCH half %0d written %0d cycles after TB_CMD, expected %0d",
                    load,
                    half,
                    last_access_cycle - command_access,
                    2 * (half + 1)
                    ));
            end
            writes_done = 1'b1;
          end
          begin
            command_cycle = 0;
            while (cycles_after < EPOCH_HOLD_CYCLES) begin
              @(negedge clk);
              command_cycle++;
              check(tb_epoch_load === (command_cycle == 2), $sformatf(
                    "command %0d: load pulse %b in cycle %0d", load, tb_epoch_load, command_cycle));
              check(tb_epoch === (command_cycle < 2 ? epoch_before : epoch_loaded), $sformatf(
                    "command %0d, both halves written: epoch %016h in cycle %0d, expected %016h",
                    load,
                    tb_epoch,
                    command_cycle,
                    command_cycle < 2 ? epoch_before : epoch_loaded
                    ));
              if (writes_done) cycles_after++;
            end
          end
        join
      end

      // low half alone, high half alone, both back to back, then TB_CMD with
      // LOAD_EPOCH written zero or under a cleared strobe, which loads nothing
      for (int group = 0; group < 4; group++) begin
        rewrite = group == 0 ? "TB_EPOCH_LO" : group == 1 ? "TB_EPOCH_HI" :
            group == 2 ? "both halves" : "TB_CMD without LOAD_EPOCH";
        writes_done = 1'b0;
        cycles_after = 0;
        fork
          begin
            if (group == 3) begin
              write_reg(addr_of("TB_CMD"), 32'h0);
              write_reg(addr_of("TB_CMD"), 32'h1, 4'hE);
            end else begin
              if (group != 1) rewrite_epoch_half(0, epoch_loaded, epoch_written);
              if (group != 0) rewrite_epoch_half(1, epoch_loaded, epoch_written);
            end
            writes_done = 1'b1;
          end
          begin
            while (cycles_after < EPOCH_HOLD_CYCLES) begin
              @(negedge clk);
              check(tb_epoch === epoch_loaded && tb_epoch_load === 1'b0, $sformatf(
                    "%s, %s written: epoch %016h, load %b, expected %016h held",
                    stage,
                    rewrite,
                    tb_epoch,
                    tb_epoch_load,
                    epoch_loaded
                    ));
              if (writes_done) cycles_after++;
            end
          end
        join
      end
    end
    expect_reg("TB_EPOCH_LO", epoch_written[31:0]);
    expect_reg("TB_EPOCH_HI", epoch_written[63:32]);

    // ephemeris staging to the segment
    foreach (words[k]) begin
      words[k] = $urandom;
      write_reg(addr_of("EPH_START_LO") + 16'(4 * k), words[k]);
    end
    check(eph_seg.start === {words[1], words[0]}, "segment start");
    for (int k = 0; k < 4; k++) begin
      check(eph_seg.doppler[k] === {words[3+2*k], words[2+2*k]}, $sformatf("doppler c%0d", k));
      check(eph_seg.delay[k] === {words[11+2*k], words[10+2*k]}, $sformatf("delay d%0d", k));
    end
    fork
      write_reg(addr_of("EPH_CMD"), 32'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        check(eph_arm && !eph_cancel, "ARM pulse");
      end
    join
    fork
      write_reg(addr_of("EPH_CMD"), 32'h3);
      begin
        @(negedge clk);
        @(negedge clk);
        check(!eph_arm && eph_cancel, "ARM with CANCEL acts as CANCEL");
      end
    join
    eph_active_valid  = 1'b1;
    eph_pending_armed = 1'b1;
    expect_reg("EPH_STATUS", 32'h3);

    // derotator phase
    write_reg(addr_of("DEROT_PHASE_LO"), 32'h1111_2222);
    write_reg(addr_of("DEROT_PHASE_HI"), 32'hFFFF_3333);
    fork
      write_reg(addr_of("DEROT_CMD"), 32'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        check(phase_load && phase_value === 48'h3333_1111_2222, "phase load");
      end
    join

    // TX epoch follows while disabled and holds while running
    write_reg(addr_of("TX_EPOCH_LO"), 32'h0000_1000);
    write_reg(addr_of("TX_EPOCH_HI"), 32'h0000_0002);
    @(negedge clk);
    check(tx_epoch === 64'h0000_0002_0000_1000, "TX epoch follows while disabled");
    write_reg(addr_of("CTRL"), 32'h1);
    write_reg(addr_of("TX_EPOCH_LO"), 32'h0000_5000);
    idle(2);
    check(tx_epoch === 64'h0000_0002_0000_1000, "TX epoch held while running");
    write_reg(addr_of("CTRL"), 32'h0);
    idle(1);
    check(tx_epoch === 64'h0000_0002_0000_5000, "TX epoch taken at disable");

    // Wiener window with auto-increment and wrap
    write_reg(addr_of("WIENER_ADDR"), 32'h0000_03FE);
    writes_before = coef_writes;
    for (int k = 0; k < 3; k++) begin
      fork
        write_reg(addr_of("WIENER_DATA"), 32'hAB00 + 32'(k));
        begin
          @(negedge clk);
          @(negedge clk);
          check(coef_we && coef_addr === 10'(10'h3FE + k) && coef_wdata === 16'(16'hAB00 + k),
                $sformatf("coefficient write %0d at %0h", k, coef_addr));
        end
      join
    end
    expect_reg("WIENER_ADDR", 32'h0000_0001);
    write_reg(addr_of("WIENER_DATA"), 32'h1234, 4'b0001);
    expect_reg("WIENER_ADDR", 32'h0000_0001);
    check(coef_writes - writes_before == 3, "coefficient writes counted");

    // status inputs
    mode = MODE_TRACK;
    comb_valid = 1'b1;
    tb_status.locked = 1'b1;
    tb_status.pps_count = 32'd17;
    tb_status.last_error = -32'sd5;
    in_fullscale_count = 32'd99;
    // SERVING shows whether the window's chain serves
    expect_reg("STATUS",
               32'h0000_019B | (sel_status.serving == chain_t'(test_chain) ? 32'h1000 : 0));
    expect_reg("TB_PPS_COUNT", 32'd17);
    expect_reg("TB_LAST_ERROR", 32'hFFFF_FFFB);
    expect_reg("IN_FULLSCALE_COUNT", 32'd99);
  endtask

  // CASE: RESETS IN MID-TRAFFIC
  task automatic run_resets();
    logic [31:0] data;
    int writes_before;
    reset_block();
    idle(1);

    // block reset in the wait state of a read
    write_reg(addr_of("TB_KP"), 32'h0000_BEEF);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr_of("TB_KP");
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    quiet_inputs();
    repeat (3) begin
      @(negedge clk);
      check(!pready, "PREADY in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);

    // access in the first cycle after the reset ends
    rst_n = 1'b1;
    expect_reg("TB_KP", 32'h0000_ABCC);
    check(last_access_cycle > 0, "first access completed");

    // block reset in a write access cycle: the reset wins
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr_of("TB_KI");
    pwdata = 32'h5555;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    write_reg(addr_of("FRAME_CFG1"), 32'h0011_0022);
    expect_reg("TB_KI", 32'h0000_ABCC);

    // datapath reset refuses the derotator command, takes Wiener writes, and keeps the register file
    write_reg(addr_of("EPH_START_LO"), 32'hCAFE_0001);
    write_reg(addr_of("CTRL"), 32'h3);
    check(dp_reset && !accept, "datapath reset bit and accept");
    writes_before = coef_writes;
    write_reg(addr_of("WIENER_DATA"), 32'h1, 4'hF, 0);
    write_reg(addr_of("DEROT_CMD"), 32'h1, 4'hF, 1);
    check(coef_writes == writes_before + 1 && !phase_load,
          "Wiener write refused or derotator command taken in the datapath reset");
    read_reg(addr_of("STATUS"), data);
    check(data[9] === 1'b1, "DP_RESET_ACTIVE");
    expect_reg("EPH_START_LO", 32'hCAFE_0001);
    expect_reg("FRAME_CFG1", 32'h0011_0022);

    // the first access after the datapath reset ends is a Wiener write
    write_reg(addr_of("CTRL"), 32'h1);
    write_reg(addr_of("WIENER_DATA"), 32'h2);
    idle(1);
    check(coef_writes == writes_before + 2, "Wiener write right after the datapath reset");
    check(accept, "accept after the datapath reset");

    // back-to-back: clear and a DEROT command in the next setup phase
    write_reg(addr_of("CTRL"), 32'h3);
    write_reg(addr_of("CTRL"), 32'h1);
    write_reg(addr_of("DEROT_CMD"), 32'h1);
  endtask

  // CASE: ACQUISITION, LOOP AND SWITCH BANKS
  function automatic logic [31:0] field(logic [31:0] word, int lsb, int width);
    return (word >> lsb) & ((32'd1 << width) - 1);
  endfunction

  task automatic expect_chain_outputs(string what);
    logic [31:0] word[string];
    string names[$] = '{
        "ACQ_WINDOW",
        "ACQ_AC_THRESHOLD",
        "ACQ_PEAK_THRESHOLD",
        "ACQ_AGREE_TOL",
        "LOOP_CTRL",
        "GEAR_SCHED0",
        "GEAR_SCHED1",
        "LOCK_CFG",
        "LOL_CFG",
        "HOLDOVER_TIMEOUT",
        "SW_TIME_LO",
        "SW_TIME_HI",
        "SW_TX_EPOCH_LO",
        "SW_TX_EPOCH_HI",
        "SW_CFG",
        "ACQ_FP_THRESHOLD",
        "PROF_THRESHOLD",
        "FL_LOCK_CFG",
        "FL_LOL_CFG",
        "TL_LOCK_CFG",
        "TL_LOL_CFG"
    };
    logic [31:0] data;
    foreach (names[i]) begin
      read_reg(addr_of(names[i]), data);
      word[names[i]] = data;
    end
    check(acq_cfg.window === word["ACQ_WINDOW"][9:0], {what, ": acquisition window"});
    check(acq_cfg.ac_threshold === word["ACQ_AC_THRESHOLD"][15:0], {what, ": AC threshold"});
    check(acq_cfg.peak_threshold === word["ACQ_PEAK_THRESHOLD"][15:0], {what, ": peak threshold"});
    check(acq_cfg.agree_tol === word["ACQ_AGREE_TOL"][9:0], {what, ": agreement tolerance"});
    check(acq_cfg.fp_threshold === word["ACQ_FP_THRESHOLD"][15:0], {what, ": first-path threshold"
          });
    check(prof_threshold === word["PROF_THRESHOLD"][15:0], {what, ": profile threshold"});
    check(
        loop_cfg.fl_lock_threshold === word["FL_LOCK_CFG"][15:0]
          && loop_cfg.fl_lock_count === word["FL_LOCK_CFG"][23:16],
        {what, ": frequency-loop lock detector"});
    check(
        loop_cfg.fl_lol_threshold === word["FL_LOL_CFG"][15:0]
          && loop_cfg.fl_lol_count === word["FL_LOL_CFG"][23:16],
        {what, ": frequency-loop loss-of-lock detector"});
    check(
        loop_cfg.tl_lock_threshold === word["TL_LOCK_CFG"][15:0]
          && loop_cfg.tl_lock_count === word["TL_LOCK_CFG"][23:16],
        {what, ": timing-loop lock detector"});
    check(
        loop_cfg.tl_lol_threshold === word["TL_LOL_CFG"][15:0]
          && loop_cfg.tl_lol_count === word["TL_LOL_CFG"][23:16],
        {what, ": timing-loop loss-of-lock detector"});
    check(
        loop_cfg.freq_hold === word["LOOP_CTRL"][0] && loop_cfg.timing_hold === word["LOOP_CTRL"][1],
        {what, ": loop holds"});
    for (int gear = 0; gear < 4; gear++) begin
      read_reg(addr_of($sformatf("FL_GEAR%0d", gear)), data);
      check(
          loop_cfg.fl_gear[gear].k1 === data[4:0] && loop_cfg.fl_gear[gear].k2 === data[12:8]
            && loop_cfg.fl_gear[gear].k3 === data[20:16],
          $sformatf("%s: FL_GEAR%0d", what, gear));
      read_reg(addr_of($sformatf("TL_GEAR%0d", gear)), data);
      check(loop_cfg.tl_gear[gear].k1 === data[4:0] && loop_cfg.tl_gear[gear].k2 === data[12:8],
            $sformatf("%s: TL_GEAR%0d", what, gear));
    end
    check(
        loop_cfg.gear_len[0] === word["GEAR_SCHED0"][15:0]
          && loop_cfg.gear_len[1] === word["GEAR_SCHED0"][31:16]
          && loop_cfg.gear_len[2] === word["GEAR_SCHED1"][15:0],
        {what, ": gear schedule"});
    check(
        loop_cfg.lock_threshold === word["LOCK_CFG"][15:0]
          && loop_cfg.lock_count === word["LOCK_CFG"][23:16],
        {what, ": lock detector"});
    check(
        loop_cfg.lol_threshold === word["LOL_CFG"][15:0]
          && loop_cfg.lol_count === word["LOL_CFG"][23:16],
        {what, ": loss-of-lock detector"});
    check(holdover_timeout === word["HOLDOVER_TIMEOUT"][15:0], {what, ": holdover timeout"});
    check(sw_cfg.apply_time === {word["SW_TIME_HI"], word["SW_TIME_LO"]}, {what, ": switch time"});
    check(sw_cfg.tx_epoch === {word["SW_TX_EPOCH_HI"], word["SW_TX_EPOCH_LO"]}, {
          what, ": switch epoch"});
    // HANDOVER makes the entry a HANDOVER whatever SATELLITE says
    check(
        sw_cfg.kind === (word["SW_CFG"][3] ? SW_HANDOVER : word["SW_CFG"][0] ? SW_SATELLITE : SW_BEAM)
          && sw_cfg.chain === word["SW_CFG"][12] && sw_cfg.new_epoch === word["SW_CFG"][1]
          && sw_cfg.new_root === word["SW_CFG"][2] && sw_cfg.zc_root === word["SW_CFG"][26:16],
        {what, ": switch configuration"});
  endtask

  // SW_CMD write whose pulse is checked in the cycle after the write completes
  task automatic sw_command(logic [31:0] value, logic [3:0] strb, bit expect_err);
    logic [31:0] bits;
    bits = value & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    fork
      write_reg(addr_of("SW_CMD"), value, strb, expect_err);
      begin
        @(negedge clk);
        check(sw_cmd === '0, "switch command before the write completes");
        @(negedge clk);
        if (expect_err) check(sw_cmd === '0, "refused switch command pulsed");
        else
          check(
              sw_cmd.arm === bits[0] && sw_cmd.cancel === bits[1] && sw_cmd.clear_all === bits[8]
                && (!bits[1] || sw_cmd.cancel_index === bits[6:4]),
              $sformatf("switch command %08h strobe %h gave %p", value, strb, sw_cmd));
        @(negedge clk);
        check(!sw_cmd.arm && !sw_cmd.cancel && !sw_cmd.clear_all, "switch command pulse too long");
      end
    join
  endtask

  task automatic pulse_apply(sw_apply_t value);
    sw_apply = value;
    sw_apply.apply = 1'b1;
    @(negedge clk);
    sw_apply = '0;
  endtask

  task automatic run_chain();
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] value;
    sw_apply_t apply;
    fcw_t corr_a;
    fcw_t corr_b;
    delay_t delay_a;
    delay_t delay_b;
    reset_block();
    idle(1);

    // reset values reach the units
    expect_chain_outputs("after reset");

    // random contents reach the units
    for (int pass = 0; pass < 4; pass++) begin
      foreach (model[i]) begin
        if (model[i].access == ACC_RW && model[i].offset >= 16'h0500 && model[i].offset < 16'h0780) begin
          write_reg(addr_of(model[i].name), $urandom, 4'($urandom));
        end
      end
      expect_chain_outputs($sformatf("random pass %0d", pass));
    end

    // status inputs
    acq_status.busy = 1'b1;
    acq_status.last_ok = 1'b0;
    acq_status.cfo = -32'sd123456;
    acq_status.timing = 32'sh0001_8000;
    acq_status.fail_count = 32'd7;
    acq_status.success_count = 32'd9;
    loop_status.freq_locked = 1'b1;
    loop_status.timing_locked = 1'b0;
    loop_status.freq_gear = 2'd2;
    loop_status.timing_gear = 2'd3;
    loop_status.lock_lost_count = 32'd4;
    sw_status.armed = 8'b0110_1010;
    sw_status.last_index = 3'd5;
    sw_status.last_rejected = 1'b1;
    sw_status.last_late = 1'b0;
    sw_status.last_conflict = 1'b1;
    sw_status.last_absent = 1'b1;
    sw_status.applied_count = 32'd11;
    sw_status.rejected_count = 32'd12;
    expect_reg("ACQ_STATUS", 32'h1);
    expect_reg("ACQ_CFO", 32'hFFFE_1DC0);
    expect_reg("ACQ_TIMING", 32'h0001_8000);
    expect_reg("ACQ_FAIL_COUNT", 32'd7);
    expect_reg("ACQ_SUCCESS_COUNT", 32'd9);
    expect_reg("LOOP_STATUS", 32'h0000_0039);
    expect_reg("LOCK_LOST_COUNT", 32'd4);
    loop_status.timing_offset = -64'sh0012_3456_7800_0000;
    expect_reg("TL_OFFSET", 32'hEDCB_A988);
    loop_status.timing_offset = 64'sh00AA_BBCC_DD00_0000;
    expect_reg("TL_OFFSET", 32'hAABB_CCDD);
    expect_reg("SW_STATUS", 32'h0000_6D5A);
    sw_status.armed = 8'b1001_0101;
    sw_status.last_absent = 1'b0;
    sw_status.last_late = 1'b1;
    expect_reg("SW_STATUS", 32'h0000_9755);
    expect_reg("SW_APPLIED_COUNT", 32'd11);
    expect_reg("SW_REJECTED_COUNT", 32'd12);
    read_reg(addr_of("STATUS"), data);
    check(data[10] === 1'b1 && data[11] === 1'b0, "STATUS lock flags 1 0");
    loop_status.freq_locked   = 1'b0;
    loop_status.timing_locked = 1'b1;
    read_reg(addr_of("STATUS"), data);
    check(data[10] === 1'b0 && data[11] === 1'b1, "STATUS lock flags 0 1");

    // corrections read in two halves: the low read takes the high snapshot
    expect_reg("FL_CORR_HI", 32'h0);
    expect_reg("TL_CORR_HI", 32'h0);
    corr_a = -48'sh1234_5678_9ABC;
    corr_b = 48'sh0765_4321_0FED;
    delay_a = 64'sh0000_0123_8000_0001;
    delay_b = -64'sh0000_0456_0000_0002;
    loop_status.freq_corr = corr_a;
    loop_status.delay_corr = delay_a;
    read_reg(addr_of("FL_CORR_LO"), low);
    loop_status.freq_corr = corr_b;
    read_reg(addr_of("FL_CORR_HI"), high);
    check({high, low} === 64'(corr_a), $sformatf("FL_CORR read %08h_%08h", high, low));
    read_reg(addr_of("TL_CORR_LO"), low);
    loop_status.delay_corr = delay_b;
    read_reg(addr_of("TL_CORR_HI"), high);
    check({high, low} === delay_a, $sformatf("TL_CORR read %08h_%08h", high, low));
    read_reg(addr_of("FL_CORR_HI"), high);
    check(high === 32'(corr_a >>> 32), "FL_CORR_HI without a low read keeps its snapshot");
    read_reg(addr_of("FL_CORR_LO"), low);
    read_reg(addr_of("FL_CORR_HI"), high);
    check({high, low} === 64'(corr_b), "FL_CORR positive value");
    read_reg(addr_of("TL_CORR_LO"), low);
    read_reg(addr_of("TL_CORR_HI"), high);
    check({high, low} === delay_b, "TL_CORR negative value");
    loop_status.delay_corr = delay_a;
    read_reg(addr_of("FL_CORR_LO"), low);
    loop_status.delay_corr = delay_b;
    read_reg(addr_of("TL_CORR_LO"), low);
    loop_status.delay_corr = delay_a;
    read_reg(addr_of("TL_CORR_HI"), high);
    check({high, low} === delay_b, "TL_CORR high snapshot taken by its own low read");

    // switch commands, every bit and partial strobes
    sw_command(32'h0000_0001, 4'hF, 0);
    sw_command(32'h0000_0032, 4'hF, 0);
    sw_command(32'h0000_0100, 4'hF, 0);
    sw_command(32'h0000_0133, 4'hF, 0);
    sw_command(32'h0000_0133, 4'h1, 0);
    sw_command(32'h0000_0133, 4'h2, 0);
    sw_command(32'h0000_0062, 4'hF, 0);
    sw_command(32'h0000_0072, 4'hF, 0);
    sw_command(32'h0000_0000, 4'hF, 0);
    expect_reg("SW_CMD", 32'h0);

    // refused during the datapath reset of the chain SW_CFG names, taken in
    // the first access after it
    write_reg(addr_of("SW_CFG"), 32'h0001_0000 | (32'(test_chain) << 12));
    write_reg(addr_of("CTRL"), 32'h3);
    sw_command(32'h0000_0001, 4'hF, 1);
    sw_command(32'h0000_0100, 4'hF, 1);
    write_reg(addr_of("CTRL"), 32'h1);
    sw_command(32'h0000_0001, 4'hF, 0);
    write_reg(addr_of("CTRL"), 32'h0);
    sw_command(32'h0000_0101, 4'hF, 0);

    // SW_CFG naming the other chain, or a chain the build lacks, is not refused
    write_reg(addr_of("SW_CFG"), 32'h0001_0000 | (32'(1 - test_chain) << 12));
    write_reg(addr_of("CTRL"), 32'h3);
    sw_command(32'h0000_0001, 4'hF, 0);
    write_reg(addr_of("SW_CFG"), 32'h0001_0000 | (32'(test_chain) << 12));
    sw_command(32'h0000_0001, 4'hF, 1);
    write_reg(addr_of("CTRL"), 32'h0);

    // switch apply: epoch into the working copy while the chain runs
    write_reg(addr_of("TX_EPOCH_LO"), 32'h1111_0000);
    write_reg(addr_of("TX_EPOCH_HI"), 32'h0000_0022);
    write_reg(addr_of("FRAME_CFG0"), 32'h0005_0012);
    write_reg(addr_of("CTRL"), 32'h1);
    idle(2);
    check(tx_epoch === 64'h0000_0022_1111_0000, "working epoch before the switch");
    apply = '0;
    apply.tx_epoch = 64'h0000_0033_4444_0000;
    apply.zc_root = 11'd77;
    pulse_apply(apply);
    check(tx_epoch === 64'h0000_0022_1111_0000, "epoch taken without NEW_EPOCH");
    expect_reg("FRAME_CFG0", 32'h0005_0012);
    apply.new_epoch = 1'b1;
    sw_apply = apply;
    sw_apply.apply = 1'b1;
    check(tx_epoch === 64'h0000_0022_1111_0000, "epoch changed in the apply cycle");
    @(negedge clk);
    sw_apply = '0;
    check(tx_epoch === apply.tx_epoch, "epoch not taken in the cycle after the apply");
    expect_reg("TX_EPOCH_LO", 32'h1111_0000);
    idle(3);
    check(tx_epoch === apply.tx_epoch, "switch epoch held while running");

    // root into the shadow, committed with the next frame
    apply = '0;
    apply.new_root = 1'b1;
    apply.zc_root = 11'd1234;
    pulse_apply(apply);
    expect_reg("FRAME_CFG0", 32'h04D2_0012);
    check(frame_cfg[0].zc_root === 11'd5 && frame_cfg[1].zc_root === 11'd5,
          "table changed before the commit");
    pulse_commit(1);
    check(
        frame_cfg[1].zc_root === 11'd1234 && frame_cfg[1].modulation === MOD_64QAM
          && frame_cfg[0].zc_root === 11'd5,
        "root not committed with the frame");

    // host write of FRAME_CFG0 in the apply cycle: the root field is the switch's
    apply_in_access = 1;
    apply_in_access_value = '0;
    apply_in_access_value.new_root = 1'b1;
    apply_in_access_value.zc_root = 11'd600;
    write_reg(addr_of("FRAME_CFG0"), 32'h0009_0011);
    apply_in_access = 0;
    expect_reg("FRAME_CFG0", 32'h0258_0011);
    apply_in_access = 1;
    apply_in_access_value.zc_root = 11'd601;
    write_reg(addr_of("FRAME_CFG0"), 32'h0007_0003, 4'b0001);
    apply_in_access = 0;
    expect_reg("FRAME_CFG0", 32'h0259_0003);

    // apply while the chain is off: the working copy follows TX_EPOCH
    write_reg(addr_of("CTRL"), 32'h0);
    apply = '0;
    apply.new_epoch = 1'b1;
    apply.tx_epoch = 64'h0000_0099_0000_0000;
    pulse_apply(apply);
    idle(1);
    check(tx_epoch === 64'h0000_0022_1111_0000, "apply overrode the follow while disabled");
  endtask

  // EVENT FIFO MODEL
  localparam int EVQ_SLOTS = 32;
  localparam int EVQ_WRITE_EDGE = 2;  // edges from the raise edge to the write edge

  typedef struct {
    logic [7:0]  code;
    int          chain;
    tstamp_t     t;
    logic [31:0] data;
  } event_t;

  typedef struct {
    ev_vec_t events[RX_CHAINS];
    tstamp_t t;
  } burst_t;

  event_t evq_model[$];
  logic [15:0] evq_pop_addr;
  burst_t burst_line[$];
  longint unsigned evq_drop_model;
  int evq_pops;

  // Signals are read at the rising edge before the design's flops update,
  // so every value is the one of the cycle that this edge ends.
  always @(posedge clk) begin
    burst_t burst;
    int size_before;
    int room;
    bit pop_now;
    if (rst_n !== 1'b1) begin
      evq_model.delete();
      burst_line.delete();
      evq_drop_model = 0;
    end else begin
      for (int k = 0; k < int'(RX_CHAINS); k++) burst.events[k] = events_bus[k];
      burst.t = t;
      burst_line.push_back(burst);
      pop_now = psel && penable && pwrite && pready && (paddr[15:2] == evq_pop_addr[15:2])
          && pwdata[0] && pstrb[0];
      size_before = evq_model.size();
      room = EVQ_SLOTS - size_before;
      if (burst_line.size() > EVQ_WRITE_EDGE) begin
        burst = burst_line.pop_front();
        // code order, and chain 0 first within a code
        for (int c = 0; c < EV_CODES; c++) begin
          for (int k = 0; k < int'(RX_CHAINS); k++) begin
            if (burst.events[k].raise[c]) begin
              if (room > 0) begin
                evq_model.push_back('{code: 8'(c + 1), chain: k, t: burst.t,
                                    data: burst.events[k].data[c]});
                room--;
              end else begin
                evq_drop_model++;
              end
            end
          end
        end
      end
      if (pop_now && size_before > 0) begin
        void'(evq_model.pop_front());
        evq_pops++;
      end
    end
  end

  task automatic raise_burst(logic [EV_CODES-1:0] raise);
    events.raise = raise;
    for (int c = 0; c < EV_CODES; c++) events.data[c] = $urandom;
    @(negedge clk);
    events.raise = '0;
  endtask

  function automatic logic [EV_CODES-1:0] random_mask(int count);
    logic [EV_CODES-1:0] mask;
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(0, EV_CODES-1)] = 1'b1;
    return mask;
  endfunction

  // Compares status and head with the model, with no burst in flight
  task automatic check_evq(string what);
    logic [31:0] data;
    int count;
    count = evq_model.size();
    read_reg(addr_of("EVQ_STATUS"), data);
    check(data === {22'd0, count == EVQ_SLOTS, count == 0, 2'd0, 6'(count)}, $sformatf(
          "%s: EVQ_STATUS %08h, model holds %0d", what, data, count));
    expect_reg("EVQ_DROP_COUNT", 32'(evq_drop_model));
    read_reg(addr_of("EVQ_CODE"), data);
    if (count == 0) begin
      check(data === 32'h0, $sformatf("%s: EVQ_CODE %08h on an empty FIFO", what, data));
      expect_reg("EVQ_T_LO", 32'h0);
      expect_reg("EVQ_DATA", 32'h0);
    end else begin
      check(data === {1'b1, 21'd0, 2'(evq_model[0].chain), evq_model[0].code}, $sformatf(
            "%s: EVQ_CODE %08h, expected code %02h of chain %0d",
            what,
            data,
            evq_model[0].code,
            evq_model[0].chain
            ));
      expect_reg("EVQ_T_LO", evq_model[0].t[31:0]);
      expect_reg("EVQ_T_HI", evq_model[0].t[63:32]);
      expect_reg("EVQ_DATA", evq_model[0].data);
    end
  endtask

  // Reads and pops every entry, checking each against the model
  task automatic drain_evq(string what);
    int guard;
    guard = 0;
    check_evq(what);
    while (evq_model.size() > 0 && guard < 40) begin
      write_reg(addr_of("EVQ_POP"), 32'h1);
      check_evq($sformatf("%s, after pop %0d", what, guard));
      guard++;
    end
    check(evq_model.size() == 0, {what, ": FIFO did not drain"});
  endtask

  // Random bursts of every chain for 3000 cycles against 700 pops at random gaps
  task automatic random_traffic(int fewest);
    ev_vec_t burst[RX_CHAINS];
    fork
      begin
        for (int i = 0; i < 3000; i++) begin
          foreach (burst[c]) burst[c].raise = '0;
          if ($urandom_range(0, 9) == 0) begin
            foreach (burst[c]) begin
              burst[c].raise =
                  random_mask($urandom_range(fewest, $urandom_range(0, 3) == 0 ? EV_CODES : 3));
              for (int k = 0; k < EV_CODES; k++) burst[c].data[k] = $urandom;
            end
          end
          foreach (burst[c]) begin
            if (c == test_chain) events = burst[c];
            else other_events[c] = burst[c];
          end
          @(negedge clk);
        end
        events.raise = '0;
        foreach (other_events[c]) other_events[c].raise = '0;
      end
      begin
        repeat (700) begin
          if ($urandom_range(0, 2) == 0) idle($urandom_range(1, 6));
          write_reg(addr_of("EVQ_POP"), 32'h1);
        end
      end
    join
    idle(4);
  endtask

  task automatic run_evq_burst();
    logic [31:0] data;
    reset_block();
    t = 64'h0000_0001_FFFF_0000;
    run_t = 1;
    idle(1);
    check_evq("empty after reset");

    // an event raised in cycle n is in the FIFO from n + 3, so EVQ_NOT_EMPTY
    // raises the interrupt from n + 4
    write_reg(addr_of("EVT_ENABLE"), 32'h0000_0080);
    raise_burst(random_mask(2));
    @(negedge clk);
    check(!irq, "interrupt in cycle n + 2");
    @(negedge clk);
    check(!irq, "interrupt in cycle n + 3");
    @(negedge clk);
    check(irq, "no interrupt in cycle n + 4");
    write_reg(addr_of("EVT_ENABLE"), 32'h0);
    drain_evq("latency");

    // all codes in one cycle, in code order with one stamp
    raise_burst('1);
    idle(4);
    check(evq_model.size() == EV_CODES, "model took the burst");
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[7] === 1'b1, "EVQ_NOT_EMPTY with entries");
    drain_evq("burst of every code");
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[7] === 1'b0, "EVQ_NOT_EMPTY after draining");

    // consecutive bursts keep their order across cycles
    raise_burst(random_mask(5));
    raise_burst(random_mask(9));
    raise_burst(random_mask(1));
    raise_burst(random_mask(14));
    idle(4);
    check(evq_model.size() == 29, "model took four bursts");
    drain_evq("consecutive bursts");

    // two full bursts back to back: the second finds room for 12 of its 20
    raise_burst('1);
    raise_burst('1);
    idle(4);
    check(evq_drop_model == 2 * EV_CODES - EVQ_SLOTS, "model dropped the end of the second burst");
    check_evq("two full bursts");
    read_reg(addr_of("ERR_STATUS"), data);
    check(data[15] === 1'b1, "EVQ_OVERFLOW after a drop");
    drain_evq("two full bursts");
    check(evq_model.size() == 0, "drained");
  endtask

  task automatic run_evq_full();
    logic [31:0] data;
    longint unsigned drops;
    reset_block();
    t = 64'h0000_0000_0001_0000;
    run_t = 1;
    idle(1);

    // fill to exactly 32, then three more are dropped
    raise_burst(random_mask(16));
    raise_burst(random_mask(16));
    idle(4);
    check_evq("full");
    read_reg(addr_of("EVQ_STATUS"), data);
    check(data === 32'h0000_0220, $sformatf("EVQ_STATUS %08h when full", data));
    read_reg(addr_of("ERR_STATUS"), data);
    check(data[15] === 1'b0, "EVQ_OVERFLOW before any drop");
    raise_burst(random_mask(3));
    idle(4);
    check(evq_drop_model == 3, "model dropped three");
    check_evq("full with three dropped");
    read_reg(addr_of("ERR_STATUS"), data);
    check(data[15] === 1'b1, "EVQ_OVERFLOW after dropping");

    // full FIFO, burst written in the cycle of a pop: the burst is dropped
    drops = evq_drop_model;
    raise_burst(random_mask(4));
    write_reg(addr_of("EVQ_POP"), 32'h1);
    idle(4);
    check(evq_drop_model == drops + 4, "burst in the pop cycle not dropped by the model");
    expect_reg("EVQ_STATUS", 32'h0000_001F);
    expect_reg("EVQ_DROP_COUNT", 32'(drops + 4));
    check_evq("pop and burst on a full FIFO");

    // not full: pop and push in one cycle, count grows by the burst minus one
    write_reg(addr_of("EVQ_POP"), 32'h1);
    write_reg(addr_of("EVQ_POP"), 32'h1);
    write_reg(addr_of("EVQ_POP"), 32'h1);
    idle(1);
    expect_reg("EVQ_STATUS", 32'h0000_001C);
    raise_burst(random_mask(2));
    write_reg(addr_of("EVQ_POP"), 32'h1);
    idle(4);
    expect_reg("EVQ_STATUS", 32'h0000_001D);
    check_evq("pop and push in one cycle");

    // room is judged per burst: 29 held, a burst of all codes writes 3
    drops = evq_drop_model;
    raise_burst('1);
    idle(4);
    check(evq_drop_model == drops + EV_CODES - 3, "partial burst in the model");
    expect_reg("EVQ_DROP_COUNT", 32'(drops + EV_CODES - 3));
    drain_evq("partial burst");

    // pop of an empty FIFO
    write_reg(addr_of("EVQ_POP"), 32'h1);
    write_reg(addr_of("EVQ_POP"), 32'h1, 4'hE);
    idle(1);
    check_evq("pop of an empty FIFO");

    // pop of an empty FIFO while a burst enters: nothing is removed
    raise_burst(random_mask(2));
    write_reg(addr_of("EVQ_POP"), 32'h1);
    idle(4);
    expect_reg("EVQ_STATUS", 32'h0000_0002);
    drain_evq("pop of empty with a burst entering");

    // a pop with its strobe off removes nothing
    raise_burst(random_mask(1));
    idle(4);
    write_reg(addr_of("EVQ_POP"), 32'h1, 4'hE);
    expect_reg("EVQ_STATUS", 32'h0000_0001);
    drain_evq("strobe-less pop");
  endtask

  task automatic run_evq_random();
    reset_block();
    t = 64'hFFFF_FFFF_FFF0_0000;
    run_t = 1;
    idle(1);
    write_reg(addr_of("EVQ_LEVEL"), 32'd20);
    random_traffic(1);
    check(evq_pops > 100 && evq_drop_model > 0, $sformatf(
          "random traffic reached %0d pops and %0d drops", evq_pops, evq_drop_model));
    drain_evq("random traffic");
  endtask

  task automatic run_evq_reset();
    logic [31:0] data;
    reset_block();
    t = 64'h0000_0100_0000_0000;
    run_t = 1;
    idle(1);
    write_reg(addr_of("EVQ_LEVEL"), 32'd3);

    // datapath reset keeps the entries and takes new ones
    raise_burst(random_mask(6));
    idle(4);
    write_reg(addr_of("CTRL"), 32'h3);
    check_evq("entering the datapath reset");
    raise_burst(random_mask(4));
    idle(4);
    check_evq("events during the datapath reset");
    expect_reg("EVQ_LEVEL", 32'd3);
    write_reg(addr_of("CTRL"), 32'h1);
    write_reg(addr_of("EVQ_POP"), 32'h1);
    check_evq("pop as the first access after the datapath reset");

    // block reset with entries queued and events in flight
    raise_burst('1);
    raise_burst(random_mask(3));
    rst_n = 1'b0;
    quiet_inputs();
    t = 64'h0000_0200_0000_0000;
    run_t = 1;
    idle(3);
    rst_n = 1'b1;
    read_reg(addr_of("EVQ_STATUS"), data);
    check(data === 32'h0000_0100, $sformatf("EVQ_STATUS %08h in the first access after reset", data
          ));
    expect_reg("EVQ_DROP_COUNT", 32'h0);
    expect_reg("EVQ_CODE", 32'h0);
    expect_reg("EVQ_LEVEL", 32'h0);
    expect_reg("EVT_STATUS", 32'h0);
    expect_reg("ERR_STATUS", 32'h0);
    raise_burst(random_mask(2));
    idle(4);
    drain_evq("after the block reset");

    // events raised in the cycle the reset ends are kept
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    raise_burst(random_mask(3));
    idle(4);
    drain_evq("raised in the first cycle after reset");
  endtask

  // METRICS MODEL
  typedef struct {
    logic [15:0] frame;
    logic [63:0] arrival;
    logic [31:0] cfo;
    logic [31:0] ppow;
    logic [31:0] nvar;
    logic [31:0] evm_err;
    logic [31:0] evm_ref;
    logic [31:0] drop;
    logic [31:0] gap;
    logic [31:0] first_path;
    logic [31:0] last_tap;
    logic [31:0] kept_power;
    logic [31:0] profile;
  } metric_set_t;

  localparam int METRIC_WORDS = 13;

  string metric_names[METRIC_WORDS] = '{
      "MET_ARRIVAL_LO",
      "MET_ARRIVAL_HI",
      "MET_CFO",
      "MET_PPOW",
      "MET_NVAR",
      "MET_EVM_ERR",
      "MET_EVM_REF",
      "MET_DROP_COUNT",
      "MET_GAP_COUNT",
      "MET_FIRST_PATH",
      "MET_LAST_TAP",
      "MET_KEPT_POWER",
      "MET_PROFILE"
  };

  function automatic logic [31:0] metric_word(metric_set_t set, int index);
    case (index)
      0: return set.arrival[31:0];
      1: return set.arrival[63:32];
      2: return set.cfo;
      3: return set.ppow;
      4: return set.nvar;
      5: return set.evm_err;
      6: return set.evm_ref;
      7: return set.drop;
      8: return set.gap;
      9: return set.first_path;
      10: return set.last_tap;
      11: return set.kept_power;
      default: return set.profile;
    endcase
  endfunction

  // Decision on one axis from the constellation definition
  function automatic longint decide_axis(int x, int modulation);
    real unit;
    int half;
    int index;
    longint level;
    unit = 4096.0 /
        $sqrt(real'(modulation == 0 ? 2 : modulation == 1 ? 10 : modulation == 2 ? 42 : 170));
    half = 1 << modulation;
    index = 0;
    for (int j = 1; j < half; j++) begin
      if ((x < 0 ? -x : x) >= longint'(2.0 * j * unit)) index = j;
    end
    level = longint'((2.0 * index + 1.0) * unit);
    return (x < 0) ? -level : level;
  endfunction

  function automatic longint clip16(longint value);
    if (value > 32767) return 32767;
    if (value < -32767) return -32767;
    return value;
  endfunction

  // Stimulus state of the frame being driven
  longint unsigned frame_error_sum;
  longint unsigned frame_ref_sum;
  longint unsigned nvar_sum;
  longint unsigned ppow_sum;
  int data_sets;
  tstamp_t frame_commit_t[2];
  logic signed [15:0] frame_preamble_timing;
  prof_result_t frame_result[2];  // result given for a frame, valid low when none
  fcw_t frame_ephem[2];
  fcw_t frame_corr[2];
  int frame_modulation[2];
  logic [31:0] drop_at_open;
  logic [31:0] gap_at_open;
  int metric_ready_count;

  always @(posedge clk)
    if (rst_n === 1'b1 && met_ready_probe[test_chain] === 1'b1)
      metric_ready_count++;

  function automatic metric_set_t expected_set(logic [15:0] frame);
    metric_set_t set;
    longint cfo_total;
    prof_result_t result;
    result         = frame_result[frame[0]];
    set.frame      = frame;
    set.arrival    = '0;
    set.first_path = '0;
    set.last_tap   = '0;
    set.kept_power = '0;
    set.profile    = '0;
    if (result.valid && (result.frame == frame)) begin
      set.profile = {22'd0, result.outside, result.found, result.count};
      if (result.found) begin
        set.arrival = frame_commit_t[frame[0]] + 64'(longint'(result.offset));
        set.first_path = result.first_path;
        set.last_tap = result.last_tap;
        set.kept_power = result.kept_power;
      end
    end
    cfo_total = longint'(frame_ephem[frame[0]]) + longint'(frame_corr[frame[0]]);
    cfo_total = cfo_total >>> 8;
    if (cfo_total > 64'sh7FFF_FFFF) cfo_total = 64'sh7FFF_FFFF;
    if (cfo_total < -64'sh8000_0000) cfo_total = -64'sh8000_0000;
    set.cfo = 32'(cfo_total);
    set.ppow = (data_sets == 0) ? 0 : 32'(ppow_sum / data_sets);
    set.nvar = (data_sets == 0) ? 0 : 32'(nvar_sum / data_sets);
    set.evm_err = ((frame_error_sum >> 12) > 64'hFFFF_FFFF) ? '1 : 32'(frame_error_sum >> 12);
    set.evm_ref = ((frame_ref_sum >> 12) > 64'hFFFF_FFFF) ? '1 : 32'(frame_ref_sum >> 12);
    set.drop = llr_drop_count - drop_at_open;
    set.gap = in_gap_count - gap_at_open;
    return set;
  endfunction

  // Commit of a frame with its receive time and the next preamble's prediction, as the resampler gives them
  task automatic commit_frame(logic [15:0] frame, int modulation, bit fixed_low = 0,
                              logic [31:0] commit_low = '0);
    logic [31:0] cfg0;
    cfg0 = 32'h0001_0000 | 32'(modulation);
    write_reg(addr_of("FRAME_CFG0"), cfg0);
    frame_commit_t[frame[0]] = {$urandom, fixed_low ? commit_low : $urandom};
    frame_ephem[frame[0]] = 48'($signed({$urandom, $urandom}) >>> $urandom_range(22, 28));
    frame_corr[frame[0]] = 48'($signed({$urandom, $urandom}) >>> 28);
    frame_modulation[frame[0]] = modulation;
    preamble_t = {$urandom, $urandom};
    commit_t = frame_commit_t[frame[0]];
    fcw_ephem = frame_ephem[frame[0]];
    loop_status.freq_corr = frame_corr[frame[0]];
    pulse_commit(frame[0]);
    preamble_t = {$urandom, $urandom};
    commit_t = {$urandom, $urandom};
    fcw_ephem = {$urandom, $urandom};
    loop_status.freq_corr = {$urandom, $urandom};
  endtask

  task automatic send_disc(logic [15:0] frame, logic [6:0] symbol, bit preamble,
                           logic signed [15:0] timing, logic [31:0] nvar, logic [31:0] power);
    disc = '0;
    disc.valid = 1'b1;
    disc.preamble = preamble;
    disc.tag.frame = frame;
    disc.tag.frame_gen = frame[0];
    disc.tag.symbol = symbol;
    disc.cpe = 16'($urandom);
    disc.timing = timing;
    disc.nvar = nvar;
    disc.pilot_power = power;
    @(negedge clk);
    disc = '0;
  endtask

  // Preamble timing of a frame, the range ends included
  function automatic logic signed [15:0] open_timing();
    case ($urandom_range(
        0, 5
    ))
      0: return 16'sh8000;
      1: return 16'sh7FFF;
      2: return 16'sd0;
      default: return 16'($urandom);
    endcase
  endfunction

  // Opens frame f with its preamble set and starts the model sums
  task automatic open_frame(logic [15:0] frame);
    frame_preamble_timing = open_timing();
    send_disc(frame, 7'd0, 1'b1, frame_preamble_timing, $urandom, $urandom);
    drop_at_open = llr_drop_count;
    gap_at_open = in_gap_count;
    frame_error_sum = 0;
    frame_ref_sum = 0;
    nvar_sum = 0;
    ppow_sum = 0;
    data_sets = 0;
  endtask

  function automatic logic signed [15:0] obs_component(int modulation);
    int  pick;
    real unit;
    pick = $urandom_range(0, 9);
    unit = 4096.0 /
        $sqrt(real'(modulation == 0 ? 2 : modulation == 1 ? 10 : modulation == 2 ? 42 : 170));
    case (pick)
      0: return 16'sd32767;
      1: return -16'sd32767;
      2: return 16'sd0;
      3: return 16'(longint'(2.0 * $urandom_range(1, 7) * unit));  // on a threshold
      4: return -16'(longint'(2.0 * $urandom_range(1, 7) * unit));
      default: return 16'($signed($urandom_range(0, 12000)) - 6000);
    endcase
  endfunction

  // Data symbols of the open frame: sets, traced bins and counter steps
  task automatic frame_body(logic [15:0] frame, int symbols, int bin_count);
    longint xi;
    longint xq;
    longint di;
    longint dq;
    longint ei;
    longint eq;
    int modulation;
    modulation = frame_modulation[frame[0]];
    for (int s = 1; s <= symbols; s++) begin
      logic signed [15:0] timing;
      logic [31:0] nvar;
      logic [31:0] power;
      timing = 16'($urandom);
      nvar   = (s % 3 == 0) ? 32'hFFFF_FFF0 : $urandom;
      power  = $urandom;
      send_disc(frame, 7'(s), 1'b0, timing, nvar, power);
      nvar_sum += nvar;
      ppow_sum += power;
      data_sets++;
      for (int b = 0; b < bin_count; b++) begin
        obs = '0;
        obs.valid = 1'b1;
        obs.chain = chain_t'(test_chain);
        obs.tag.frame = frame;
        obs.tag.frame_gen = frame[0];
        obs.tag.symbol = 7'(s);
        obs.bin = 12'(b);
        obs.data.i = obs_component(modulation);
        obs.data.q = obs_component(modulation);
        xi = longint'(obs.data.i);
        xq = longint'(obs.data.q);
        di = decide_axis(int'(xi), modulation);
        dq = decide_axis(int'(xq), modulation);
        ei = clip16(xi - di);
        eq = clip16(xq - dq);
        frame_error_sum += 64'(ei * ei + eq * eq);
        frame_ref_sum += 64'(di * di + dq * dq);
        @(negedge clk);
        if ($urandom_range(0, 3) == 0) begin
          obs = '0;
          idle($urandom_range(1, 3));
        end
      end
      obs = '0;
      // a bin of another frame is not counted
      obs.valid = 1'b1;
      obs.chain = chain_t'(test_chain);
      obs.tag.frame = frame + 16'd7;
      obs.data = 32'h4000_4000;
      @(negedge clk);
      // nor one of the same frame number from another chain
      for (int c = 0; c < int'(RX_CHAINS); c++) begin
        if (c == test_chain) continue;
        obs.chain = chain_t'(c);
        obs.tag.frame = frame;
        obs.tag.frame_gen = frame[0];
        obs.tag.symbol = 7'(s);
        @(negedge clk);
      end
      obs = '0;
      llr_drop_count += 32'($urandom_range(0, 2));
      in_gap_count += 32'($urandom_range(0, 5));
      idle($urandom_range(0, 4));
    end
  endtask

  task automatic expect_metrics(metric_set_t set, string what);
    logic [31:0] data;
    read_reg(addr_of("MET_FRAME"), data);
    check(data === {1'b1, 15'd0, set.frame}, $sformatf(
          "%s: MET_FRAME %08h, expected frame %0d", what, data, set.frame));
    for (int i = 0; i < METRIC_WORDS; i++) begin
      read_reg(addr_of(metric_names[i]), data);
      check(data === metric_word(set, i), $sformatf(
            "%s: %s %08h, expected %08h", what, metric_names[i], data, metric_word(set, i)));
    end
  endtask

  // Profile result of a frame with random fields
  function automatic prof_result_t make_result(logic [15:0] frame, bit found);
    prof_result_t result;
    result            = '0;
    result.valid      = 1'b1;
    result.frame      = frame;
    result.found      = found;
    result.outside    = found && ($urandom_range(0, 3) == 0);
    result.count      = 8'($urandom_range(0, 31));
    result.backoff    = 9'd32;
    result.first_path = $urandom;
    result.last_tap   = $urandom;
    result.kept_power = $urandom;
    result.offset     = $urandom;
    return result;
  endfunction

  task automatic send_result(prof_result_t result);
    prof = result;
    @(negedge clk);
    prof = '0;
  endtask

  // Commit of the next frame, its preamble closing the frame, and the
  // closed frame's profile result before or after the close
  task automatic close_frame(logic [15:0] frame, int modulation, output metric_set_t set);
    bit result_first;
    int ready_before;
    commit_frame(frame + 1'b1, modulation);
    frame_result[frame[0]] = make_result(frame, $urandom_range(0, 5) != 0);
    set = expected_set(frame);
    result_first = $urandom_range(0, 1);
    if (result_first) send_result(frame_result[frame[0]]);
    ready_before = metric_ready_count;
    open_frame(frame + 1'b1);
    idle(60);
    if (!result_first) begin
      check(metric_ready_count == ready_before, "set latched before its profile result");
      send_result(frame_result[frame[0]]);
      idle(6);
    end
    check(metric_ready_count == ready_before + 1, "one METRICS_READY per frame");
  endtask

  // Frame f closed by the commit and preamble of f + 1 before its own profile
  // result arrives, so no set may latch yet. A stray result of another frame
  // goes in just before the close when its valid bit is set.
  task automatic close_pending(logic [15:0] frame, prof_result_t result, prof_result_t stray,
                               string what, output metric_set_t set, output int ready_before);
    frame_body(frame, 2, 3);
    commit_frame(frame + 1'b1, 0);
    frame_result[frame[0]] = result;
    set = expected_set(frame);
    ready_before = metric_ready_count;
    if (stray.valid) send_result(stray);
    open_frame(frame + 1'b1);
    idle(60);
    check(metric_ready_count == ready_before, what);
  endtask

  task automatic run_metrics();
    metric_set_t set_a;
    metric_set_t set_b;
    metric_set_t set_c;
    logic [31:0] data;
    int ready_before;
    reset_block();
    t = 64'h0000_0050_0000_0000;
    run_t = 1;
    idle(1);
    expect_reg("MET_FRAME", 32'h0);
    write_reg(addr_of("CTRL"), 32'h1);

    // one frame per modulation across the frame-number wrap, each latched with its result
    commit_frame(16'hFFFD, 0);
    open_frame(16'hFFFD);
    for (int modulation = 0; modulation < 4; modulation++) begin
      logic [15:0] frame;
      frame = 16'(16'hFFFD + modulation);
      frame_body(frame, 6, 40);
      close_frame(frame, (modulation + 1) % 4, set_a);
      expect_metrics(set_a, $sformatf("modulation %0d", modulation));
    end

    // a frame with no data-symbol set gives zero means
    close_frame(16'd1, 3, set_a);
    expect_metrics(set_a, "frame without data symbols");

    // read bank: half the set before a frame end, the rest after it
    frame_body(16'd2, 5, 30);
    close_frame(16'd2, 1, set_b);
    read_reg(addr_of("MET_FRAME"), data);
    check(data === {1'b1, 15'd0, 16'd2}, "MET_FRAME of the first set");
    for (int i = 0; i < 4; i++) begin
      read_reg(addr_of(metric_names[i]), data);
      check(data === metric_word(set_b, i), $sformatf("before the frame end: %s", metric_names[i]));
    end
    frame_body(16'd3, 4, 25);
    close_frame(16'd3, 2, set_c);
    for (int i = 4; i < METRIC_WORDS; i++) begin
      read_reg(addr_of(metric_names[i]), data);
      check(data === metric_word(set_b, i), $sformatf(
            "after the frame end: %s %08h, expected the held %08h",
            metric_names[i],
            data,
            metric_word(
                set_b, i
            )
            ));
    end
    expect_metrics(set_c, "next MET_FRAME read");

    // the datapath reset drops the open frame without a set
    frame_body(16'd4, 3, 10);
    ready_before = metric_ready_count;
    write_reg(addr_of("CTRL"), 32'h3);
    write_reg(addr_of("CTRL"), 32'h1);
    commit_frame(16'd5, 0);
    open_frame(16'd5);
    idle(60);
    check(metric_ready_count == ready_before, "a set latched for the frame cut by the reset");
    expect_metrics(set_c, "after the datapath reset");
    frame_body(16'd5, 2, 12);
    close_frame(16'd5, 0, set_a);
    expect_metrics(set_a, "first frame after the datapath reset");

    // disabling the chain drops the open frame too
    frame_body(16'd6, 2, 5);
    write_reg(addr_of("CTRL"), 32'h0);
    write_reg(addr_of("CTRL"), 32'h1);
    commit_frame(16'd7, 0);
    open_frame(16'd7);
    idle(60);
    expect_metrics(set_a, "after a disable");

    // a data-symbol set of another frame closes the open frame and opens its own
    frame_body(16'd7, 2, 6);
    commit_frame(16'd8, 2);
    frame_result[1] = make_result(16'd7, 1);
    send_result(frame_result[1]);
    set_a = expected_set(16'd7);
    drop_at_open = llr_drop_count;
    gap_at_open = in_gap_count;
    frame_error_sum = 0;
    frame_ref_sum = 0;
    nvar_sum = 0;
    ppow_sum = 0;
    data_sets = 0;
    frame_preamble_timing = '0;
    frame_body(16'd8, 3, 10);
    expect_metrics(set_a, "frame closed by a data-symbol set");
    close_frame(16'd8, 0, set_b);
    expect_metrics(set_b, "frame opened by a data-symbol set");

    // arrival carries: commit time low half near the wrap, offsets of both signs
    for (int pass = 0; pass < 5; pass++) begin
      logic [15:0] frame;
      frame = 16'(9 + pass);
      frame_body(frame, 1, 2);
      commit_frame(frame + 1'b1, 0, 1, (pass == 3) ? 32'h0000_1000 : 32'hFFFF_0000 | 32'(pass));
      frame_result[frame[0]] = make_result(frame, 1);
      frame_result[frame[0]].offset = (pass % 2 == 0) ? 32'sh0001_8000 : -32'sh0002_4000;
      set_a = expected_set(frame);
      send_result(frame_result[frame[0]]);
      open_frame(frame + 1'b1);
      idle(60);
      expect_metrics(set_a, $sformatf("arrival carry %0d", pass));
    end

    // a frame without a kept tap reports its count and no arrival
    frame_body(16'd14, 2, 3);
    commit_frame(16'd15, 0);
    frame_result[0] = make_result(16'd14, 0);
    frame_result[0].count = 8'd17;
    set_a = expected_set(16'd14);
    check(set_a.profile == 32'd17 && set_a.arrival == '0, "model of a frame without a kept tap");
    send_result(frame_result[0]);
    open_frame(16'd15);
    idle(60);
    expect_metrics(set_a, "no kept tap");

    // a result for another frame is kept aside, the right one latches
    close_pending(16'd15, make_result(16'd15, 1), make_result(16'd21, 1),
                  "latched with another frame's result", set_a, ready_before);
    send_result(frame_result[1]);
    idle(6);
    check(metric_ready_count == ready_before + 1, "not latched with its own result");
    expect_metrics(set_a, "result of another frame first");

    // no result by the next close: latched without it at that close
    close_pending(16'd16, '0, '0, "latched with no result", set_a, ready_before);
    frame_body(16'd17, 2, 3);
    commit_frame(16'd18, 0);
    frame_result[1] = make_result(16'd17, 1);
    set_b = expected_set(16'd17);
    send_result(frame_result[1]);
    ready_before = metric_ready_count;
    open_frame(16'd18);
    idle(1);
    check(metric_ready_count == ready_before + 1, "held set not latched at the next close");
    expect_metrics(set_a, "set without a result");
    idle(60);
    check(metric_ready_count == ready_before + 2, "next set not latched with its early result");
    expect_metrics(set_b, "set after one without a result");

    // a held set goes out without its result when the chain stops
    close_pending(16'd18, '0, '0, "latched with no result before the reset", set_a, ready_before);
    write_reg(addr_of("CTRL"), 32'h3);
    idle(4);
    check(metric_ready_count == ready_before + 1, "held set not latched at the datapath reset");
    expect_metrics(set_a, "held set at the datapath reset");
    send_result(make_result(16'd18, 1));
    idle(10);
    check(metric_ready_count == ready_before + 1, "late result latched a second set");
    write_reg(addr_of("CTRL"), 32'h1);

    // METRICS_READY sticky bit and a block reset
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[6] === 1'b1, "METRICS_READY set");
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    expect_reg("MET_FRAME", 32'h0);
    expect_reg("MET_ARRIVAL_LO", 32'h0);
    expect_reg("MET_PROFILE", 32'h0);
  endtask

  // CASE: INTERRUPT SOURCES
  logic [15:0] frame_counter;

  // Raises one source: an event code, the FIFO overflow, a metric latch or a FIFO level
  task automatic raise_source(string source);
    case (source)
      "SW_REJECTED": raise_burst(EV_CODES'(1) << (8'h0A - 1));
      "ACQ_FAIL": raise_burst(EV_CODES'(1) << (8'h0D - 1));
      "LOCK_LOST": raise_burst(EV_CODES'(1) << (8'h0E - 1));
      "HOLDOVER_TIMEOUT": raise_burst(EV_CODES'(1) << (8'h0F - 1));
      "SW_APPLIED": raise_burst(EV_CODES'(1) << (8'h09 - 1));
      "ACQ_DONE": raise_burst(EV_CODES'(1) << (8'h0C - 1));
      "EVQ_OVERFLOW": begin
        raise_burst('1);
        raise_burst('1);
      end
      "METRICS_READY": begin
        open_frame(frame_counter);
        send_result(make_result(frame_counter, 1));
        frame_counter++;
        open_frame(frame_counter);
        idle(60);
      end
      default: raise_burst(random_mask(1));
    endcase
    idle(6);
  endtask

  task automatic empty_fifo();
    logic [31:0] data;
    repeat (40) write_reg(addr_of("EVQ_POP"), 32'h1);
    read_reg(addr_of("EVQ_STATUS"), data);
    check(data === 32'h0000_0100, "FIFO empty between sources");
  endtask

  task automatic run_irq();
    string err_sources[5] = '{
        "SW_REJECTED",
        "ACQ_FAIL",
        "LOCK_LOST",
        "HOLDOVER_TIMEOUT",
        "EVQ_OVERFLOW"
    };
    int err_bits[5] = '{11, 12, 13, 14, 15};
    string evt_sources[3] = '{"SW_APPLIED", "ACQ_DONE", "METRICS_READY"};
    int evt_bits[3] = '{4, 5, 6};
    logic [31:0] data;
    logic [31:0] bit_mask;
    string status;
    string enable;
    string source;
    reset_block();
    t = 64'h0000_0010_0000_0000;
    run_t = 1;
    frame_counter = 16'd100;
    idle(1);
    write_reg(addr_of("CTRL"), 32'h1);

    // sticky sources: raised, masked, enabled, cleared and raised again
    for (int k = 0; k < 8; k++) begin
      if (k < 5) begin
        source   = err_sources[k];
        bit_mask = 32'd1 << err_bits[k];
        status   = "ERR_STATUS";
        enable   = "ERR_ENABLE";
      end else begin
        source   = evt_sources[k-5];
        bit_mask = 32'd1 << evt_bits[k-5];
        status   = "EVT_STATUS";
        enable   = "EVT_ENABLE";
      end
      write_reg(addr_of("ERR_STATUS"), '1);
      write_reg(addr_of("EVT_STATUS"), '1);
      raise_source(source);
      read_reg(addr_of(status), data);
      check((data & bit_mask) != 0, {source, " not set"});
      check(!irq, {source, ": interrupt while masked"});
      write_reg(addr_of(enable), bit_mask);
      @(negedge clk);
      check(irq, {source, ": no interrupt once enabled"});
      write_reg(addr_of(enable), 32'h0);
      @(negedge clk);
      check(!irq, {source, ": interrupt after masking"});
      write_reg(addr_of(enable), bit_mask);
      write_reg(addr_of(status), bit_mask);
      read_reg(addr_of(status), data);
      check((data & bit_mask) == 0, {source, " not cleared"});
      check(!irq, {source, ": interrupt after clearing"});
      raise_source(source);
      read_reg(addr_of(status), data);
      check((data & bit_mask) != 0 && irq, {source, " not raised again"});
      write_reg(addr_of(enable), 32'h0);
      empty_fifo();
    end

    // set timing: two cycles after the raise, interrupt one cycle later
    write_reg(addr_of("ERR_STATUS"), '1);
    write_reg(addr_of("ERR_ENABLE"), 32'h0000_1000);
    events.raise = EV_CODES'(1) << (8'h0D - 1);
    @(negedge clk);
    events.raise = '0;
    check(err_probe[test_chain][12] === 1'b0, "ACQ_FAIL set one cycle after the raise");
    @(negedge clk);
    check(err_probe[test_chain][12] === 1'b1 && !irq,
          "ACQ_FAIL not set two cycles after the raise");
    @(negedge clk);
    check(irq, "interrupt not one cycle after the bit");
    write_reg(addr_of("ERR_ENABLE"), 32'h0);
    write_reg(addr_of("ERR_STATUS"), '1);
    empty_fifo();

    // EVQ_NOT_EMPTY follows the FIFO and cannot be cleared
    write_reg(addr_of("EVT_STATUS"), '1);
    write_reg(addr_of("EVT_ENABLE"), 32'h0000_0080);
    check(!irq, "EVQ_NOT_EMPTY interrupt on an empty FIFO");
    raise_source("any");
    check(irq, "EVQ_NOT_EMPTY interrupt with an entry");
    write_reg(addr_of("EVT_STATUS"), 32'h0000_0080);
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[7] === 1'b1 && irq, "EVQ_NOT_EMPTY cleared by a write");
    write_reg(addr_of("EVT_ENABLE"), 32'h0);
    @(negedge clk);
    check(!irq, "EVQ_NOT_EMPTY masked");
    write_reg(addr_of("EVT_ENABLE"), 32'h0000_0080);
    write_reg(addr_of("EVQ_POP"), 32'h1);
    @(negedge clk);
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[7] === 1'b0 && !irq, "EVQ_NOT_EMPTY after the last pop");
    raise_source("any");
    check(irq, "EVQ_NOT_EMPTY raised again");
    empty_fifo();
    write_reg(addr_of("EVT_ENABLE"), 32'h0);

    // EVQ_LEVEL: COUNT at least the level, off at level zero
    write_reg(addr_of("EVT_ENABLE"), 32'h0000_0100);
    raise_burst(random_mask(3));
    idle(6);
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[8] === 1'b0 && !irq, "EVQ_LEVEL with level zero");
    write_reg(addr_of("EVQ_LEVEL"), 32'd4);
    idle(1);
    check(!irq, "EVQ_LEVEL below the level");
    raise_source("any");
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[8] === 1'b1 && irq, "EVQ_LEVEL at the level");
    write_reg(addr_of("EVT_STATUS"), 32'h0000_0100);
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[8] === 1'b1 && irq, "EVQ_LEVEL cleared by a write");
    write_reg(addr_of("EVT_ENABLE"), 32'h0);
    @(negedge clk);
    check(!irq, "EVQ_LEVEL masked");
    write_reg(addr_of("EVT_ENABLE"), 32'h0000_0100);
    write_reg(addr_of("EVQ_POP"), 32'h1);
    @(negedge clk);
    check(!irq, "EVQ_LEVEL after a pop below the level");
    raise_source("any");
    check(irq, "EVQ_LEVEL raised again");
    write_reg(addr_of("EVQ_LEVEL"), 32'd33);
    read_reg(addr_of("EVT_STATUS"), data);
    check(data[8] === 1'b0, "EVQ_LEVEL above any count");
  endtask

  // CASE: TWO WINDOWS AND THE COMMON BLOCK AGAINST THE MODEL
  // Expected read of a counter or status input of a chain: the scalar input
  // of the chain under test, the background of the other
  function automatic bit known_input(string name, int window, output logic [31:0] value);
    string names[$] = '{
        "IN_GAP_COUNT",
        "IN_DROP_COUNT",
        "IN_FULLSCALE_COUNT",
        "DEROT_SAT_COUNT",
        "RS_SKIP_COUNT",
        "RS_OMIT_COUNT",
        "RS_ANCHOR_COUNT",
        "RS_WINDOW_ERROR_COUNT",
        "FFT_SAT_COUNT",
        "FFT_DISCARD_COUNT",
        "CH_OVERRUN_COUNT",
        "LLR_DROP_COUNT",
        "LLR_SYMBOL_COUNT",
        "SEL_CUT_COUNT",
        "SEL_REFUSED_COUNT",
        "SEL_PASSED_COUNT",
        "ACQ_FAIL_COUNT",
        "LOCK_LOST_COUNT"
    };
    int index[$] = '{1, 2, 3, 4, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22};
    count_t own[$];
    own = '{
        in_gap_count,
        in_drop_count,
        in_fullscale_count,
        derot_sat_count,
        rs_skip_count,
        rs_omit_count,
        rs_anchor_count,
        rs_window_error_count,
        fft_sat_count,
        fft_discard_count,
        ch_overrun_count,
        llr_drop_count,
        llr_symbol_count,
        sel_cut_count,
        sel_refused_count,
        sel_passed_count,
        acq_status.fail_count,
        loop_status.lock_lost_count
    };
    foreach (names[i]) begin
      if (names[i] == name) begin
        value = (window == test_chain) ? own[i] : background(window, index[i]);
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic run_dual_map();
    logic [31:0] shadow[WINDOWS][int];
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] strobe_mask;
    logic [3:0] strb;
    int index;
    int window;
    int reads;
    reset_block();
    idle(1);

    // the chain under test's counters take values of their own
    in_gap_count = 32'h0000_1111;
    in_drop_count = 32'h0000_2222;
    in_fullscale_count = 32'h0000_3333;
    derot_sat_count = 32'h0000_4444;
    rs_skip_count = 32'h0000_5555;
    fft_sat_count = 32'h0000_6666;
    llr_drop_count = 32'h0000_7777;
    llr_symbol_count = 32'h0000_8888;
    sel_cut_count = 32'h0000_9999;
    sel_refused_count = 32'h0000_AAAA;
    sel_passed_count = 32'h0000_BBBB;
    acq_status.fail_count = 32'h0000_CCCC;
    loop_status.lock_lost_count = 32'h0000_DDDD;

    // reset values of both windows and of the common block, read once
    for (window = 0; window < int'(RX_CHAINS); window++) begin
      foreach (model[i]) begin
        if (window > 0 && model[i].common) continue;
        if (model[i].access == ACC_RW) shadow[window][i] = reset_of(i, window);
        // STATUS of the other chain shows its background inputs
        if (model[i].access != ACC_RW && model[i].name != "ID"
            && !(model[i].name == "STATUS" && window == test_chain))
          continue;
        read_reg(addr_in(model[i].name, window), data);
        check(data === reset_of(i, window), $sformatf(
              "%s of window %0d reset %08h, expected %08h",
              model[i].name,
              window,
              data,
              reset_of(
                  i, window
              )
              ));
      end
    end

    // every common offset is unmapped in window 1, and a refused write leaves
    // the common register as it was
    foreach (model[i]) begin
      if (!model[i].common) continue;
      read_reg(addr_in(model[i].name, 1), data, 1);
      check(data === 0, $sformatf("%s in window 1 read %08h", model[i].name, data));
      write_reg(addr_in(model[i].name, 1), 32'hFFFF_FFFF, 4'hF, 1);
      if (model[i].access == ACC_RW) begin
        read_reg(addr_in(model[i].name, 0), data);
        check(data === shadow[0][i], $sformatf(
              "%s changed by a write to its offset in window 1", model[i].name));
      end
    end

    // the windows of absent chains
    for (window = int'(RX_CHAINS); window < WINDOWS; window++) begin
      repeat (6) begin
        index = $urandom_range(0, model.size() - 1);
        read_reg(addr_in(model[index].name, window), data, 1);
        write_reg(addr_in(model[index].name, window), $urandom, 4'hF, 1);
      end
    end

    // Every register of both windows against the model, in two passes. The
    // windows take different random contents, so a write that reaches the
    // other window shows.
    reads = 0;
    for (int pass = 0; pass < 2; pass++) begin
      foreach (model[i]) begin
        for (window = 0; window < int'(RX_CHAINS); window++) begin
          if (window > 0 && model[i].common) continue;
          if (model[i].access == ACC_RW) begin
            value = $urandom;
            strb  = (pass == 0) ? 4'hF : 4'($urandom);
            // CTRL keeps its datapath reset clear, so the chain commands stay open
            if (model[i].name == "CTRL") value[1] = 1'b0;
            write_reg(addr_in(model[i].name, window), value, strb);
            strobe_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
            shadow[window][i] = (shadow[window][i] & ~(model[i].mask & strobe_mask))
                | (value & model[i].mask & strobe_mask);
          end else if (model[i].access == ACC_RO) begin
            write_reg(addr_in(model[i].name, window), $urandom, 4'hF, 1);
          end
        end
      end

      for (window = 0; window < int'(RX_CHAINS); window++) begin
        foreach (model[i]) begin
          if (window > 0 && model[i].common) continue;
          if (model[i].access == ACC_RW) expected = shadow[window][i];
          else if (model[i].access != ACC_RO || !known_input(model[i].name, window, expected))
            continue;
          read_reg(addr_in(model[i].name, window), data);
          reads++;
          check(data === expected, $sformatf(
                "%s of window %0d reads %08h in pass %0d, expected %08h",
                model[i].name,
                window,
                data,
                pass,
                expected
                ));
        end
      end
    end
    check(reads > 200, $sformatf("only %0d reads against the model", reads));

    // outputs of each chain follow its own window
    for (window = 0; window < int'(RX_CHAINS); window++) begin
      check(
          enable_bus[window] === shadow[window][by_name["CTRL"]][0]
            && acq_bypass_bus[window] === shadow[window][by_name["CTRL"]][2]
            && holdover_timeout_bus[window] === shadow[window][by_name["HOLDOVER_TIMEOUT"]][15:0]
            && prof_threshold_bus[window] === shadow[window][by_name["PROF_THRESHOLD"]][15:0]
            && acq_cfg_bus[window].window === shadow[window][by_name["ACQ_WINDOW"]][9:0],
          $sformatf("outputs of chain %0d differ from its window", window));
    end
  endtask

  // CASE: CHAIN PORTS OF EACH WINDOW
  // The same steps run on each window in turn, with the scalar ports standing
  // for that window's chain and the other chain on its background inputs.
  task automatic run_dual_window();
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] words[18];
    int other;
    frame_cfg_tab_t other_table;
    eph_seg_t other_segment;
    tstamp_t other_epoch;
    loop_cfg_t other_loops;
    acq_cfg_t other_acq;
    disc_t discriminator;
    metric_set_t metrics[2];
    reset_block();
    t = 64'h0000_0030_0000_0000;
    run_t = 1;
    idle(1);

    for (int window = 0; window < int'(RX_CHAINS); window++) begin
      test_chain = window;
      other = 1 - window;
      other_table = frame_cfg_bus[other];
      other_segment = eph_seg_bus[other];
      other_epoch = tx_epoch_bus[other];
      other_loops = loop_cfg_bus[other];
      other_acq = acq_cfg_bus[other];

      // frame table: follow while disabled, commit while running
      write_reg(addr_of("FRAME_CFG0"), 32'h0007_0013 + 32'(window));
      write_reg(addr_of("FRAME_CFG1"), 32'h00C8_0050);
      @(negedge clk);
      check(frame_cfg[0] === cfg_of(32'h0007_0013 + 32'(window), 32'h00C8_0050
            ) && frame_cfg[1] === frame_cfg[0], $sformatf(
            "table of chain %0d does not follow its window", window));
      write_reg(addr_of("CTRL"), 32'h1);
      write_reg(addr_of("FRAME_CFG0"), 32'h0641_0001);
      pulse_commit(1);
      check(frame_cfg[1] === cfg_of(32'h0641_0001, 32'h00C8_0050) && frame_cfg[0] === cfg_of(
            32'h0007_0013 + 32'(window), 32'h00C8_0050), $sformatf("commit of chain %0d", window));
      write_reg(addr_of("CTRL"), 32'h0);

      // ephemeris staging and command
      foreach (words[k]) begin
        words[k] = $urandom;
        write_reg(addr_of("EPH_START_LO") + 16'(4 * k), words[k]);
      end
      check(
          eph_seg.start === {words[1], words[0]} && eph_seg.doppler[2] === {words[7], words[6]}
              && eph_seg.delay[3] === {words[17], words[16]},
          $sformatf("segment of chain %0d", window));
      fork
        write_reg(addr_of("EPH_CMD"), 32'h1);
        begin
          @(negedge clk);
          @(negedge clk);
          check(eph_arm && !eph_arm_bus[other], $sformatf("ARM of chain %0d", window));
        end
      join
      eph_active_valid  = 1'b1;
      eph_pending_armed = 1'b0;
      expect_reg("EPH_STATUS", 32'h1);

      // derotator phase
      write_reg(addr_of("DEROT_PHASE_LO"), 32'h1111_2222 + 32'(window));
      write_reg(addr_of("DEROT_PHASE_HI"), 32'h0000_3333);
      fork
        write_reg(addr_of("DEROT_CMD"), 32'h1);
        begin
          @(negedge clk);
          @(negedge clk);
          check(
              phase_load && !phase_load_bus[other]
                  && phase_value === 48'h3333_1111_2222 + 48'(window),
              $sformatf("phase load of chain %0d", window));
        end
      join

      // TX epoch follows while disabled
      write_reg(addr_of("TX_EPOCH_LO"), 32'h0000_1000 + 32'(window));
      write_reg(addr_of("TX_EPOCH_HI"), 32'h0000_0002);
      @(negedge clk);
      check(tx_epoch === 64'h0000_0002_0000_1000 + 64'(window), $sformatf(
            "TX epoch of chain %0d", window));

      // switch apply into the working epoch and the root while the chain runs
      write_reg(addr_of("CTRL"), 32'h1);
      sw_apply = '0;
      sw_apply.new_epoch = 1'b1;
      sw_apply.tx_epoch = 64'h0000_0077_0000_0000 + 64'(window);
      sw_apply.new_root = 1'b1;
      sw_apply.zc_root = 11'd900 + 11'(window);
      sw_apply.apply = 1'b1;
      @(negedge clk);
      sw_apply = '0;
      idle(1);
      check(
          tx_epoch === 64'h0000_0077_0000_0000 + 64'(window) && tx_epoch_bus[other] === other_epoch,
          $sformatf("switch epoch of chain %0d", window));
      read_reg(addr_of("FRAME_CFG0"), data);
      check(data[26:16] === 11'd900 + 11'(window), $sformatf("switch root of chain %0d", window));
      read_reg(addr_in("FRAME_CFG0", other), data);
      check(data[26:16] === 11'd1, $sformatf("switch root of chain %0d in window %0d", window, other
            ));
      write_reg(addr_of("CTRL"), 32'h0);

      // Wiener window
      write_reg(addr_of("WIENER_ADDR"), 32'h0000_0100 + 32'(window));
      fork
        write_reg(addr_of("WIENER_DATA"), 32'hAB00 + 32'(window));
        begin
          @(negedge clk);
          @(negedge clk);
          check(
              coef_we && !coef_we_bus[other] && coef_addr === 10'h100 + 10'(window)
                  && coef_wdata === 16'hAB00 + 16'(window),
              $sformatf("coefficient write of chain %0d", window));
        end
      join

      // acquisition, loop and switch banks
      foreach (model[i]) begin
        if (model[i].access == ACC_RW && model[i].offset >= 16'h0500 && model[i].offset < 16'h0780)
          write_reg(addr_of(model[i].name), $urandom, 4'($urandom));
      end
      expect_chain_outputs($sformatf("chain %0d", window));

      // the other chain's outputs kept their values
      check(frame_cfg_bus[other] === other_table && tx_epoch_bus[other] === other_epoch, $sformatf(
            "table or epoch of chain %0d changed by window %0d", other, window));
      check(
          eph_seg_bus[other] === other_segment && loop_cfg_bus[other] === other_loops
              && acq_cfg_bus[other] === other_acq,
          $sformatf("segment or banks of chain %0d changed by window %0d", other, window));

      // status inputs of the chain
      acq_status = '0;
      acq_status.busy = 1'b1;
      acq_status.cfo = -32'sd1000 - 32'(window);
      loop_status = '0;
      loop_status.timing_locked = 1'b1;
      loop_status.timing_gear = 2'(window + 1);
      loop_status.timing_offset = 64'sh00AA_BBCC_DD00_0000 + (64'(window) << 24);
      loop_status.freq_corr = 48'sh0765_4321_0FED + 48'(window);
      mode = MODE_TRACK;
      comb_valid = 1'b1;
      expect_reg("ACQ_STATUS", 32'h1);
      expect_reg("ACQ_CFO", 32'hFFFF_FC18 - 32'(window));
      expect_reg("LOOP_STATUS", 32'h0000_0002 | (32'(window + 1) << 4));
      expect_reg("TL_OFFSET", 32'hAABB_CCDD + 32'(window));
      read_reg(addr_of("FL_CORR_LO"), low);
      read_reg(addr_of("FL_CORR_HI"), high);
      check({high, low} === 64'(loop_status.freq_corr), $sformatf("FL_CORR of window %0d", window));
      read_reg(addr_of("STATUS"), data);
      check(
          data[3:0] === 4'hB && data[8:7] === 2'b01 && data[11:10] === 2'b10
              && data[12] === (window == 0),
          $sformatf("STATUS of window %0d reads %08h", window, data));

      // preamble snapshot and discriminator bank
      preamble_t = 64'hAAAA_0001_5555_0002 + 64'(window);
      read_reg(addr_of("RS_PREAMBLE_T_LO"), low);
      preamble_t = 64'hBBBB_0001_6666_0002;
      read_reg(addr_of("RS_PREAMBLE_T_HI"), high);
      check({high, low} === 64'hAAAA_0001_5555_0002 + 64'(window), $sformatf(
            "RS_PREAMBLE_T of window %0d", window));
      discriminator = '0;
      discriminator.valid = 1'b1;
      discriminator.tag.frame = 16'h1234 + 16'(window);
      discriminator.tag.symbol = 7'd5;
      discriminator.cpe = -16'sd300;
      disc = discriminator;
      @(negedge clk);
      disc = '0;
      idle(2);
      expect_reg("CH_DISC_TAG", {1'b1, 8'd0, 16'h1234 + 16'(window), 7'd5});
      expect_reg("CH_CPE", 32'hFFFF_FED4);

      // one metric set of the chain
      write_reg(addr_of("CTRL"), 32'h1);
      commit_frame(16'd40, 0);
      open_frame(16'd40);
      frame_body(16'd40, 2, 6);
      close_frame(16'd40, 1, metrics[window]);
      expect_metrics(metrics[window], $sformatf("window %0d", window));
      write_reg(addr_of("CTRL"), 32'h0);
      idle(1);
      acq_status = '0;
      loop_status = '0;
      mode = MODE_DISABLED;
      comb_valid = 1'b0;
    end

    // window 0 kept its own metric set
    test_chain = 0;
    expect_metrics(metrics[0], "window 0 after window 1's frame");
  endtask

  // CASE: EVENTS OF BOTH CHAINS
  task automatic raise_both(logic [EV_CODES-1:0] own, logic [EV_CODES-1:0] other);
    events.raise = own;
    other_events[1-test_chain].raise = other;
    for (int c = 0; c < EV_CODES; c++) begin
      events.data[c] = $urandom;
      other_events[1-test_chain].data[c] = $urandom;
    end
    @(negedge clk);
    events.raise = '0;
    other_events[1-test_chain].raise = '0;
  endtask

  function automatic logic [EV_CODES-1:0] code_mask(logic [7:0] code);
    return EV_CODES'(1) << (code - 8'd1);
  endfunction

  task automatic run_dual_evq();
    logic [31:0] data;
    reset_block();
    t = 64'h0000_0003_FFFF_0000;
    run_t = 1;
    idle(1);

    // one event of chain 1 alone: its chain in EVQ_CODE, in the FIFO from n + 3
    write_reg(addr_in("EVT_ENABLE", 0), 32'h0000_0080);
    raise_both('0, code_mask(8'h0E));
    @(negedge clk);
    @(negedge clk);
    check(!irq, "interrupt in cycle n + 3 from a chain-1 event");
    @(negedge clk);
    check(irq, "no interrupt in n + 4 from a chain-1 event");
    write_reg(addr_in("EVT_ENABLE", 0), 32'h0);
    check(evq_model.size() == 1 && evq_model[0].chain == 1, "model took the chain-1 event");
    drain_evq("one chain-1 event");

    // one code on both chains, chain 0 first; codes ranked across the chains
    raise_both(code_mask(8'h05), code_mask(8'h05));
    idle(4);
    check(evq_model.size() == 2 && evq_model[0].chain == 0 && evq_model[1].chain == 1,
          "model order of one code on two chains");
    drain_evq("one code on both chains");
    raise_both(code_mask(8'h02) | code_mask(8'h05) | code_mask(8'h14), code_mask(8'h03) | code_mask(
               8'h05) | code_mask(8'h0B) | code_mask(8'h14));
    idle(4);
    drain_evq("codes of both chains interleaved");

    // chain 1's events only among the low codes, chain 0's only among the high ones
    raise_both(random_mask(6) & ~EV_CODES'((1 << (EV_CODES / 2)) - 1), random_mask(6
               ) & EV_CODES'((1 << (EV_CODES / 2)) - 1));
    raise_both(EV_CODES'((1 << (EV_CODES / 2)) - 1), '0);
    raise_both('0, ~EV_CODES'((1 << (EV_CODES / 2)) - 1));
    idle(4);
    drain_evq("one chain per half of the codes");

    // every code on both chains: 32 written, 8 dropped, EVQ_OVERFLOW
    raise_both('1, '1);
    idle(4);
    check(evq_drop_model == longint'(2 * EV_CODES - EVQ_SLOTS), "model dropped the last 8");
    check_evq("all codes of both chains");
    read_reg(addr_in("ERR_STATUS", 0), data);
    check(data[15] === 1'b1, "EVQ_OVERFLOW after the double burst");
    drain_evq("all codes of both chains");

    // a partial room taken in the middle of chain 1's half
    raise_both(random_mask(10), random_mask(10));
    raise_both(random_mask(8), random_mask(7));
    idle(4);
    raise_both('1, random_mask(9));
    idle(4);
    drain_evq("room ending inside a burst of two chains");

    // random bursts of both chains against random pops
    write_reg(addr_in("EVQ_LEVEL", 0), 32'd24);
    random_traffic(0);
    check(evq_pops > 100 && evq_drop_model > 8, $sformatf(
          "random traffic reached %0d pops and %0d drops", evq_pops, evq_drop_model));
    drain_evq("random traffic of two chains");
  endtask

  // CASE: STATUS BITS AND INTERRUPT OF EACH WINDOW
  // Raises one code on a chain's element of the event input
  task automatic raise_on(int chain, logic [7:0] code);
    if (chain == test_chain) events.raise = code_mask(code);
    else other_events[chain].raise = code_mask(code);
    @(negedge clk);
    events.raise = '0;
    other_events[chain].raise = '0;
  endtask

  task automatic clear_windows();
    for (int w = 0; w < int'(RX_CHAINS); w++) begin
      write_reg(addr_in("ERR_STATUS", w), '1);
      write_reg(addr_in("EVT_STATUS", w), '1);
    end
  endtask

  task automatic run_dual_irq();
    // chain sources: code, register, bit
    logic [7:0] codes[12] = '{
        8'h06,
        8'h0D,
        8'h0E,
        8'h0F,
        8'h01,
        8'h05,
        8'h07,
        8'h09,
        8'h0C,
        8'h12,
        8'h13,
        8'h14
    };
    bit is_err[12] = '{1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0};
    int bits[12] = '{0, 12, 13, 14, 0, 2, 3, 4, 5, 9, 10, 11};
    // common sources on chain 0's element
    logic [7:0] common_codes[4] = '{8'h02, 8'h03, 8'h0A, 8'h04};
    bit common_err[4] = '{1, 1, 1, 0};
    int common_bits[4] = '{1, 2, 11, 1};
    logic [31:0] data;
    logic [31:0] own;
    logic [31:0] other;
    string status;
    reset_block();
    t = 64'h0000_0020_0000_0000;
    run_t = 1;
    idle(4);
    clear_windows();
    for (int w = 0; w < int'(RX_CHAINS); w++) begin
      read_reg(addr_in("ERR_STATUS", w), data);
      check(data === 0, $sformatf("ERR_STATUS of window %0d not clear", w));
    end

    // a chain source sets its bit in its own window only
    foreach (codes[i]) begin
      status = is_err[i] ? "ERR_STATUS" : "EVT_STATUS";
      for (int chain = 0; chain < int'(RX_CHAINS); chain++) begin
        clear_windows();
        raise_on(chain, codes[i]);
        idle(3);
        for (int w = 0; w < int'(RX_CHAINS); w++) begin
          read_reg(addr_in(status, w), data);
          check(data[bits[i]] === (w == chain), $sformatf(
                "code %02h of chain %0d: %s bit %0d of window %0d is %b",
                codes[i],
                chain,
                status,
                bits[i],
                w,
                data[bits[i]]
                ));
        end
      end
      repeat (4) write_reg(addr_of("EVQ_POP"), 32'h1);
    end

    // counter changes of the chain under test set bits of its window only
    clear_windows();
    in_gap_count   = 32'd5;
    llr_drop_count = 32'd2;
    idle(3);
    read_reg(addr_of("ERR_STATUS"), own);
    read_reg(addr_in("ERR_STATUS", 1 - test_chain), other);
    check(own === 32'h0000_0408 && other === 0, $sformatf(
          "counter bits: window %0d %08h, window %0d %08h", test_chain, own, 1 - test_chain, other
          ));

    // common sources are shown in window 0 only, from chain 0's element
    foreach (common_codes[i]) begin
      status = common_err[i] ? "ERR_STATUS" : "EVT_STATUS";
      for (int chain = 0; chain < int'(RX_CHAINS); chain++) begin
        clear_windows();
        raise_on(chain, common_codes[i]);
        idle(3);
        read_reg(addr_in(status, 0), own);
        read_reg(addr_in(status, 1), other);
        check(own[common_bits[i]] === (chain == 0) && other[common_bits[i]] === 1'b0, $sformatf(
              "common code %02h on chain %0d: window 0 %08h, window 1 %08h",
              common_codes[i],
              chain,
              own,
              other
              ));
      end
    end
    repeat (10) write_reg(addr_of("EVQ_POP"), 32'h1);

    // the FIFO bits: window 0 only, and enabling them in window 1 raises nothing
    clear_windows();
    write_reg(addr_in("EVQ_LEVEL", 0), 32'd1);
    raise_on(1, 8'h0C);
    idle(4);
    read_reg(addr_in("EVT_STATUS", 0), own);
    read_reg(addr_in("EVT_STATUS", 1), other);
    check(own[8:7] === 2'b11 && other[8:7] === 2'b00, $sformatf(
          "FIFO level bits: window 0 %08h, window 1 %08h", own, other));
    write_reg(addr_in("EVT_STATUS", 1), '1);
    write_reg(addr_in("EVT_ENABLE", 1), 32'h0000_0180);
    write_reg(addr_in("ERR_ENABLE", 1), 32'h0000_8806);
    idle(2);
    check(!irq, "interrupt from a common bit enabled in window 1");
    raise_both('1, '1);
    raise_both('1, '1);
    raise_on(0, 8'h02);
    raise_on(0, 8'h0A);
    idle(6);
    read_reg(addr_in("ERR_STATUS", 0), own);
    read_reg(addr_in("ERR_STATUS", 1), other);
    check(own[15] && own[11] && own[1] && !other[15] && !other[11] && !other[1], $sformatf(
          "EVQ_OVERFLOW, SW_REJECTED, PPS_MISSING: window 0 %08h, window 1 %08h", own, other));
    check(!irq, "interrupt from common bits enabled in window 1");
    write_reg(addr_in("EVT_ENABLE", 1), 32'h0);
    write_reg(addr_in("ERR_ENABLE", 1), 32'h0);
    repeat (34) write_reg(addr_of("EVQ_POP"), 32'h1);
    write_reg(addr_in("EVQ_LEVEL", 0), 32'd0);

    // the interrupt from window 1: bit two cycles after the raise, interrupt one later
    clear_windows();
    write_reg(addr_in("ERR_ENABLE", 1), 32'h0000_2000);
    other_events[1].raise = code_mask(8'h0E);
    if (test_chain == 1) events.raise = code_mask(8'h0E);
    @(negedge clk);
    other_events[1].raise = '0;
    events.raise = '0;
    check(err_probe[1][13] === 1'b0, "LOCK_LOST of window 1 set one cycle after the raise");
    @(negedge clk);
    check(err_probe[1][13] === 1'b1 && !irq, "LOCK_LOST of window 1 not set two cycles after");
    @(negedge clk);
    check(irq, "no interrupt one cycle after the window-1 bit");

    // both windows enabled: the interrupt stays until the last enabled bit clears
    write_reg(addr_in("ERR_ENABLE", 0), 32'h0000_2000);
    raise_on(0, 8'h0E);
    idle(3);
    write_reg(addr_in("ERR_STATUS", 1), 32'h0000_2000);
    @(negedge clk);
    check(irq, "interrupt dropped while window 0 still has an enabled bit");
    write_reg(addr_in("ERR_STATUS", 0), 32'h0000_2000);
    check(irq, "interrupt fell in the clearing cycle");
    @(negedge clk);
    check(!irq, "interrupt after both windows are clear");

    // raised again in window 1, then masked
    raise_on(1, 8'h0E);
    idle(3);
    check(irq, "interrupt from window 1 again");
    write_reg(addr_in("ERR_ENABLE", 1), 32'h0);
    @(negedge clk);
    check(!irq, "window 1 masked");
    write_reg(addr_in("ERR_ENABLE", 0), 32'h0);
  endtask

  // CASE: OUTPUT SELECTION, SWITCH STAGING AND CHAIN COMMANDS ACROSS WINDOWS
  task automatic run_dual_select();
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] words[2][18];
    reset_block();
    idle(1);

    // SERVING in STATUS of each window, and SEL_STATUS
    for (int serving = 0; serving < 2; serving++) begin
      sel_status.serving = chain_t'(serving);
      sel_status.passing = 1'(serving);
      sel_status.passing_chain = chain_t'(1 - serving);
      for (int w = 0; w < int'(RX_CHAINS); w++) begin
        read_reg(addr_in("STATUS", w), data);
        check(data[12] === (w == serving), $sformatf(
              "STATUS.SERVING of window %0d with chain %0d serving", w, serving));
      end
      expect_reg("SEL_STATUS", {22'd0, 1'(1 - serving), 1'(serving), 7'd0, 1'(serving)});
    end

    // handover time read in halves, with the input changing between them
    sel_status.handover_time  = 64'h1234_5678_9ABC_DEF0;
    sel_status.handover_count = 32'd3;
    read_reg(addr_of("SEL_HANDOVER_T_LO"), low);
    sel_status.handover_time = 64'hFFFF_0000_1111_2222;
    read_reg(addr_of("SEL_HANDOVER_T_HI"), high);
    check({high, low} === 64'h1234_5678_9ABC_DEF0, "SEL_HANDOVER_T snapshot");
    expect_reg("SEL_HANDOVER_COUNT", 32'd3);
    read_reg(addr_in("SEL_HANDOVER_T_LO", 1), data, 1);
    read_reg(addr_of("SEL_HANDOVER_T_HI"), high);
    check(high === 32'h1234_5678, "a refused read in window 1 took a snapshot");

    // the switch table takes the ephemeris staging of the chain that SW_CFG names
    for (int w = 0; w < 2; w++) begin
      for (int k = 0; k < 18; k++) begin
        words[w][k] = $urandom;
        write_reg(addr_in("EPH_START_LO", w) + 16'(4 * k), words[w][k]);
      end
    end
    for (int named = 0; named < 2; named++) begin
      write_reg(addr_of("SW_CFG"), 32'h0001_0001 | (32'(named) << 12));
      check(sw_cfg.chain === chain_t'(named) && sw_cfg.kind === SW_SATELLITE, "SW_CFG chain");
      check(
          sw_eph_seg.start === {words[named][1], words[named][0]}
              && sw_eph_seg.doppler[3] === {words[named][9], words[named][8]}
              && sw_eph_seg.delay[0] === {words[named][11], words[named][10]},
          $sformatf("switch segment is not chain %0d's staging", named));
    end
    write_reg(addr_of("SW_CFG"), 32'h0001_0009);
    check(sw_cfg.kind === SW_HANDOVER, "HANDOVER with SATELLITE set is a HANDOVER entry");
    write_reg(addr_of("SW_CFG"), 32'h0001_0008);
    check(sw_cfg.kind === SW_HANDOVER, "HANDOVER entry");
    write_reg(addr_of("SW_CFG"), 32'h0001_0000);
    check(sw_cfg.kind === SW_BEAM, "BEAM entry");

    // chain 1 in its datapath reset: its commands refused, chain 0's taken
    write_reg(addr_in("CTRL", 1), 32'h3);
    check(dp_reset_bus === 2'b10 && accept_bus[1] === 1'b0, "datapath reset of chain 1 only");
    write_reg(addr_of("SW_CFG"), 32'h0000_1000);
    sw_command(32'h0000_0001, 4'hF, 1);
    write_reg(addr_of("SW_CFG"), 32'h0000_0000);
    sw_command(32'h0000_0001, 4'hF, 0);
    write_reg(addr_in("DEROT_CMD", 1), 32'h1, 4'hF, 1);
    fork
      write_reg(addr_in("DEROT_CMD", 0), 32'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        check(phase_load_bus === 2'b01, "LOAD_PHASE of chain 0 during chain 1's reset");
      end
    join
    fork
      write_reg(addr_in("WIENER_DATA", 1), 32'h0000_0ABC);
      begin
        @(negedge clk);
        @(negedge clk);
        check(coef_we_bus === 2'b10 && coef_wdata_bus[1] === 16'h0ABC,
              "Wiener write of chain 1 in its datapath reset");
      end
    join
    read_reg(addr_in("STATUS", 1), data);
    check(data[9] === 1'b1, "DP_RESET_ACTIVE of window 1");
    read_reg(addr_in("STATUS", 0), data);
    check(data[9] === 1'b0, "DP_RESET_ACTIVE of window 0");
    write_reg(addr_in("CTRL", 1), 32'h0);
    write_reg(addr_of("SW_CFG"), 32'h0000_1000);
    sw_command(32'h0000_0101, 4'hF, 0);

    // CTRL of each window drives its own chain only
    write_reg(addr_in("CTRL", 0), 32'h5);
    write_reg(addr_in("CTRL", 1), 32'h1);
    idle(1);
    check(enable_bus === 2'b11 && acq_bypass_bus === 2'b01 && dp_reset_bus === 2'b00,
          "CTRL outputs of the two chains");
    write_reg(addr_in("CTRL", 1), 32'h2);
    idle(1);
    check(enable_bus === 2'b01 && dp_reset_bus === 2'b10 && accept_bus === 2'b01,
          "datapath reset of chain 1 with chain 0 enabled");

    // a switch apply of one chain reaches only that chain's epoch and root
    write_reg(addr_in("CTRL", 1), 32'h1);
    write_reg(addr_in("TX_EPOCH_LO", 0), 32'h0000_0100);
    write_reg(addr_in("TX_EPOCH_LO", 1), 32'h0000_0200);
    write_reg(addr_in("CTRL", 0), 32'h0);
    idle(1);
    write_reg(addr_in("CTRL", 0), 32'h1);
    write_reg(addr_in("CTRL", 1), 32'h0);
    idle(1);
    write_reg(addr_in("CTRL", 1), 32'h1);
    sw_apply = '0;
    sw_apply.new_epoch = 1'b1;
    sw_apply.tx_epoch = 64'h0000_0077_0000_0000;
    sw_apply.new_root = 1'b1;
    sw_apply.zc_root = 11'd999;
    sw_apply.apply = 1'b1;
    @(negedge clk);
    sw_apply = '0;
    idle(1);
    check(
        tx_epoch_bus[test_chain] === 64'h0000_0077_0000_0000
            && tx_epoch_bus[1-test_chain] === (test_chain == 0 ? 64'h200 : 64'h100),
        "switch epoch reached the other chain");
    read_reg(addr_in("FRAME_CFG0", test_chain), data);
    check(data[26:16] === 11'd999, "switch root of the chain under test");
    read_reg(addr_in("FRAME_CFG0", 1 - test_chain), data);
    check(data[26:16] === 11'd1, "switch root reached the other chain");
  endtask

  bit case_started;
  bit case_done;
  bit case_known;

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    run_t = 0;
    commit_in_access = 0;
    coef_writes = 0;
    last_access_cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("chain=%d", test_chain)) test_chain = 0;
    if (test_chain < 0 || test_chain >= int'(RX_CHAINS))
      $fatal(1, "chain %0d not built", test_chain);
    quiet_inputs();
    load_model();
    evq_pop_addr = addr_of("EVQ_POP");
    apply_in_access = 0;
    evq_pops = 0;
    metric_ready_count = 0;
    case_started = 1'b0;
    case_done = 1'b0;
    case_known = 1'b0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "map";
    case_started = 1'b1;
    idle(2);
    if (case_known) wait (case_done);
    else check(0, {"unknown case ", test_case});
    idle(2);
    if (errors == 0 && checks > 20) $display("PASS tb_regs %s: %0d checks", test_case, checks);
    else $error("FAIL tb_regs %s: %0d errors in %0d checks", test_case, errors, checks);
    $finish;
  end

  // CASE PROCESSES
  // One process per case keeps each compiled process small. Verilator
  // otherwise builds every case into one function that takes minutes to
  // compile. Each build holds only its own cases for the same reason.
  `define REGS_CASE(NAME, RUN) \
  initial begin \
    wait (case_started); \
    if (test_case == NAME) begin \
      case_known = 1'b1; \
      void'($urandom(11)); \
      RUN(); \
      case_done = 1'b1; \
    end \
  end

  if (RX_CHAINS == 1) begin : g_cases
    `REGS_CASE("map", run_map)
    `REGS_CASE("commit", run_commit)
    `REGS_CASE("sticky", run_sticky)
    `REGS_CASE("snapshot", run_snapshot)
    `REGS_CASE("commands", run_commands)
    `REGS_CASE("resets", run_resets)
    `REGS_CASE("chain", run_chain)
    `REGS_CASE("evq_burst", run_evq_burst)
    `REGS_CASE("evq_full", run_evq_full)
    `REGS_CASE("evq_random", run_evq_random)
    `REGS_CASE("evq_reset", run_evq_reset)
    `REGS_CASE("metrics", run_metrics)
    `REGS_CASE("irq", run_irq)
  end else begin : g_cases
    `REGS_CASE("dual_map", run_dual_map)
    `REGS_CASE("dual_window", run_dual_window)
    `REGS_CASE("dual_evq", run_dual_evq)
    `REGS_CASE("dual_irq", run_dual_irq)
    `REGS_CASE("dual_select", run_dual_select)
  end

  `undef REGS_CASE

endmodule
