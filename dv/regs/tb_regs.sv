// Testbench of the register file against a register model taken from the interface specification.
module tb_regs;
  import cup_pkg::*;

  localparam int ACC_RW = 1;
  localparam int ACC_RO = 2;
  localparam int ACC_WO = 3;
  localparam int ACC_W1C = 4;

  // REGISTER MODEL
  typedef struct {
    logic [15:0] offset;
    string       name;
    int access;
    logic [31:0] reset;
    logic [31:0] mask;
    bit          impl;
  } reg_entry_t;

  reg_entry_t model[$];
  int by_name[string];
  bit mapped[int];

  task automatic add_reg(logic [15:0] offset, string name, int access, logic [31:0] reset,
                         logic [31:0] mask, bit impl);
    reg_entry_t entry;
    entry.offset = offset;
    entry.name = name;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    entry.impl = impl;
    by_name[name] = model.size();
    mapped[int'(offset)] = 1'b1;
    model.push_back(entry);
  endtask

  `include "regmodel.svh"

  function automatic logic [15:0] addr_of(string name);
    if (!by_name.exists(name)) $fatal(1, "register %s not in the specification", name);
    return model[by_name[name]].offset;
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
  logic enable;
  logic dp_reset;
  logic acq_bypass;
  logic accept;
  tstamp_t t;
  tb_status_t tb_status;
  logic tb_ev_pps_missing;
  logic tb_ev_pps_outlier;
  logic tb_ev_epoch_loaded;
  tstamp_t tb_epoch;
  logic tb_epoch_load;
  logic [15:0] tb_kp;
  logic [15:0] tb_ki;
  logic [15:0] tb_pps_window;
  logic [3:0] tb_good_edges;
  count_t in_gap_count;
  count_t in_drop_count;
  count_t in_fullscale_count;
  eph_seg_t eph_seg;
  logic eph_arm;
  logic eph_cancel;
  logic eph_active_valid;
  logic eph_pending_armed;
  logic eph_ev_rejected;
  logic eph_ev_activated;
  logic eph_ev_expired;
  logic phase_load;
  logic [47:0] phase_value;
  count_t derot_sat_count;
  tstamp_t tx_epoch;
  logic commit;
  logic commit_gen;
  tstamp_t preamble_t;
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
  mode_e mode;
  logic ev_mode;
  acq_cfg_t acq_cfg;
  acq_status_t acq_status;
  loop_cfg_t loop_cfg;
  loop_status_t loop_status;
  logic [15:0] holdover_timeout;
  sw_cfg_t sw_cfg;
  sw_cmd_t sw_cmd;
  sw_status_t sw_status;
  sw_apply_t sw_apply;
  ev_vec_t events;
  obs_t obs;
  fcw_t fcw_ephem;

  cup_regs dut (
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
      .o_enable               (enable),
      .o_dp_reset             (dp_reset),
      .o_acq_bypass           (acq_bypass),
      .o_accept               (accept),
      .i_t                    (t),
      .i_tb_status            (tb_status),
      .i_tb_ev_pps_missing    (tb_ev_pps_missing),
      .i_tb_ev_pps_outlier    (tb_ev_pps_outlier),
      .i_tb_ev_epoch_loaded   (tb_ev_epoch_loaded),
      .o_tb_epoch             (tb_epoch),
      .o_tb_epoch_load        (tb_epoch_load),
      .o_tb_kp                (tb_kp),
      .o_tb_ki                (tb_ki),
      .o_tb_pps_window        (tb_pps_window),
      .o_tb_good_edges        (tb_good_edges),
      .i_in_gap_count         (in_gap_count),
      .i_in_drop_count        (in_drop_count),
      .i_in_fullscale_count   (in_fullscale_count),
      .o_eph_seg              (eph_seg),
      .o_eph_arm              (eph_arm),
      .o_eph_cancel           (eph_cancel),
      .i_eph_active_valid     (eph_active_valid),
      .i_eph_pending_armed    (eph_pending_armed),
      .i_eph_ev_rejected      (eph_ev_rejected),
      .i_eph_ev_activated     (eph_ev_activated),
      .i_eph_ev_expired       (eph_ev_expired),
      .o_phase_load           (phase_load),
      .o_phase_value          (phase_value),
      .i_derot_sat_count      (derot_sat_count),
      .o_tx_epoch             (tx_epoch),
      .i_commit               (commit),
      .i_commit_gen           (commit_gen),
      .i_preamble_t           (preamble_t),
      .i_rs_skip_count        (rs_skip_count),
      .i_rs_omit_count        (rs_omit_count),
      .i_rs_anchor_count      (rs_anchor_count),
      .i_rs_window_error_count(rs_window_error_count),
      .o_frame_cfg            (frame_cfg),
      .i_fft_sat_count        (fft_sat_count),
      .i_fft_discard_count    (fft_discard_count),
      .o_coef_we              (coef_we),
      .o_coef_addr            (coef_addr),
      .o_coef_wdata           (coef_wdata),
      .i_disc                 (disc),
      .i_comb_valid           (comb_valid),
      .i_ch_overrun_count     (ch_overrun_count),
      .i_llr_drop_count       (llr_drop_count),
      .i_llr_symbol_count     (llr_symbol_count),
      .i_mode                 (mode),
      .i_ev_mode              (ev_mode),
      .o_acq_cfg              (acq_cfg),
      .i_acq_status           (acq_status),
      .o_loop_cfg             (loop_cfg),
      .i_loop_status          (loop_status),
      .o_holdover_timeout     (holdover_timeout),
      .o_sw_cfg               (sw_cfg),
      .o_sw_cmd               (sw_cmd),
      .i_sw_status            (sw_status),
      .i_sw_apply             (sw_apply),
      .i_events               (events),
      .i_obs                  (obs),
      .i_fcw_ephem            (fcw_ephem)
  );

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
  bit commit_in_access;
  bit commit_in_access_gen;
  int last_access_cycle;

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output logic err);
    int waits;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'hDEAD_BEEF;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    if (commit_in_access) begin
      commit = 1'b1;
      commit_gen = commit_in_access_gen;
    end
    waits = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      commit = 1'b0;
      waits++;
      if (waits > 4) begin
        check(0, $sformatf("no PREADY for %0h", addr));
        break;
      end
    end
    check(waits == (write ? 0 : 1), $sformatf(
          "%0d wait states on %s of %0h", waits, write ? "write" : "read", addr));
    rdata = prdata;
    err = pslverr;
    last_access_cycle = cycle;
    @(negedge clk);
    commit = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_err = 0);
    logic [31:0] rdata;
    logic err;
    apb(1, addr, data, strb, rdata, err);
    check(err === expect_err, $sformatf("write %0h: PSLVERR %b, expected %b", addr, err, expect_err
          ));
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    logic err;
    apb(0, addr, '0, '0, data, err);
    check(err === expect_err, $sformatf("read %0h: PSLVERR %b, expected %b", addr, err, expect_err
          ));
  endtask

  task automatic expect_reg(string name, logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr_of(name), data);
    check(data === expected, $sformatf("%s reads %08h, expected %08h", name, data, expected));
  endtask

  // UNIT INPUTS
  task automatic quiet_inputs();
    t = '0;
    tb_status = '0;
    {tb_ev_pps_missing, tb_ev_pps_outlier, tb_ev_epoch_loaded} = '0;
    {in_gap_count, in_drop_count, in_fullscale_count} = '0;
    {eph_active_valid, eph_pending_armed, eph_ev_rejected, eph_ev_activated, eph_ev_expired} = '0;
    derot_sat_count = '0;
    {commit, commit_gen} = '0;
    preamble_t = '0;
    {rs_skip_count, rs_omit_count, rs_anchor_count, rs_window_error_count} = '0;
    {fft_sat_count, fft_discard_count} = '0;
    disc = '0;
    comb_valid = 1'b0;
    {ch_overrun_count, llr_drop_count, llr_symbol_count} = '0;
    mode = MODE_DISABLED;
    ev_mode = 1'b0;
    acq_status = '0;
    loop_status = '0;
    sw_status = '0;
    sw_apply = '0;
    events = '0;
    obs = '0;
    fcw_ephem = '0;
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

    // reset values
    foreach (model[i]) begin
      read_reg(model[i].offset, data);
      expected = model[i].impl ? model[i].reset : 32'h0;
      check(data === expected, $sformatf(
            "%s reset %08h, expected %08h", model[i].name, data, expected));
    end

    // unmapped addresses, every word below 0x1000 and a sample above
    for (int addr = 0; addr < 16'h1000; addr += 4) begin
      if (!mapped.exists(addr)) begin
        read_reg(16'(addr), data, 1);
        check(data === 0, $sformatf("unmapped read %0h returned %08h", addr, data));
        write_reg(16'(addr), $urandom, 4'hF, 1);
      end
    end
    for (int i = 0; i < 64; i++) begin
      value = 32'($urandom_range(16'h1000, 16'hFFFF));
      read_reg(16'(value), data, 1);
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
    defaults = cfg_of(32'h0001_0000, 32'h0080_0040);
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
  task automatic pulse(ref logic signal_to_pulse);
    signal_to_pulse = 1'b1;
    @(negedge clk);
    signal_to_pulse = 1'b0;
  endtask

  task automatic run_sticky();
    logic [31:0] data;
    reset_block();
    idle(1);
    check(!irq, "irq after reset");
    pulse(eph_ev_rejected);
    pulse(tb_ev_pps_missing);
    pulse(tb_ev_pps_outlier);
    pulse(ev_mode);
    pulse(tb_ev_epoch_loaded);
    pulse(eph_ev_activated);
    pulse(eph_ev_expired);
    idle(3);
    expect_reg("ERR_STATUS", 32'h0007);
    expect_reg("EVT_STATUS", 32'h000F);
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
    check(dut.u_core.err_r[4] === 1'b0, "drop bit set one cycle after the change");
    @(negedge clk);
    check(dut.u_core.err_r[4] === 1'b1, "drop bit not set two cycles after the change");

    // counter cleared by the datapath reset sets nothing
    write_reg(addr_of("ERR_STATUS"), 32'hFFFF_FFFF);
    expect_reg("ERR_STATUS", 32'h0);
    fft_sat_count = 0;
    idle(4);
    expect_reg("ERR_STATUS", 32'h0);

    // W1C with byte strobes
    pulse(eph_ev_rejected);
    pulse(tb_ev_pps_missing);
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
    check(dut.u_core.i_err_count_set[3] === 1'b1, "count set not in the clearing cycle");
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
  task automatic run_commands();
    logic [31:0] words[18];
    int writes_before;
    reset_block();
    idle(1);
    check(
        tb_kp === 16'hABCC && tb_ki === 16'hABCC && tb_pps_window === 16'h0040
          && tb_good_edges === 4'h3,
        "time-base defaults at the outputs");

    // epoch load takes the value at the command
    write_reg(addr_of("TB_EPOCH_LO"), 32'h89AB_CDEF);
    write_reg(addr_of("TB_EPOCH_HI"), 32'h0123_4567);
    fork
      write_reg(addr_of("TB_CMD"), 32'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        check(tb_epoch_load === 1'b1, "epoch load pulse");
        check(tb_epoch === 64'h0123_4567_89AB_CDEF, "epoch value at the load");
      end
    join
    write_reg(addr_of("TB_EPOCH_HI"), 32'h7777_7777);
    check(!tb_epoch_load && tb_epoch === 64'h0123_4567_89AB_CDEF, "epoch held after the command");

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
    expect_reg("STATUS", 32'h0000_019B);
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

    // datapath reset refuses chain commands and keeps the register file
    write_reg(addr_of("EPH_START_LO"), 32'hCAFE_0001);
    write_reg(addr_of("CTRL"), 32'h3);
    check(dp_reset && !accept, "datapath reset bit and accept");
    writes_before = coef_writes;
    write_reg(addr_of("WIENER_DATA"), 32'h1, 4'hF, 1);
    write_reg(addr_of("DEROT_CMD"), 32'h1, 4'hF, 1);
    check(coef_writes == writes_before && !phase_load, "refused commands had no effect");
    read_reg(addr_of("STATUS"), data);
    check(data[9] === 1'b1, "DP_RESET_ACTIVE");
    expect_reg("EPH_START_LO", 32'hCAFE_0001);
    expect_reg("FRAME_CFG1", 32'h0011_0022);

    // the first access after the datapath reset ends is a Wiener write
    write_reg(addr_of("CTRL"), 32'h1);
    write_reg(addr_of("WIENER_DATA"), 32'h2);
    idle(1);
    check(coef_writes == writes_before + 1, "Wiener write right after the datapath reset");
    check(accept, "accept after the datapath reset");

    // back-to-back: clear and a DEROT command in the next setup phase
    write_reg(addr_of("CTRL"), 32'h3);
    write_reg(addr_of("CTRL"), 32'h1);
    write_reg(addr_of("DEROT_CMD"), 32'h1);
  endtask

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
    quiet_inputs();
    load_model();
    void'($urandom(11));
    if (!$value$plusargs("case=%s", test_case)) test_case = "map";
    case (test_case)
      "map": run_map();
      "commit": run_commit();
      "sticky": run_sticky();
      "snapshot": run_snapshot();
      "commands": run_commands();
      "resets": run_resets();
      default: check(0, {"unknown case ", test_case});
    endcase
    idle(2);
    if (errors == 0 && checks > 20) $display("PASS tb_regs %s: %0d checks", test_case, checks);
    else $error("FAIL tb_regs %s: %0d errors in %0d checks", test_case, errors, checks);
    $finish;
  end

endmodule
