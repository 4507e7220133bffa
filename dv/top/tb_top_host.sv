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
    int regs_fd;
    int eph_fd;
    longint origin;  // cycle of the last block reset release, T = 0 there
    bit [31:0] ctrl;
    int errors;

    function new(virtual tb_host_if bus, int regs_fd, int eph_fd);
      this.bus = bus;
      this.regs_fd = regs_fd;
      this.eph_fd = eph_fd;
      origin = 0;
      ctrl = 0;
      errors = 0;
    endfunction

    // Host T of a cycle, in samples
    function longint host_t(longint cycle);
      return cycle - origin;
    endfunction

    // BUS
    // Tasks start in the time step of a clock edge and return in one, so
    // that transfers run back to back.
    task automatic idle();
      bus.psel <= 0;
      bus.penable <= 0;
      bus.pwrite <= 0;
      bus.paddr <= 0;
      bus.pwdata <= 0;
      bus.pstrb <= 0;
      bus.pprot <= 0;
    endtask

    task automatic transfer(bit write, int unsigned offset, bit [31:0] wdata, bit [3:0] strobe,
                            output bit [31:0] rdata, output bit slverr, output longint done);
      bus.psel <= 1;
      bus.penable <= 0;
      bus.pwrite <= write;
      bus.paddr <= 16'(offset);
      bus.pwdata <= wdata;
      bus.pstrb <= write ? strobe : 4'h0;
      bus.pprot <= 3'b000;
      @(posedge bus.clk);
      bus.penable <= 1;
      do @(posedge bus.clk); while (!bus.pready);
      rdata  = bus.prdata;
      slverr = bus.pslverr;
      done   = bus.cycle;
      idle();
    endtask

    // Write one register and log it; returns the cycle in which it completed
    task automatic write(string name, int unsigned offset, bit [31:0] value, output longint done);
      bit [31:0] rdata;
      bit slverr;
      transfer(1, offset, value, 4'hF, rdata, slverr, done);
      $fdisplay(regs_fd, "%0d %s %0d", done, name, value);
      if (slverr) begin
        errors++;
        $error("write of %s (0x%03x) completed with PSLVERR", name, offset);
      end
    endtask

    task automatic write_quiet(string name, int unsigned offset, bit [31:0] value);
      longint done;
      write(name, offset, value, done);
    endtask

    task automatic read(int unsigned offset, output bit [31:0] value);
      bit slverr;
      longint done;
      transfer(0, offset, 0, 4'h0, value, slverr, done);
      if (slverr) begin
        errors++;
        $error("read of 0x%03x completed with PSLVERR", offset);
      end
    endtask

    task automatic write64(string name, int unsigned offset, bit [63:0] value);
      write_quiet({name, "_LO"}, offset, value[31:0]);
      write_quiet({name, "_HI"}, offset + 4, value[63:32]);
    endtask

    task automatic wait_cycle(longint cycle);
      while (bus.cycle < cycle) @(posedge bus.clk);
    endtask

    // CONFIGURATION
    task automatic set_ctrl(bit [31:0] value, output longint done);
      ctrl = value;
      write("CTRL", CTRL, value, done);
    endtask

    task automatic frame_config(int modulation, int wiener_set, int zc_root, int llr_scale,
                                int backoff);
      write_quiet("FRAME_CFG0", FRAME_CFG0,
                  (32'(zc_root) << 16) | (32'(wiener_set) << 4) | 32'(modulation));
      write_quiet("FRAME_CFG1", FRAME_CFG1, (32'(backoff) << 16) | 32'(llr_scale));
    endtask

    task automatic tx_epoch(longint epoch_samples);
      write64("TX_EPOCH", TX_EPOCH_LO, 64'(host_t(epoch_samples)) << 16);
    endtask

    // Arm one fitted segment; start in cycles of the testbench
    task automatic arm_segment(tb_ephem_fit fit, longint start_cycle);
      longint doppler[4];
      longint delay[4];
      bit [63:0] start_t = 64'(host_t(start_cycle)) << 16;
      longint done;
      for (int k = 0; k < 4; k++) begin
        doppler[k] = round_long(fit.doppler[k] * 18446744073709551616.0);
        delay[k]   = round_long(fit.delay[k] * 1099511627776.0);
      end
      write64("EPH_START", EPH_START_LO, start_t);
      for (int k = 0; k < 4; k++)
        write64($sformatf("EPH_DOPPLER%0d", k), EPH_DOPPLER0_LO + 8 * k, doppler[k]);
      for (int k = 0; k < 4; k++)
        write64($sformatf("EPH_DELAY%0d", k), EPH_DELAY0_LO + 8 * k, delay[k]);
      write("EPH_CMD", EPH_CMD, 32'h1, done);
      $fdisplay(eph_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", done, start_t, doppler[0],
                doppler[1], doppler[2], doppler[3], delay[0], delay[1], delay[2], delay[3]);
    endtask

    task automatic read64(int unsigned offset, output bit [63:0] value);
      bit [31:0] low, high;
      read(offset, low);
      read(offset + 4, high);
      value = {high, low};
    endtask
  endclass

endpackage
