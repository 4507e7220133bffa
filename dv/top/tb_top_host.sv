// Host model: APB4 master, configuration, ephemeris loading and resets.
package tb_top_host_pkg;
  import tb_top_pkg::*;

  // REGISTER OFFSETS
  localparam int unsigned ID = 'h000;
  localparam int unsigned CTRL = 'h004;
  localparam int unsigned STATUS = 'h008;
  localparam int unsigned ERR_STATUS = 'h00C;
  localparam int unsigned EVT_STATUS = 'h014;
  localparam int unsigned TB_EPOCH_LO = 'h100;
  localparam int unsigned TB_EPOCH_HI = 'h104;
  localparam int unsigned TB_CMD = 'h108;
  localparam int unsigned TB_KP = 'h10C;
  localparam int unsigned TB_KI = 'h110;
  localparam int unsigned TB_PPS_WINDOW = 'h114;
  localparam int unsigned TB_GOOD_EDGES = 'h118;
  localparam int unsigned TB_T_LO = 'h120;
  localparam int unsigned TB_T_HI = 'h124;
  localparam int unsigned TB_STATUS = 'h128;
  localparam int unsigned TB_PPS_COUNT = 'h12C;
  localparam int unsigned TB_OUTLIER_COUNT = 'h130;
  localparam int unsigned TB_MISSING_COUNT = 'h134;
  localparam int unsigned TB_LAST_ERROR = 'h138;
  localparam int unsigned TB_RATE_OFFSET = 'h13C;
  localparam int unsigned IN_GAP_COUNT = 'h180;
  localparam int unsigned IN_DROP_COUNT = 'h184;
  localparam int unsigned IN_FULLSCALE_COUNT = 'h188;
  localparam int unsigned EPH_START_LO = 'h200;
  localparam int unsigned EPH_DOPPLER0_LO = 'h208;
  localparam int unsigned EPH_DELAY0_LO = 'h228;
  localparam int unsigned EPH_CMD = 'h248;
  localparam int unsigned EPH_STATUS = 'h24C;
  localparam int unsigned DEROT_SAT_COUNT = 'h28C;
  localparam int unsigned TX_EPOCH_LO = 'h2C0;
  localparam int unsigned TX_EPOCH_HI = 'h2C4;
  localparam int unsigned RS_SKIP_COUNT = 'h2C8;
  localparam int unsigned RS_OMIT_COUNT = 'h2CC;
  localparam int unsigned RS_ANCHOR_COUNT = 'h2D0;
  localparam int unsigned RS_WINDOW_ERROR_COUNT = 'h2D4;
  localparam int unsigned FRAME_CFG0 = 'h300;
  localparam int unsigned FRAME_CFG1 = 'h304;
  localparam int unsigned CH_OVERRUN_COUNT = 'h41C;
  localparam int unsigned FFT_SAT_COUNT = 'h440;
  localparam int unsigned FFT_DISCARD_COUNT = 'h444;
  localparam int unsigned LLR_DROP_COUNT = 'h480;
  localparam int unsigned LLR_SYMBOL_COUNT = 'h484;
  localparam int unsigned SEL_CUT_COUNT = 'h4C0;
  localparam int unsigned SEL_REFUSED_COUNT = 'h4C4;
  localparam int unsigned SEL_PASSED_COUNT = 'h4C8;
  localparam int unsigned ACQ_WINDOW = 'h500;
  localparam int unsigned ACQ_AC_THRESHOLD = 'h504;
  localparam int unsigned ACQ_PEAK_THRESHOLD = 'h508;
  localparam int unsigned ACQ_AGREE_TOL = 'h50C;
  localparam int unsigned ACQ_STATUS = 'h510;
  localparam int unsigned ACQ_CFO = 'h514;
  localparam int unsigned ACQ_TIMING = 'h518;
  localparam int unsigned ACQ_FAIL_COUNT = 'h51C;
  localparam int unsigned ACQ_SUCCESS_COUNT = 'h520;
  localparam int unsigned ACQ_FP_THRESHOLD = 'h524;
  localparam int unsigned PROF_THRESHOLD = 'h560;
  localparam int unsigned LOOP_CTRL = 'h600;
  localparam int unsigned FL_GEAR0 = 'h604;
  localparam int unsigned TL_GEAR0 = 'h614;
  localparam int unsigned GEAR_SCHED0 = 'h624;
  localparam int unsigned GEAR_SCHED1 = 'h628;
  localparam int unsigned LOCK_CFG = 'h62C;
  localparam int unsigned LOL_CFG = 'h630;
  localparam int unsigned HOLDOVER_TIMEOUT = 'h634;
  localparam int unsigned LOOP_STATUS = 'h638;
  localparam int unsigned FL_CORR_LO = 'h63C;
  localparam int unsigned FL_CORR_HI = 'h640;
  localparam int unsigned TL_CORR_LO = 'h644;
  localparam int unsigned TL_CORR_HI = 'h648;
  localparam int unsigned LOCK_LOST_COUNT = 'h64C;
  localparam int unsigned FL_LOCK_CFG = 'h650;
  localparam int unsigned FL_LOL_CFG = 'h654;
  localparam int unsigned TL_LOCK_CFG = 'h658;
  localparam int unsigned TL_LOL_CFG = 'h65C;
  localparam int unsigned TL_OFFSET = 'h660;
  localparam int unsigned SW_TIME_LO = 'h700;
  localparam int unsigned SW_TX_EPOCH_LO = 'h708;
  localparam int unsigned SW_CFG = 'h710;
  localparam int unsigned SW_CMD = 'h714;
  localparam int unsigned SW_STATUS = 'h718;
  localparam int unsigned SW_APPLIED_COUNT = 'h71C;
  localparam int unsigned SW_REJECTED_COUNT = 'h720;
  localparam int unsigned EVQ_STATUS = 'h780;
  localparam int unsigned EVQ_CODE = 'h784;
  localparam int unsigned EVQ_T_LO = 'h788;
  localparam int unsigned EVQ_T_HI = 'h78C;
  localparam int unsigned EVQ_DATA = 'h790;
  localparam int unsigned EVQ_POP = 'h794;
  localparam int unsigned EVQ_DROP_COUNT = 'h798;
  localparam int unsigned SEL_STATUS = 'h7C0;
  localparam int unsigned SEL_HANDOVER_T_LO = 'h7C4;
  localparam int unsigned SEL_HANDOVER_T_HI = 'h7C8;
  localparam int unsigned SEL_HANDOVER_COUNT = 'h7CC;
  localparam int unsigned MET_FRAME = 'h800;
  localparam int MET_WORDS = 14;  // MET_FRAME up to MET_PROFILE, one read bank
  localparam int unsigned WINDOW_STRIDE = 'h1000;  // register window of chain c at c * WINDOW_STRIDE

  // Loop and acquisition settings a case may write: key, offset
  typedef struct {
    string key;
    int unsigned offset;
  } setting_t;

  localparam int SETTINGS = 24;
  // A constant variable, not a parameter, because Verilator 5.052 faults while
  // it writes C++ for a parameter array of structs that hold strings.
  const
  setting_t
  SETTING_LIST[SETTINGS] = '{
      '{"acq_window", ACQ_WINDOW},
      '{"acq_ac_threshold", ACQ_AC_THRESHOLD},
      '{"acq_peak_threshold", ACQ_PEAK_THRESHOLD},
      '{"acq_agree_tol", ACQ_AGREE_TOL},
      '{"acq_fp_threshold", ACQ_FP_THRESHOLD},
      '{"prof_threshold", PROF_THRESHOLD},
      '{"loop_ctrl", LOOP_CTRL},
      '{"fl_gear0", FL_GEAR0},
      '{"fl_gear1", FL_GEAR0 + 4},
      '{"fl_gear2", FL_GEAR0 + 8},
      '{"fl_gear3", FL_GEAR0 + 12},
      '{"tl_gear0", TL_GEAR0},
      '{"tl_gear1", TL_GEAR0 + 4},
      '{"tl_gear2", TL_GEAR0 + 8},
      '{"tl_gear3", TL_GEAR0 + 12},
      '{"gear_sched0", GEAR_SCHED0},
      '{"gear_sched1", GEAR_SCHED1},
      '{"lock_cfg", LOCK_CFG},
      '{"lol_cfg", LOL_CFG},
      '{"fl_lock_cfg", FL_LOCK_CFG},
      '{"fl_lol_cfg", FL_LOL_CFG},
      '{"tl_lock_cfg", TL_LOCK_CFG},
      '{"tl_lol_cfg", TL_LOL_CFG},
      '{"holdover_timeout", HOLDOVER_TIMEOUT}
  };

  // SW_CMD and SW_CFG fields
  localparam bit [31:0] SW_ARM = 32'h1;
  localparam bit [31:0] SW_CANCEL = 32'h2;
  localparam bit [31:0] SW_CLEAR_ALL = 32'h100;
  localparam bit [31:0] SW_SATELLITE = 32'h1;
  localparam bit [31:0] SW_NEW_EPOCH = 32'h2;
  localparam bit [31:0] SW_NEW_ROOT = 32'h4;
  localparam bit [31:0] SW_HANDOVER = 32'h8;
  localparam int SW_CHAIN_BIT = 12;

  // CTRL fields
  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_DP_RESET = 32'h2;
  localparam bit [31:0] CTRL_ACQ_BYPASS = 32'h4;

  // Read-only counters reported in status.txt
  typedef struct {
    string name;
    int unsigned offset;
  } counter_t;

  class tb_host;
    virtual tb_host_if bus;
    int regs_fd[2];  // writes of each chain's window, the common block with chain 0's
    int eph_fd[2];
    longint origin;  // cycle in which T was 0, moved by a block reset or an epoch load
    longint epoch_shift;  // T units taken off every TX epoch written
    bit [31:0] ctrl[2];
    int errors;
    semaphore bus_lock;  // the main sequence and the poller share the bus

    function new(virtual tb_host_if bus, int regs_fd[2], int eph_fd[2]);
      this.bus = bus;
      bus_lock = new(1);
      this.regs_fd = regs_fd;
      this.eph_fd = eph_fd;
      origin = 0;
      epoch_shift = 0;
      ctrl = '{0, 0};
      errors = 0;
    endfunction

    // Host T of a cycle, in samples
    function longint host_t(longint cycle);
      return cycle - origin;
    endfunction

    // BUS
    // Tasks start in the time step of a clock edge and return in one, so
    // that transfers run back to back. Offsets are those of the register
    // map, and chain selects the window.
    task automatic transfer(bit write, int unsigned offset, bit [31:0] wdata, bit [3:0] strobe,
                            output bit [31:0] rdata, output bit slverr, output longint done,
                            input int chain = 0);
      bus_lock.get(1);
      bus.busy = 1;
      bus.psel <= 1;
      bus.penable <= 0;
      bus.pwrite <= write;
      bus.paddr <= 16'(offset + chain * WINDOW_STRIDE);
      bus.pwdata <= wdata;
      bus.pstrb <= write ? strobe : 4'h0;
      bus.pprot <= 3'b000;
      @(posedge bus.clk);
      bus.penable <= 1;
      do @(posedge bus.clk); while (!bus.pready);
      rdata = bus.prdata;
      slverr = bus.pslverr;
      done = bus.cycle;
      bus.busy = 0;
      bus_lock.put(1);
    endtask

    // Write one register and log it; returns the cycle in which it completed
    task automatic write(string name, int unsigned offset, bit [31:0] value, output longint done,
                         input int chain = 0);
      bit [31:0] rdata;
      bit slverr;
      transfer(1, offset, value, 4'hF, rdata, slverr, done, chain);
      $fdisplay(regs_fd[chain], "%0d %s %0d", done, name, value);
      if (slverr) begin
        errors++;
        $error("write of %s (0x%03x) of chain %0d completed with PSLVERR", name, offset, chain);
      end
    endtask

    task automatic write_quiet(string name, int unsigned offset, bit [31:0] value,
                               input int chain = 0);
      longint done;
      write(name, offset, value, done, chain);
    endtask

    task automatic read(int unsigned offset, output bit [31:0] value, input int chain = 0);
      bit slverr;
      longint done;
      transfer(0, offset, 0, 4'h0, value, slverr, done, chain);
      if (slverr) begin
        errors++;
        $error("read of 0x%03x of chain %0d completed with PSLVERR", offset, chain);
      end
    endtask

    // A read whose PSLVERR the caller judges
    task automatic read_status(int unsigned offset, output bit [31:0] value, output bit slverr,
                               input int chain = 0);
      longint done;
      transfer(0, offset, 0, 4'h0, value, slverr, done, chain);
    endtask

    task automatic write64(string name, int unsigned offset, bit [63:0] value, input int chain = 0);
      write_quiet({name, "_LO"}, offset, value[31:0], chain);
      write_quiet({name, "_HI"}, offset + 4, value[63:32], chain);
    endtask

    task automatic wait_cycle(longint cycle);
      while (bus.cycle < cycle) @(posedge bus.clk);
    endtask

    // CONFIGURATION
    task automatic set_ctrl(bit [31:0] value, output longint done, input int chain = 0);
      ctrl[chain] = value;
      write("CTRL", CTRL, value, done, chain);
    endtask

    task automatic frame_config(int modulation, int wiener_set, int zc_root, int llr_scale,
                                int backoff, input int chain = 0);
      write_quiet("FRAME_CFG0", FRAME_CFG0,
                  (32'(zc_root) << 16) | (32'(wiener_set) << 4) | 32'(modulation), chain);
      write_quiet("FRAME_CFG1", FRAME_CFG1, (32'(backoff) << 16) | 32'(llr_scale), chain);
    endtask

    task automatic tx_epoch(longint epoch_samples, input int chain = 0);
      write64("TX_EPOCH", TX_EPOCH_LO, (64'(host_t(epoch_samples)) << 16) - 64'(epoch_shift),
              chain);
    endtask

    // Ephemeris staging registers from a fit; start in cycles of the testbench
    task automatic stage_segment(tb_ephem_fit fit, longint start_cycle, output longint doppler[4],
                                 output longint delay[4], input int chain = 0);
      bit [63:0] start_t = 64'(host_t(start_cycle)) << 16;
      for (int k = 0; k < 4; k++) begin
        doppler[k] = round_long(fit.doppler[k] * 18446744073709551616.0);
        delay[k]   = round_long(fit.delay[k] * 1099511627776.0);
      end
      write64("EPH_START", EPH_START_LO, start_t, chain);
      for (int k = 0; k < 4; k++)
        write64($sformatf("EPH_DOPPLER%0d", k), EPH_DOPPLER0_LO + 8 * k, doppler[k], chain);
      for (int k = 0; k < 4; k++)
        write64($sformatf("EPH_DELAY%0d", k), EPH_DELAY0_LO + 8 * k, delay[k], chain);
    endtask

    // Arm one fitted segment
    task automatic arm_segment(tb_ephem_fit fit, longint start_cycle, input int chain = 0);
      longint doppler[4];
      longint delay[4];
      bit [63:0] start_t = 64'(host_t(start_cycle)) << 16;
      longint done;
      stage_segment(fit, start_cycle, doppler, delay, chain);
      write("EPH_CMD", EPH_CMD, 32'h1, done, chain);
      $fdisplay(eph_fd[chain], "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", done, start_t, doppler[0],
                doppler[1], doppler[2], doppler[3], delay[0], delay[1], delay[2], delay[3]);
    endtask

    // SWITCH TABLE
    // Staging registers of one switch; times in cycles of the testbench
    task automatic stage_switch(longint apply_cycle, bit [31:0] config_word, longint epoch_cycle);
      write64("SW_TIME", SW_TIME_LO, 64'(host_t(apply_cycle)) << 16);
      write64("SW_TX_EPOCH", SW_TX_EPOCH_LO, (64'(host_t(epoch_cycle)) << 16) - 64'(epoch_shift));
      write_quiet("SW_CFG", SW_CFG, config_word);
    endtask

    // A command write that completes in the given cycle, or as soon after it as the bus allows
    task automatic command_at(string name, int unsigned offset, bit [31:0] value, longint cycle,
                              output longint done, input int chain = 0);
      wait_cycle(cycle - 2);
      write(name, offset, value, done, chain);
    endtask

    task automatic read64(int unsigned offset, output bit [63:0] value, input int chain = 0);
      bit [31:0] low, high;
      read(offset, low, chain);
      read(offset + 4, high, chain);
      value = {high, low};
    endtask

    // T from TB_T_LO and TB_T_HI, with the cycle in which the low half was read
    task automatic read_t(output bit [63:0] value, output longint cycle);
      bit [31:0] low, high;
      bit slverr;
      transfer(0, TB_T_LO, 0, 4'h0, low, slverr, cycle);
      read(TB_T_HI, high);
      value = {high, low};
    endtask

    // EVENT FIFO
    // Head entry, then its pop
    task automatic pop_event(output bit [31:0] code, output bit [63:0] stamp,
                             output bit [31:0] data);
      read(EVQ_CODE, code);
      read(EVQ_T_LO, stamp[31:0]);
      read(EVQ_T_HI, stamp[63:32]);
      read(EVQ_DATA, data);
      write_quiet("EVQ_POP", EVQ_POP, 32'h1);
    endtask
  endclass

endpackage
