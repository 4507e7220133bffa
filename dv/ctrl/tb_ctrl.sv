// Control-plane testbench: registers, event FIFO, switch table, interrupts and metrics at the top-level ports.
`timescale 1ps / 1ps
`ifndef CTRL_CHAINS
`define CTRL_CHAINS 1
`endif
// Hierarchy of a chain's ingest slot and mode machine, which a few cases observe or drive
`ifndef CTRL_CHAIN_PATH
`define CTRL_CHAIN_PATH(c) dut.g_chain[c].u_chain
`endif
`ifndef CTRL_MODE_PATH
`define CTRL_MODE_PATH(c) `CTRL_CHAIN_PATH(c).u_mode
`endif
module tb_ctrl;
  import tb_top_pkg::*;

  localparam int CHAINS = `CTRL_CHAINS;
  localparam int SW_TABLE = 4 * CHAINS;  // switch-table entries
  localparam int PERIOD_PS = 2500;
  localparam longint MIN_LEAD = 65536;  // samples
  localparam longint FRAME = 589824;  // samples
  localparam int EVQ_DEPTH = 32;
  localparam int EVENT_SLACK = 4;  // cycles accepted after the earliest raise cycle
  localparam longint SEGMENT_LEAD = 70000;  // first segment start after a release

  localparam int ACCESS_RW = 0;
  localparam int ACCESS_RO = 1;
  localparam int ACCESS_WO = 2;
  localparam int ACCESS_W1C = 3;

  // EVENT CODES
  localparam int EV_MODE_CHANGE = 'h01;
  localparam int EV_PPS_MISSING = 'h02;
  localparam int EV_PPS_OUTLIER = 'h03;
  localparam int EV_EPOCH_LOADED = 'h04;
  localparam int EV_SEG_ACTIVATED = 'h05;
  localparam int EV_SEG_REJECTED = 'h06;
  localparam int EV_SEG_DISCARDED = 'h08;
  localparam int EV_SW_APPLIED = 'h09;
  localparam int EV_SW_REJECTED = 'h0A;
  localparam int EV_SW_CANCELLED = 'h0B;
  localparam int EV_ACQ_DONE = 'h0C;
  localparam int EV_ACQ_FAIL = 'h0D;
  localparam int EV_FRAME_CUT = 'h12;
  localparam int EV_FRAME_REFUSED = 'h13;
  localparam int EV_HANDOVER_NOT_READY = 'h14;

  // RECEIVER MODES
  localparam int MODE_DISABLED = 0;
  localparam int MODE_ACQUIRE = 1;
  localparam int MODE_SYNC = 2;
  localparam int MODE_TRACK = 3;

  // STICKY BITS
  localparam int ERR_SEG_REJECTED = 0;
  localparam int ERR_PPS_OUTLIER = 2;
  localparam int ERR_DROP = 4;
  localparam int ERR_SW_REJECTED = 11;
  localparam int ERR_ACQ_FAIL = 12;
  localparam int ERR_EVQ_OVERFLOW = 15;
  localparam int EVT_MODE_CHANGE = 0;
  localparam int EVT_SEG_ACTIVATED = 2;
  localparam int EVT_SW_APPLIED = 4;
  localparam int EVT_ACQ_DONE = 5;
  localparam int EVT_METRICS_READY = 6;
  localparam int EVT_EVQ_NOT_EMPTY = 7;
  localparam int EVT_EVQ_LEVEL = 8;
  localparam int EVT_FRAME_CUT = 9;
  localparam int EVT_FRAME_REFUSED = 10;
  localparam int EVT_HANDOVER_NOT_READY = 11;
  localparam int STATUS_DP_RESET_ACTIVE = 9;
  localparam int STATUS_SERVING = 12;

  // CTRL AND COMMAND FIELDS
  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_DP_RESET = 32'h2;
  localparam bit [31:0] CTRL_ACQ_BYPASS = 32'h4;
  localparam bit [31:0] EPH_ARM = 32'h1;
  localparam bit [31:0] EPH_CANCEL = 32'h2;
  localparam bit [31:0] SW_ARM = 32'h1;
  localparam bit [31:0] SW_CANCEL = 32'h2;
  localparam bit [31:0] SW_CLEAR_ALL = 32'h100;
  localparam bit [31:0] SW_SATELLITE = 32'h1;
  localparam bit [31:0] SW_HANDOVER = 32'h8;
  localparam int SW_CHAIN_BIT = 12;
  localparam bit [31:0] SW_REASON_LATE = 32'h1;
  localparam bit [31:0] SW_REASON_CONFLICT = 32'h2;
  localparam bit [31:0] SW_REASON_FULL = 32'h4;
  localparam bit [31:0] SW_REASON_ABSENT = 32'h8;

  // SW_STATUS fields
  localparam bit [31:0] SW_ARMED_MASK = 32'hF00F;
  localparam bit [31:0] SW_INDEX_MASK = 32'h70;
  localparam int SW_LAST_REJECTED = 8;
  localparam int SW_LAST_LATE = 9;
  localparam int SW_LAST_CONFLICT = 10;
  localparam int SW_LAST_ABSENT = 11;

  // Entry e of the table in its SW_STATUS position
  function automatic bit [31:0] armed_bits(bit [7:0] entries);
    return {16'h0, entries[7:4], 8'h0, entries[3:0]};
  endfunction

  function automatic bit [7:0] armed_of(bit [31:0] status);
    return {status[15:12], status[3:0]};
  endfunction

  function automatic int last_index(bit [31:0] status);
    return int'(status[6:4]);
  endfunction

  // REGISTER TABLE
  typedef struct {
    int unsigned offset;
    string name;
    int access;
    bit [31:0] reset;
    bit [31:0] mask;
    bit implemented;
    bit per_chain;  // in every chain's window, or else in the common block
  } register_t;

  register_t registers[$];
  int register_index[string];

  function automatic void add_register(int unsigned offset, string name, int access,
                                       bit [31:0] reset, bit [31:0] mask, bit implemented,
                                       bit per_chain);
    register_t entry;
    entry.offset = offset;
    entry.name = name;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    entry.implemented = implemented;
    entry.per_chain = per_chain;
    register_index[name] = registers.size();
    registers.push_back(entry);
  endfunction

  // Offsets, reset values and field masks of the C register header
  typedef struct {
    int unsigned offset;
    bit [31:0]   reset;
  } header_entry_t;

  header_entry_t header_entries[string];
  bit [31:0] header_field_masks[string][$];

  function automatic void add_header(string name, int unsigned offset, bit [31:0] reset);
    header_entries[name] = '{offset, reset};
  endfunction

  function automatic void add_header_field(string name, bit [31:0] mask);
    header_field_masks[name].push_back(mask);
  endfunction

  `include "regtable.svh"

  // Byte address of a register in the window of a chain; common registers have one address
  function automatic int unsigned addr(string name, int chain = 0);
    if (!register_index.exists(name)) $fatal(1, "register %s is not in the register map", name);
    if (chain != 0 && !registers[register_index[name]].per_chain)
      $fatal(1, "register %s is common and has no address in window %0d", name, chain);
    return registers[register_index[name]].offset + chain * window_stride();
  endfunction

  // Register at a byte address of the build, or -1 for an unmapped address
  function automatic int register_at(int unsigned offset);
    int chain = offset / window_stride();
    int unsigned offset_in_window = offset % window_stride();
    if (chain >= CHAINS) return -1;
    foreach (registers[n])
    if (registers[n].offset == offset_in_window && (chain == 0 || registers[n].per_chain)) return n;
    return -1;
  endfunction

  function automatic bit mapped(int unsigned offset);
    return register_at(offset) >= 0;
  endfunction

  // Value of a register after i_rst_n: its reset value, with SERVING only in chain 0's STATUS
  function automatic bit [31:0] value_after_reset(int n, int chain);
    if (registers[n].access == ACCESS_WO) return 32'h0;
    if (registers[n].name == "STATUS")
      return (chain == 0) ? registers[n].reset : registers[n].reset & ~(32'h1 << STATUS_SERVING);
    return registers[n].reset;
  endfunction

  // CLOCK AND PORTS
  logic clk = 0;
  always #(PERIOD_PS / 2) clk = ~clk;

  logic rst_n;
  logic pps;
  logic [CHAINS-1:0] rx_tvalid;
  logic [CHAINS-1:0][31:0] rx_tdata;
  logic llr_tvalid;
  logic llr_tready;
  logic [47:0] llr_tdata;
  logic llr_tlast;
  logic [31:0] llr_tuser;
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
  logic obs_valid;
  logic [31:0] obs_data;
  logic [11:0] obs_bin;
  logic [23:0] obs_tag;
  logic obs_chain;

  // The time-base cases run on a shortened second, scaled as in the time-base testbench
`ifdef CTRL_SHORT_SECOND
  localparam int unsigned PPS_PERIOD = 200_000;
  localparam int unsigned PPS_ACQ_WINDOW = 40;
  localparam int unsigned PPS_KP_SHIFT = 13;
  localparam int unsigned PPS_KI_SHIFT = 19;
  localparam int unsigned PPS_FREQ_SHIFT = 9;
`else
  localparam int unsigned PPS_PERIOD = 400_000_000;
  localparam int unsigned PPS_ACQ_WINDOW = 50_000;
  localparam int unsigned PPS_KP_SHIFT = 24;
  localparam int unsigned PPS_KI_SHIFT = 30;
  localparam int unsigned PPS_FREQ_SHIFT = 20;
`endif

  cup_rx_top #(
      .RX_CHAINS (CHAINS),
      .PPS_PERIOD(PPS_PERIOD),
      .ACQ_WINDOW(PPS_ACQ_WINDOW),
      .KP_SHIFT  (PPS_KP_SHIFT),
      .KI_SHIFT  (PPS_KI_SHIFT),
      .FREQ_SHIFT(PPS_FREQ_SHIFT)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_pps        (pps),
      .i_rx_tvalid  (rx_tvalid),
      .i_rx_tdata   (rx_tdata),
      .o_llr_tvalid (llr_tvalid),
      .i_llr_tready (llr_tready),
      .o_llr_tdata  (llr_tdata),
      .o_llr_tlast  (llr_tlast),
      .o_llr_tuser  (llr_tuser),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_pready (pready),
      .o_apb_prdata (prdata),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq),
      .o_obs_valid  (obs_valid),
      .o_obs_data   (obs_data),
      .o_obs_bin    (obs_bin),
      .o_obs_tag    (obs_tag),
      .o_obs_chain  (obs_chain)
  );

  // CYCLES AND TIME
  // Right after a clock edge, cycle is the number of the cycle that just
  // ended and every port still shows that cycle's values.
  longint cycle = -1;
  longint origin;  // first cycle after the last block-reset release
  longint watchdog = 20_000_000;
  int failures;
  string test_case;
  tb_rng rng;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit [63:0] t_of(longint at);
    return 64'(at - origin) << 16;
  endfunction

  function automatic longint cycle_of(bit [63:0] stamp);
    return longint'(stamp >> 16) + origin;
  endfunction

  function automatic void fail(string text);
    failures++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  task automatic tick(longint count = 1);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until(longint at);
    while (cycle < at) @(posedge clk);
  endtask

  // SWITCH-FLAGGED SLOTS
  // Every ingest slot that carries the switch flag, with T of the slot before it
  typedef struct {
    bit [63:0] t;
    bit [63:0] t_before;
    int chain;
  } flagged_slot_t;

  flagged_slot_t flagged[$];

  for (genvar c = 0; c < CHAINS; c++) begin : g_probe
    cup_pkg::slot_t probe_slot;
    bit [63:0] slot_t_before;

    assign probe_slot = `CTRL_CHAIN_PATH(c).slot;

    always @(posedge clk) begin
      flagged_slot_t item;
      if (rst_n === 1'b1 && probe_slot.sw === 1'b1) begin
        item.t = probe_slot.t;
        item.t_before = slot_t_before;
        item.chain = c;
        flagged.push_back(item);
      end
      slot_t_before = probe_slot.t;
    end
  end

  // PORT MONITOR
  bit in_reset_before;
  bit irq_watch;
  bit irq_log[longint];
  int source_kind[CHAINS];  // 0 idle, 1 noise
  real noise_sigma;
  longint noise_until;  // last cycle of noise, or -1 for no end
  tb_channel channel;
  bit channel_on;
  bit [CHAINS-1:0] channel_chains;  // inputs that carry the channel
  longint gap_from;
  longint gap_to;
  longint drive_at[CHAINS];  // one valid sample is driven in this cycle

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if (pready !== 1'b0) fail("PREADY high inside the block reset");
      if (in_reset_before && irq !== 1'b0)
        fail("o_irq high after the first edge of the block reset");
      if (in_reset_before && llr_tvalid !== 1'b0) fail("LLR TVALID high inside the block reset");
      in_reset_before = 1;
    end else begin
      in_reset_before = 0;
      if ($isunknown(irq)) fail("o_irq unknown");
      if ($isunknown(pready)) fail("PREADY unknown");
      if (irq_watch) irq_log[cycle] = irq;
    end
    if (cycle > watchdog) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  // LLR OUTPUT
  // Every delivered symbol, with the cycle of its last beat
  typedef struct {
    longint done;
    bit [31:0] tuser;
  } llr_symbol_t;

  int llr_symbols;
  llr_symbol_t llr_log[$];

  always @(posedge clk)
    if (rst_n === 1'b1 && llr_tvalid && llr_tready && llr_tlast) begin
      llr_symbols++;
      llr_log.push_back('{cycle, llr_tuser});
    end

  // SAMPLE INPUT
  always @(posedge clk) begin
    shortint sample_i, sample_q;
    shortint channel_i, channel_q;
    bit valid;
    longint next;
    next = cycle + 1;
    // The channel's cycle 0 is the second cycle after the release, whatever
    // the order of processes at the release edge.
    if (channel_on && channel != null && rst_n === 1'b1) channel.receive(channel_i, channel_q);
    for (int c = 0; c < CHAINS; c++) begin
      sample_i = 0;
      sample_q = 0;
      valid = 0;
      if (channel_on && channel != null && rst_n === 1'b1 && channel_chains[c]) begin
        sample_i = channel_i;
        sample_q = channel_q;
        valid = !(next >= gap_from && next <= gap_to);
      end else if (source_kind[c] == 1 && (noise_until < 0 || next <= noise_until)) begin
        sample_i = saturate16(noise_sigma * rng.gauss());
        sample_q = saturate16(noise_sigma * rng.gauss());
        valid = 1;
      end
      if (next == drive_at[c]) valid = 1;
      rx_tvalid[c] <= valid;
      rx_tdata[c]  <= valid ? {sample_q, sample_i} : 32'h0;
    end
  end

  // APB HOST
  bit [31:0] ctrl_value[CHAINS];
  longint last_done;
  bit bus_busy;  // a transfer owns the bus

  // The bus goes idle at the falling edge after a transfer, unless the next
  // one has started. Verilator 5.052 commits two nonblocking writes of one
  // variable in one time step in source order, so the idle of one transfer and
  // the setup of the next must never meet in the edge that ends the first.
  always @(negedge clk) if (!bus_busy && psel) bus_idle();

  task automatic bus_idle();
    psel <= 0;
    penable <= 0;
    pwrite <= 0;
    paddr <= 0;
    pwdata <= 0;
    pstrb <= 0;
    pprot <= 0;
  endtask

  // APB DRIVER
  // The coverage build copies a task with timing controls into every place
  // that calls it, so the access tasks only post a request to this one
  // process and wait for it. A request posted right after an edge has its
  // setup phase in cycle + 1.
  typedef struct {
    bit write;
    bit named;  // offset of name in the window of chain
    int unsigned offset;
    bit [31:0] data;
    bit [3:0] strobe;
    bit [2:0] prot;
    bit error_expected;
    bit compare;  // check the read data under mask
    bit [31:0] mask;
    bit [31:0] expected;
    string name;
    string why;
    int chain;
  } request_t;

  request_t request;
  bit request_pending;
  bit [31:0] response;

  initial begin : apb_driver
    int waits;
    bit [31:0] rdata;
    bit slverr;
    request_pending = 0;
    forever begin
      wait (request_pending);
      if (request.named) request.offset = addr(request.name, request.chain);

      // Setup and access phases
      waits = 0;
      bus_busy = 1;
      psel <= 1;
      penable <= 0;
      pwrite <= request.write;
      paddr <= 16'(request.offset);
      pwdata <= request.data;
      pstrb <= request.write ? request.strobe : 4'h0;
      pprot <= request.prot;
      @(posedge clk);
      penable <= 1;
      @(posedge clk);
      while (pready !== 1'b1) begin
        waits++;
        if (waits > 8) $fatal(1, "APB access to 0x%04x never completed", request.offset);
        @(posedge clk);
      end
      rdata = prdata;
      slverr = pslverr;
      last_done = cycle;
      if (waits != (request.write ? 0 : 1))
        fail($sformatf(
             "%s of 0x%04x took %0d wait states",
             request.write ? "write" : "read",
             request.offset,
             waits
             ));
      bus_busy = 0;

      // Response checks
      if (slverr !== request.error_expected)
        fail($sformatf(
             "%s of 0x%04x: PSLVERR %b, expected %b",
             request.write ? "write" : "read",
             request.offset,
             slverr,
             request.error_expected
             ));
      if (!request.write && request.error_expected && rdata != 0)
        fail($sformatf("read of 0x%04x with PSLVERR returned 0x%08x", request.offset, rdata));
      if (request.compare && (rdata & request.mask) != (request.expected & request.mask))
        fail($sformatf(
             "%s: %s of window %0d reads 0x%08x, expected 0x%08x under mask 0x%08x",
             request.why,
             request.name,
             request.chain,
             rdata,
             request.expected,
             request.mask
             ));

      if (request.named && request.write && request.name == "CTRL")
        ctrl_value[request.chain] = request.data;
      response = rdata;
      request_pending = 0;
    end
  end

  // PPROT is drawn in the calling process, because the noise source draws
  // from the same generator in the same time step and the order must hold.
  task automatic post();
    request.prot = 3'(rng.below(8));
    request_pending = 1;
    wait (!request_pending);
  endtask

  task automatic write_offset(int unsigned offset, bit [31:0] value, bit [3:0] strobe,
                              bit error_expected);
    request.write = 1;
    request.named = 0;
    request.offset = offset;
    request.data = value;
    request.strobe = strobe;
    request.error_expected = error_expected;
    request.compare = 0;
    post();
  endtask

  task automatic read_offset(int unsigned offset, output bit [31:0] value,
                             input bit error_expected);
    request.write = 0;
    request.named = 0;
    request.offset = offset;
    request.data = 0;
    request.error_expected = error_expected;
    request.compare = 0;
    post();
    value = response;
  endtask

  // Registers by name; chain picks the window of a chain register
  task automatic write(string name, bit [31:0] value, input int chain = 0);
    request.write = 1;
    request.named = 1;
    request.name = name;
    request.chain = chain;
    request.data = value;
    request.strobe = 4'hF;
    request.error_expected = 0;
    request.compare = 0;
    post();
  endtask

  task automatic read(string name, output bit [31:0] value, input int chain = 0);
    request.write = 0;
    request.named = 1;
    request.name = name;
    request.chain = chain;
    request.data = 0;
    request.error_expected = 0;
    request.compare = 0;
    post();
    value = response;
  endtask

  task automatic write64(string name, bit [63:0] value, input int chain = 0);
    write({name, "_LO"}, value[31:0], chain);
    write({name, "_HI"}, value[63:32], chain);
  endtask

  task automatic read64(string name, output bit [63:0] value, input int chain = 0);
    bit [31:0] low, high;
    read({name, "_LO"}, low, chain);
    read({name, "_HI"}, high, chain);
    value = {high, low};
  endtask

  // A write that completes exactly in cycle done
  task automatic write_at(longint done, string name, bit [31:0] value, input int chain = 0);
    if (cycle > done - 2) $fatal(1, "write of %s due in cycle %0d is too late", name, done);
    wait_until(done - 2);
    write(name, value, chain);
    if (last_done != done)
      fail($sformatf("write of %s completed in %0d, not %0d", name, last_done, done));
  endtask

  // A read whose first access cycle is exactly at
  task automatic read_at(longint at, string name, output bit [31:0] value, input int chain = 0);
    if (cycle > at - 2) $fatal(1, "read of %s due in cycle %0d is too late", name, at);
    wait_until(at - 2);
    read(name, value, chain);
    if (last_done != at + 1) fail($sformatf("read of %s completed in %0d", name, last_done));
  endtask

  task automatic expect_value(string name, bit [31:0] mask, bit [31:0] value, string why,
                              input int chain = 0);
    request.write = 0;
    request.named = 1;
    request.name = name;
    request.chain = chain;
    request.data = 0;
    request.error_expected = 0;
    request.compare = 1;
    request.mask = mask;
    request.expected = value;
    request.why = why;
    post();
  endtask

  task automatic expect_bit(string name, int position, bit value, string why, input int chain = 0);
    expect_value(name, 32'h1 << position, 32'(value) << position, why, chain);
  endtask

  task automatic clear_sticky(int chain = 0);
    write("ERR_STATUS", 32'hFFFF, chain);
    write("EVT_STATUS", 32'hFFF, chain);
  endtask

  // EVENT MODEL
  // Expected entries in FIFO order. An optional entry may be absent. Entries
  // of one group may appear in any order among themselves.
  typedef struct {
    int code;
    int chain;
    bit [31:0] data;
    bit [31:0] care;
    longint first;
    longint last;
    bit optional;
    int group;
    string what;
  } expected_event_t;

  typedef struct {
    int code;
    int chain;
    bit [31:0] data;
    bit [63:0] stamp;
  } event_t;

  expected_event_t expected[$];
  bit background[int];  // codes checked by their own rule
  event_t background_seen[$];
  event_t popped[$];
  bit [63:0] previous_stamp;
  int previous_code;
  int previous_chain;
  int model_count;  // entries the model puts in the FIFO
  longint model_drops;

  function automatic void expect_event(int code, bit [31:0] data, longint first, longint span,
                                       string what, bit optional = 0, int group = 0,
                                       bit [31:0] care = 32'hFFFFFFFF, int chain = 0);
    expected_event_t entry;
    entry.code = code;
    entry.chain = chain;
    entry.data = data;
    entry.care = care;
    entry.first = first;
    entry.last = first + span;
    entry.optional = optional;
    entry.group = group;
    entry.what = what;
    expected.push_back(entry);
  endfunction

  function automatic bit [31:0] entry_word(int code, int index);
    return event_data_is_mask(code) ? (32'h1 << index) : 32'(index);
  endfunction

  function automatic bit fits(expected_event_t entry, int code, int chain, bit [31:0] data);
    return entry.code == code && entry.chain == chain &&
        (entry.data & entry.care) == (data & entry.care);
  endfunction

  // Events of one cycle come in code order, and within one code chain 0 first
  function automatic void check_event(int code, int chain, bit [31:0] data, bit [63:0] stamp);
    event_t seen;
    int found = -1;
    seen.code  = code;
    seen.chain = chain;
    seen.data  = data;
    seen.stamp = stamp;
    popped.push_back(seen);
    $display("event 0x%02x chain %0d data 0x%08x T 0x%016x (cycle %0d)", code, chain, data, stamp,
             cycle_of(stamp));

    if (stamp[15:0] != 0)
      fail($sformatf("event 0x%02x stamp 0x%016x is not a whole sample", code, stamp));
    if (chain >= CHAINS) fail($sformatf("event 0x%02x names chain %0d", code, chain));
    if (popped.size() > 1) begin
      if ($signed(stamp - previous_stamp) < 0)
        fail($sformatf("event 0x%02x stamped before the entry ahead of it", code));
      else if (stamp == previous_stamp &&
               (code < previous_code || (code == previous_code && chain <= previous_chain)))
        fail($sformatf(
             "events 0x%02x of chain %0d and 0x%02x of chain %0d of one cycle out of order",
             previous_code,
             previous_chain,
             code,
             chain
             ));
    end
    previous_stamp = stamp;
    previous_code  = code;
    previous_chain = chain;

    if (background.exists(code)) begin
      background_seen.push_back(seen);
      return;
    end
    while (expected.size() > 0) begin
      if (fits(expected[0], code, chain, data)) begin
        found = 0;
        break;
      end
      if (expected[0].group != 0) begin
        for (int n = 1; n < expected.size() && expected[n].group == expected[0].group; n++)
        if (fits(expected[n], code, chain, data)) begin
          found = n;
          break;
        end
        if (found >= 0) break;
      end
      if (!expected[0].optional) break;
      $display("optional event 0x%02x (%s) absent", expected[0].code, expected[0].what);
      expected.delete(0);
    end
    if (found < 0) begin
      if (expected.size() == 0)
        fail($sformatf("unexpected event 0x%02x of chain %0d data 0x%08x", code, chain, data));
      else begin
        fail($sformatf(
             "event 0x%02x of chain %0d data 0x%08x where 0x%02x of chain %0d data 0x%08x (%s) was expected",
             code,
             chain,
             data,
             expected[0].code,
             expected[0].chain,
             expected[0].data,
             expected[0].what
             ));
        expected.delete(0);
      end
      return;
    end
    if (cycle_of(stamp) < expected[found].first || cycle_of(stamp) > expected[found].last)
      fail($sformatf(
           "event 0x%02x (%s) stamped in cycle %0d, expected %0d to %0d",
           code,
           expected[found].what,
           cycle_of(
               stamp
           ),
           expected[found].first,
           expected[found].last
           ));
    else
      $display(
          "event 0x%02x (%s) raised %0d cycles after cycle %0d",
          code,
          expected[found].what,
          cycle_of(
              stamp
          ) - expected[found].first,
          expected[found].first
      );
    expected.delete(found);
  endfunction

  function automatic void expect_all_seen(string where);
    foreach (expected[n])
    if (!expected[n].optional)
      fail($sformatf(
           "%s: event 0x%02x data 0x%08x (%s) never read",
           where,
           expected[n].code,
           expected[n].data,
           expected[n].what
           ));
    expected.delete();
  endfunction

  task automatic read_head(output int code, output bit [31:0] data, output bit [63:0] stamp,
                           output bit valid, output int chain);
    bit [31:0] value, low, high;
    read("EVQ_CODE", value);
    valid = value[31];
    code  = int'(value[7:0]);
    chain = int'(value[9:8]);
    if (value[30:10] != 0) fail($sformatf("EVQ_CODE 0x%08x has reserved bits set", value));
    read("EVQ_T_LO", low);
    read("EVQ_T_HI", high);
    read("EVQ_DATA", data);
    stamp = {high, low};
  endtask

  task automatic check_evq_status(int count, string where);
    bit [31:0] value;
    read("EVQ_STATUS", value);
    if (value != ((32'(count == EVQ_DEPTH) << 9) | (32'(count == 0) << 8) | 32'(count)))
      fail($sformatf("%s: EVQ_STATUS 0x%08x, expected %0d entries", where, value, count));
  endtask

  // Read and pop every entry; the model count is checked when no background code runs
  task automatic drain(string where, bit check_count = 1);
    bit [31:0] status, data;
    bit [63:0] stamp;
    int code;
    int chain;
    bit valid;
    int count;
    read("EVQ_STATUS", status);
    count = int'(status[5:0]);
    if (status[8] != (count == 0) || status[9] != (count == EVQ_DEPTH))
      fail($sformatf("%s: EVQ_STATUS 0x%08x flags disagree with its count", where, status));
    if (check_count && count != model_count)
      fail($sformatf("%s: EVQ_STATUS count %0d, model %0d", where, count, model_count));
    for (int n = 0; n < count; n++) begin
      read_head(code, data, stamp, valid, chain);
      if (!valid) fail($sformatf("%s: head entry %0d not valid", where, n));
      write("EVQ_POP", 32'h1);
      check_event(code, chain, data, stamp);
    end
    model_count = 0;
    expect_all_seen(where);
  endtask

  task automatic expect_drops(string where);
    bit [31:0] value;
    read("EVQ_DROP_COUNT", value);
    if (value != model_drops)
      fail($sformatf("%s: EVQ_DROP_COUNT %0d, model %0d", where, value, model_drops));
  endtask

  // Expected entry that also lands in the model count, dropped when the FIFO is full
  function automatic void push_event(int code, bit [31:0] data, longint first, string what,
                                     int group = 0, int chain = 0);
    if (model_count >= EVQ_DEPTH) begin
      model_drops++;
      return;
    end
    model_count++;
    expect_event(code, data, first, EVENT_SLACK, what, 0, group, 32'hFFFFFFFF, chain);
  endfunction

  // RESETS
  task automatic block_reset(int length);
    rst_n <= 0;
    tick(length);
    rst_n <= 1;
    origin = cycle + 1;
    foreach (ctrl_value[c]) ctrl_value[c] = 0;
    model_count = 0;
    model_drops = 0;
    expected.delete();
    popped.delete();
  endtask

  // DP_RESET of one chain set in cycle set_done and cleared in clear_done
  task automatic datapath_reset(longint length, output longint set_done, output longint clear_done,
                                input int chain = 0);
    bit [31:0] running = ctrl_value[chain];
    write("CTRL", running | CTRL_DP_RESET, chain);
    set_done = last_done;
    wait_until(set_done + length);
    write("CTRL", running, chain);
    clear_done = last_done;
  endtask

  // EPHEMERIS AND SWITCH HELPERS
  task automatic stage_segment(bit [63:0] start, longint doppler0, longint delay0,
                               input int chain = 0);
    write64("EPH_START", start, chain);
    write64("EPH_DOPPLER0", doppler0, chain);
    for (int k = 1; k < 4; k++) write64($sformatf("EPH_DOPPLER%0d", k), 0, chain);
    write64("EPH_DELAY0", delay0, chain);
    for (int k = 1; k < 4; k++) write64($sformatf("EPH_DELAY%0d", k), 0, chain);
  endtask

  // SW_CFG of a switch entry: a beam or satellite switch of a chain, or a HANDOVER to it
  function automatic bit [31:0] switch_cfg(bit satellite, int chain = 0, bit handover = 0);
    return (32'd1 << 16) | (satellite ? SW_SATELLITE : 32'h0) | (handover ? SW_HANDOVER : 32'h0) |
        (32'(chain) << SW_CHAIN_BIT);
  endfunction

  // Switch ARM completing in cycle done, its time lead samples after T(done)
  task automatic arm_switch_at(longint done, longint lead, bit satellite, output bit [63:0] when,
                               input int chain = 0, input bit handover = 0);
    when = t_of(done) + 64'(lead) * 65536;
    write64("SW_TIME", when);
    write64("SW_TX_EPOCH", 64'h0);
    write("SW_CFG", switch_cfg(satellite, chain, handover));
    write_at(done, "SW_CMD", SW_ARM);
  endtask

  task automatic arm_switch(longint lead, bit satellite, output bit [63:0] when,
                            input int chain = 0, input bit handover = 0);
    arm_switch_at(cycle + 40, lead, satellite, when, chain, handover);
  endtask

  task automatic switch_status(output bit [31:0] value);
    read("SW_STATUS", value);
  endtask

  // REGISTER MAP
  // Every register of every window against its reset value
  task automatic check_reset_values(string why);
    bit [31:0] value, model;
    foreach (registers[n])
      for (int chain = 0; chain < (registers[n].per_chain ? CHAINS : 1); chain++) begin
        if (registers[n].name == "TB_T_LO") continue;
        read_offset(addr(registers[n].name, chain), value, 0);
        model = value_after_reset(n, chain);
        if (value != model)
          fail($sformatf(
               "%s: %s of window %0d reads 0x%08x, specified 0x%08x",
               why,
               registers[n].name,
               chain,
               value,
               model
               ));
      end
  endtask

  task automatic case_regmap();
    bit [31:0] value, prior, later, model;
    int unmapped = 0;

    check_reset_values("after reset");

    // every unmapped word of the 16-bit address space, read and written
    for (int unsigned offset = 0; offset < 'h10000; offset += 4)
      if (!mapped(offset)) begin
        read_offset(offset, value, 1);
        write_offset(offset, rng.next(), 4'hF, 1);
        unmapped++;
      end
    $display("%0d unmapped words refused", unmapped);
    check_reset_values("after the writes to unmapped words");
    for (int low = 1; low < 4; low++) begin
      read_offset(addr("ID") + low, value, 0);
      if (value != registers[register_index["ID"]].reset)
        fail($sformatf("ID at byte address %0d reads 0x%08x", low, value));
    end

    // RW fields with byte strobes, three rounds in every window
    foreach (registers[n])
      for (int chain = 0; chain < (registers[n].per_chain ? CHAINS : 1); chain++) begin
        int unsigned offset = addr(registers[n].name, chain);
        if (registers[n].access != ACCESS_RW || registers[n].name == "CTRL") continue;
        model = registers[n].reset;
        repeat (3) begin
          bit [31:0] data = rng.next();
          bit [ 3:0] strobe = 4'(rng.below(16));
          bit [31:0] lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
          write_offset(offset, data, strobe, 0);
          model = ((model & ~lanes) | (data & lanes)) & registers[n].mask;
          read_offset(offset, value, 0);
          if (value != model)
            fail($sformatf(
                 "%s of window %0d reads 0x%08x after a write of 0x%08x with strobe %b, model 0x%08x",
                 registers[n].name,
                 chain,
                 value,
                 data,
                 strobe,
                 model
                 ));
        end
        write_offset(offset, registers[n].reset, 4'hF, 0);
      end

    // RO registers refuse writes; their value stays
    foreach (registers[n])
      for (int chain = 0; chain < (registers[n].per_chain ? CHAINS : 1); chain++) begin
        string name = registers[n].name;
        int unsigned offset = addr(name, chain);
        if (registers[n].access != ACCESS_RO || name == "TB_T_LO") continue;
        read_offset(offset, prior, 0);
        write_offset(offset, ~prior, 4'hF, 1);
        read_offset(offset, later, 0);
        if (later != prior)
          fail($sformatf(
               "%s of window %0d changed from 0x%08x to 0x%08x by a refused write",
               name,
               chain,
               prior,
               later
               ));
      end

    // CTRL fields
    for (int chain = 0; chain < CHAINS; chain++) begin
      write("CTRL", CTRL_ACQ_BYPASS, chain);
      expect_value("CTRL", 32'hFFFFFFFF, CTRL_ACQ_BYPASS, "CTRL write", chain);
      write("CTRL", 32'hFFFFFFF8, chain);
      expect_value("CTRL", 32'hFFFFFFFF, 32'h0, "CTRL reserved bits", chain);
      expect_value("STATUS", 32'hFFFFFFFF, (chain == 0) ? (32'h1 << STATUS_SERVING) : 32'h0,
                   "idle block", chain);
    end

    case_windows_random(3000);
  endtask

  // RECEIVER MODES AND MODE_CHANGE EVENTS
  task automatic mode_step(bit [31:0] ctrl, int mode_before, int mode_after, bit event_expected,
                           string what);
    bit [31:0] value;
    longint done = cycle + 3;
    write_at(done, "CTRL", ctrl);
    read_at(done + 2, "STATUS", value);
    if (mode_after == mode_before) begin
      tick(40);
      read("STATUS", value);
    end
    if (value[2:0] != mode_after)
      fail($sformatf("%s: STATUS.MODE %0d, expected %0d", what, value[2:0], mode_after));
    if (event_expected) push_event(EV_MODE_CHANGE, mode_after, done + 2, what);
  endtask

  task automatic case_modes();
    bit [31:0] value;
    longint set_done, clear_done;
    background[EV_ACQ_FAIL] = 1;

    // The mode reads new from two cycles after the write
    mode_step(CTRL_ENABLE, MODE_DISABLED, MODE_ACQUIRE, 1, "enable without bypass");
    mode_step(CTRL_ENABLE | CTRL_ACQ_BYPASS, MODE_ACQUIRE, MODE_ACQUIRE, 0,
              "bypass set in ACQUIRE");
    mode_step(32'h0, MODE_ACQUIRE, MODE_DISABLED, 1, "disable from ACQUIRE");
    mode_step(CTRL_ENABLE | CTRL_ACQ_BYPASS, MODE_DISABLED, MODE_SYNC, 1, "enable with bypass");
    expect_event(EV_MODE_CHANGE, MODE_TRACK, cycle, 400, "SYNC to TRACK", 1);
    tick(200);
    read("STATUS", value);
    begin
      int now = int'(value[2:0]);
      if (now != MODE_SYNC && now != MODE_TRACK) fail($sformatf("STATUS.MODE %0d after SYNC", now));
      if (now == MODE_TRACK) model_count++;
      mode_step(32'h0, now, MODE_DISABLED, 1, "disable from SYNC or TRACK");
    end
    drain("modes, enable and disable");
    expect_bit("EVT_STATUS", EVT_MODE_CHANGE, 1, "mode changes");

    // Datapath reset: DISABLED without an event, DP_RESET_ACTIVE from n + 1 to m + 1
    write("CTRL", CTRL_ENABLE);
    push_event(EV_MODE_CHANGE, MODE_ACQUIRE, last_done + 2, "enable before the datapath reset");
    tick(20);
    read("STATUS", value);
    if (value[9]) fail("DP_RESET_ACTIVE before the write");
    set_done = cycle + 3;
    write_at(set_done, "CTRL", CTRL_ENABLE | CTRL_DP_RESET);
    read_at(set_done + 2, "STATUS", value);
    if (!value[9]) fail("DP_RESET_ACTIVE low in cycle n + 2");
    read_at(set_done + 5, "STATUS", value);
    if (value[2:0] != MODE_DISABLED)
      fail($sformatf("STATUS.MODE %0d in the datapath reset", value[2:0]));
    clear_done = cycle + 6;
    write_at(clear_done, "CTRL", CTRL_ENABLE);
    read_at(clear_done + 2, "STATUS", value);
    if (value[9]) fail("DP_RESET_ACTIVE high in cycle m + 2");
    // The chain leaves the reset in m + 2 and starts as after an enable
    push_event(EV_MODE_CHANGE, MODE_ACQUIRE, clear_done + 3,
               "enable at the end of the datapath reset");
    tick(10);
    expect_value("STATUS", 32'h7, MODE_ACQUIRE, "after the datapath reset");

    // ENABLE and DP_RESET together: the reset wins
    write("CTRL", 32'h0);
    push_event(EV_MODE_CHANGE, MODE_DISABLED, last_done + 2, "disable");
    tick(10);
    write("CTRL", CTRL_ENABLE | CTRL_DP_RESET);
    tick(20);
    expect_value("STATUS", 32'h207, 32'h200, "ENABLE with DP_RESET");
    write("CTRL", CTRL_ENABLE);
    push_event(EV_MODE_CHANGE, MODE_ACQUIRE, last_done + 3,
               "end of the datapath reset with ENABLE");
    tick(10);
    write("CTRL", 32'h0);
    push_event(EV_MODE_CHANGE, MODE_DISABLED, last_done + 2, "disable");
    tick(10);
    drain("modes and the datapath reset");
  endtask

  // EVENT FIFO WITH REAL CAUSES
  task automatic case_events();
    bit [31:0] value, status_before;
    bit [63:0] when;
    longint done;
    int index;

    // pop of an empty FIFO
    check_evq_status(0, "empty after reset");
    read("EVQ_CODE", value);
    if (value[31]) fail("EVQ_CODE valid on an empty FIFO");
    write("EVQ_POP", 32'h1);
    check_evq_status(0, "pop of an empty FIFO");
    expect_drops("pop of an empty FIFO");
    expect_bit("EVT_STATUS", EVT_EVQ_NOT_EMPTY, 0, "empty FIFO");

    // ephemeris ARM one cycle inside the minimum lead, then exactly at it
    done = cycle + 60;
    stage_segment(t_of(done) + 64'(MIN_LEAD - 1) * 65536, 0, 0);
    write_at(done, "EPH_CMD", EPH_ARM);
    push_event(EV_SEG_REJECTED, 0, done + 1, "ephemeris ARM one cycle late");
    tick(10);
    expect_value("EPH_STATUS", 32'h3, 32'h0, "rejected ARM");
    expect_bit("ERR_STATUS", ERR_SEG_REJECTED, 1, "rejected ARM");
    expect_bit("EVT_STATUS", EVT_EVQ_NOT_EMPTY, 1, "FIFO with an entry");
    check_evq_status(1, "one entry");

    done = cycle + 60;
    stage_segment(t_of(done) + 64'(MIN_LEAD) * 65536, 0, 0);
    write_at(done, "EPH_CMD", EPH_ARM);
    tick(10);
    expect_value("EPH_STATUS", 32'h3, 32'h2, "ARM exactly at the minimum lead");

    // a second ARM while one is pending is refused; the first becomes active
    stage_segment(t_of(cycle) + 64'(4 * MIN_LEAD) * 65536, 0, 0);
    write("EPH_CMD", EPH_ARM);
    push_event(EV_SEG_REJECTED, 0, last_done + 1, "ARM while a segment is pending");
    push_event(EV_SEG_ACTIVATED, 0, done + MIN_LEAD, "segment start");
    tick(10);
    expect_value("EPH_STATUS", 32'h3, 32'h2, "refused second ARM");
    wait_until(done + MIN_LEAD + 20);
    expect_value("EPH_STATUS", 32'h3, 32'h1, "segment active at its start");
    expect_bit("EVT_STATUS", EVT_SEG_ACTIVATED, 1, "segment active");

    // ARM with CANCEL acts as CANCEL alone
    stage_segment(t_of(cycle) + 64'(4 * MIN_LEAD) * 65536, 0, 0);
    write("EPH_CMD", EPH_ARM);
    tick(10);
    expect_value("EPH_STATUS", 32'h3, 32'h3, "pending segment behind the active one");
    write("EPH_CMD", EPH_ARM | EPH_CANCEL);
    tick(10);
    expect_value("EPH_STATUS", 32'h3, 32'h1, "ARM with CANCEL");
    drain("ephemeris events");

    // switch armed one cycle late: rejected whole, nothing changes
    read("SW_STATUS", status_before);
    done = cycle + 80;
    arm_switch_at(done, MIN_LEAD - 1, 1, when);
    push_event(EV_SW_REJECTED, SW_REASON_LATE, done + 1, "switch one cycle late");
    expect_event(EV_SEG_DISCARDED, 0, done + 1, EVENT_SLACK, "segment of a rejected switch", 1, 0,
                 0);
    tick(10);
    read("SW_STATUS", value);
    if (armed_of(value) != armed_of(status_before))
      fail($sformatf("ARMED changed to %b by a late switch", armed_of(value)));
    if (value[11:8] != 4'b0011) fail($sformatf("SW_STATUS 0x%08x after a late switch", value));
    expect_value("SW_REJECTED_COUNT", 32'hFFFFFFFF, 32'h1, "late switch");
    expect_value("EPH_STATUS", 32'h3, 32'h1, "late satellite switch leaves the ephemeris");
    expect_value("STATUS", 32'h7, MODE_DISABLED, "late switch leaves the mode");
    expect_bit("ERR_STATUS", ERR_SW_REJECTED, 1, "late switch");

    // switch armed exactly at the minimum lead, then cancelled by index
    done = cycle + 80;
    arm_switch_at(done, MIN_LEAD, 0, when);
    tick(10);
    read("SW_STATUS", value);
    index = last_index(value);
    if (armed_of(value) != (8'b1 << index) || value[SW_LAST_REJECTED])
      fail($sformatf("SW_STATUS 0x%08x after a switch armed exactly at the minimum lead", value));
    write("SW_CMD", SW_CANCEL | (32'(index) << 4));
    push_event(EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, index), last_done + 1,
               "beam switch cancelled");
    tick(10);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, "cancelled switch");

    // a satellite switch cancelled: SEG_DISCARDED and SW_CANCELLED in one cycle
    arm_switch(4 * MIN_LEAD, 1, when);
    tick(10);
    read("SW_STATUS", value);
    index = last_index(value);
    write("SW_CMD", SW_CANCEL | (32'(index) << 4));
    push_event(EV_SEG_DISCARDED, entry_word(EV_SEG_DISCARDED, index), last_done + 1,
               "segment of the cancelled switch");
    push_event(EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, index), last_done + 1,
               "satellite switch cancelled");
    tick(10);
    drain("switch events");
    if (popped.size() >= 2 && popped[popped.size()-2].code == EV_SEG_DISCARDED &&
        popped[popped.size()-1].stamp != popped[popped.size()-2].stamp)
      fail("SEG_DISCARDED and SW_CANCELLED of one cancel in different cycles");
    expect_drops("real causes");
    tick(10);
    expect_bit("EVT_STATUS", EVT_EVQ_NOT_EMPTY, 0, "NOT_EMPTY after the last pop");
  endtask

  // FULL FIFO, DROPS AND POP WITH PUSH
  task automatic case_evq_full();
    bit [31:0] value;
    bit [63:0] stamp;
    int code;
    int chain;
    bit valid;
    longint enable_done;
    longint latency;

    // measure the raise cycle of MODE_CHANGE, ENABLE without bypass
    background[EV_ACQ_FAIL] = 1;
    write("CTRL", CTRL_ENABLE);
    enable_done = last_done;
    push_event(EV_MODE_CHANGE, MODE_ACQUIRE, enable_done + 2, "enable");
    tick(10);
    read_head(code, value, stamp, valid, chain);
    if (!valid || code != EV_MODE_CHANGE || chain != 0)
      $fatal(1, "no MODE_CHANGE of chain 0 at the head after ENABLE");
    latency = cycle_of(stamp) - enable_done;
    $display("MODE_CHANGE raised %0d cycles after the ENABLE write", latency);
    if (latency < 2) $fatal(1, "MODE_CHANGE stamped %0d cycles after the ENABLE write", latency);

    // fill with late ephemeris ARMs; the rest are dropped and counted
    stage_segment(64'h0, 0, 0);
    for (int n = 0; n < EVQ_DEPTH + 2; n++) begin
      write("EPH_CMD", EPH_ARM);
      push_event(EV_SEG_REJECTED, 0, last_done + 1, $sformatf("late ARM %0d", n));
    end
    tick(10);
    check_evq_status(EVQ_DEPTH, "full FIFO");
    expect_drops("full FIFO");
    expect_bit("ERR_STATUS", ERR_EVQ_OVERFLOW, 1, "dropped events");
    write("EVT_STATUS", 32'h1 << EVT_EVQ_NOT_EMPTY);
    expect_bit("EVT_STATUS", EVT_EVQ_NOT_EMPTY, 1, "NOT_EMPTY cannot be cleared");

    // pop in the raise cycle of a MODE_CHANGE on a full FIFO: the push is dropped
    begin
      longint disable_done = cycle + 6;
      // The push of an event lands with its sticky bit, two cycles after the
      // cycle that stamps it, so the pop is placed there.
      int shift = 2;
      write_at(disable_done, "CTRL", 32'h0);
      void'($value$plusargs("pop_shift=%d", shift));
      write_at(disable_done + latency + shift, "EVQ_POP", 32'h1);
      model_drops++;
      model_count--;
      void'(expected.pop_front());
      tick(10);
      check_evq_status(EVQ_DEPTH - 1, "pop and push in one cycle");
      expect_drops("pop and push in one cycle");
    end

    // one more MODE_CHANGE now finds room
    write("CTRL", CTRL_ENABLE);
    push_event(EV_MODE_CHANGE, MODE_ACQUIRE, last_done + 2, "enable after the pop");
    tick(10);
    check_evq_status(EVQ_DEPTH, "full again");
    drain("full FIFO");
    expect_drops("after the drain");
    tick(10);
    expect_bit("EVT_STATUS", EVT_EVQ_NOT_EMPTY, 0, "NOT_EMPTY falls with the last pop");
    write("CTRL", 32'h0);
  endtask

  // RESETS WITH ENTRIES QUEUED
  task automatic case_resets();
    bit [31:0] value;
    bit [63:0] stamp;
    int code;
    int chain;
    bit valid;
    longint set_done, clear_done;
    event_t kept[$];

    stage_segment(64'h0, 0, 0);
    for (int n = 0; n < 3; n++) begin
      write("EPH_CMD", EPH_ARM);
      push_event(EV_SEG_REJECTED, 0, last_done + 1, "late ARM before the resets");
    end
    tick(10);
    read_head(code, value, stamp, valid, chain);

    // datapath reset: the FIFO keeps its entries, first access right after it
    datapath_reset(200, set_done, clear_done);
    wait_until(clear_done + 1);
    read("EVQ_STATUS", value);
    if (last_done != clear_done + 4)
      fail("no setup phase in the first cycle after the datapath reset");
    if (value != 32'h3)
      fail($sformatf("EVQ_STATUS 0x%08x after the datapath reset, 3 entries queued", value));
    begin
      bit [31:0] data_after;
      bit [63:0] stamp_after;
      int code_after, chain_after;
      read_head(code_after, data_after, stamp_after, valid, chain_after);
      if (!valid || code_after != code || chain_after != chain || stamp_after != stamp)
        fail("head entry changed across the datapath reset");
    end
    drain("datapath reset");

    // block reset with entries queued and the interrupt high
    write("ERR_ENABLE", 32'h1 << ERR_SEG_REJECTED);
    write("EPH_CMD", EPH_ARM);
    tick(10);
    if (irq !== 1'b1) fail("o_irq low with an enabled sticky bit before the block reset");
    block_reset(7);
    read("EVQ_STATUS", value);
    if (last_done != origin + 2) fail("no setup phase in the first cycle after the block reset");
    if (value != 32'h100) fail($sformatf("EVQ_STATUS 0x%08x after the block reset", value));
    expect_value("EVQ_DROP_COUNT", 32'hFFFFFFFF, 0, "block reset");
    expect_value("ERR_STATUS", 32'hFFFFFFFF, 0, "block reset");
    expect_value("ERR_ENABLE", 32'hFFFFFFFF, 0, "block reset");
    expect_value("EVQ_CODE", 32'hFFFFFFFF, 0, "block reset");
    if (irq !== 1'b0) fail("o_irq high after the block reset");

    // T restarts at the release: a new event is stamped from it
    write("EPH_CMD", EPH_ARM);
    push_event(EV_SEG_REJECTED, 0, last_done + 1, "late ARM after the block reset");
    tick(10);
    drain("block reset");
  endtask

  // INTERRUPTS
  // Each action completes in its own cycle; the sticky bit it raises is
  // located by reads placed one cycle apart.
  task automatic raise(int source, output longint done, input int chain = 0);
    done = cycle + 4;
    case (source)
      0: write_at(done, "EPH_CMD", EPH_ARM, chain);
      1: write_at(done, "SW_CMD", SW_ARM);
      2: write_at(done, "CTRL", ctrl_value[chain] ^ CTRL_ENABLE, chain);
      default: begin
        drive_at[chain] = done;
        wait_until(done);
      end
    endcase
  endtask

  // No o_irq in the cycles from first to the present
  task automatic expect_irq_low(longint first, string what);
    for (longint c = first; c <= cycle; c++)
      if (irq_log.exists(c) && irq_log[c]) begin
        fail($sformatf("%s: o_irq high in cycle %0d", what, c));
        break;
      end
  endtask

  // The sources of one chain: its late ephemeris ARM, a late switch ARM naming
  // it (a common bit, so in chain 0's window), its enable and its input
  task automatic case_irq_window(int chain);
    string status_name[4] = '{"ERR_STATUS", "ERR_STATUS", "EVT_STATUS", "ERR_STATUS"};
    string enable_name[4] = '{"ERR_ENABLE", "ERR_ENABLE", "EVT_ENABLE", "ERR_ENABLE"};
    int position[4] = '{ERR_SEG_REJECTED, ERR_SW_REJECTED, EVT_MODE_CHANGE, ERR_DROP};
    int event_code[4] = '{EV_SEG_REJECTED, EV_SW_REJECTED, EV_MODE_CHANGE, 0};
    bit [31:0] value;
    longint done;
    background[EV_SEG_REJECTED] = 1;
    background[EV_SW_REJECTED] = 1;
    background[EV_MODE_CHANGE] = 1;
    background[EV_SEG_DISCARDED] = 1;
    background[EV_ACQ_FAIL] = 1;
    stage_segment(64'h0, 0, 0, chain);
    write64("SW_TIME", 64'h0);
    write("SW_CFG", switch_cfg(0, chain));
    irq_watch = 1;

    for (int source = 0; source < 4; source++) begin
      string status = status_name[source];
      int bit_at = position[source];
      int window = (source == 1) ? 0 : chain;
      int event_chain = (source == 1) ? 0 : chain;
      int set_offset = -1;
      longint set_cycle;

      // locate the set cycle with the source masked
      for (int offset = 2; offset <= 10 && set_offset < 0; offset++) begin
        clear_sticky(window);
        raise(source, done, chain);
        read_at(done + offset, status, value, window);
        if (value[bit_at]) set_offset = offset;
        tick(12);
      end
      if (set_offset < 0) begin
        fail($sformatf(
             "%s bit %0d of window %0d never set by source %0d of chain %0d",
             status,
             bit_at,
             window,
             source,
             chain
             ));
        continue;
      end
      $display("source %0d of chain %0d sets %s bit %0d of window %0d %0d cycles after its action",
               source, chain, status, bit_at, window, set_offset);
      read(status, value, window);
      expect_irq_low(done, "source masked");

      // the bit is set in its own window only; enabled in another it raises nothing
      for (int other = 0; other < CHAINS; other++) begin
        if (other == window) continue;
        clear_sticky(window);
        clear_sticky(other);
        write(enable_name[source], 32'h1 << bit_at, other);
        raise(source, done, chain);
        tick(12);
        expect_bit(status, bit_at, 1, "bit set in its own window", window);
        expect_bit(status, bit_at, 0, $sformatf(
                   "source %0d of chain %0d seen from window %0d", source, chain, other), other);
        expect_irq_low(done, $sformatf(
                       "source %0d of chain %0d enabled in window %0d", source, chain, other));
        write(status, 32'h1 << bit_at, other);
        expect_bit(status, bit_at, 1, "W1C of another window leaves the bit", window);
        write(enable_name[source], 32'h0, other);
        if (source == 2) write("CTRL", ctrl_value[chain] ^ CTRL_ENABLE, chain);
      end

      // enabled: o_irq rises one cycle after the bit
      clear_sticky(window);
      write(enable_name[source], 32'h1 << bit_at, window);
      tick(4);
      if (irq !== 1'b0) fail("o_irq high with the enabled bit clear");
      raise(source, done, chain);
      set_cycle = done + set_offset;
      tick(12);
      for (longint c = (set_offset > 2) ? done : set_cycle + 1; c <= done + 12; c++)
      if (irq_log.exists(c) && irq_log[c] != (c >= set_cycle + 1))
        fail($sformatf(
             "source %0d: o_irq %b in cycle %0d, bit set from %0d", source, irq_log[c], c, set_cycle
             ));

      // W1C: o_irq falls one cycle after the bit clears
      done = cycle + 4;
      write_at(done, status, 32'h1 << bit_at, window);
      tick(6);
      for (longint c = done; c <= done + 5; c++)
      if (irq_log.exists(c) && irq_log[c] != (c < done + 2))
        fail($sformatf(
             "source %0d: o_irq %b in cycle %0d after the W1C write in %0d",
             source,
             irq_log[c],
             c,
             done
             ));
      expect_bit(status, bit_at, 0, "after W1C", window);

      // raised again, then masked by its enable bit
      raise(source, done, chain);
      tick(12);
      if (irq !== 1'b1) fail($sformatf("source %0d: o_irq low after the second raise", source));
      done = cycle + 4;
      write_at(done, enable_name[source], 32'h0, window);
      tick(6);
      for (longint c = done; c <= done + 5; c++)
      if (irq_log.exists(c) && irq_log[c] != (c < done + 2))
        fail($sformatf(
             "source %0d: o_irq %b in cycle %0d after the enable clear in %0d",
             source,
             irq_log[c],
             c,
             done
             ));
      expect_bit(status, bit_at, 1, "masked bit stays set", window);

      // enable write raises o_irq on a bit already set, one cycle after the enable
      done = cycle + 4;
      write_at(done, enable_name[source], 32'h1 << bit_at, window);
      tick(6);
      for (longint c = done; c <= done + 5; c++)
      if (irq_log.exists(c) && irq_log[c] != (c >= done + 2))
        fail($sformatf(
             "source %0d: o_irq %b in cycle %0d after the enable write in %0d",
             source,
             irq_log[c],
             c,
             done
             ));

      // W1C in the cycle that sets the bit again: the set wins
      if (set_offset >= 3) begin
        raise(source, done, chain);
        wait_until(done);
        write_at(done + set_offset - 1, status, 32'h1 << bit_at, window);
        tick(4);
        expect_bit(status, bit_at, 1, $sformatf("W1C meeting a set of source %0d", source), window);
        if (irq !== 1'b1)
          fail($sformatf("source %0d: o_irq low after a W1C lost to a set", source));
      end else
        $display("source %0d: the set is too close to its action for a W1C in its cycle", source);
      write(enable_name[source], 32'h0, window);
      clear_sticky(window);
      if (source == 2 && ctrl_value[chain] != 0) write("CTRL", 32'h0, chain);
      background_seen.delete();
      drain_background();

      // A sticky bit from an event is set two cycles after the event is raised
      if (event_code[source] != 0 && set_offset > 2) begin
        bit stamped = 0;
        foreach (background_seen[n])
        if (background_seen[n].code == event_code[source] &&
            background_seen[n].chain == event_chain &&
            cycle_of(
                background_seen[n].stamp
            ) == set_cycle - 2)
          stamped = 1;
        if (!stamped)
          fail($sformatf(
               "no event 0x%02x of chain %0d stamped in cycle %0d, two cycles before its sticky bit",
               event_code[source],
               event_chain,
               set_cycle - 2
               ));
      end
    end
  endtask

  task automatic case_irq();
    bit [31:0] value;
    longint done;
    case_irq_window(0);
    irq_watch = 1;

    // EVQ_NOT_EMPTY is a level: enabled, it holds o_irq until the FIFO is empty
    clear_sticky();
    write("EVT_ENABLE", 32'h1 << EVT_EVQ_NOT_EMPTY);
    raise(0, done);
    tick(12);
    if (irq !== 1'b1) fail("o_irq low with an entry queued and EVQ_NOT_EMPTY enabled");
    drain_background();
    tick(6);
    if (irq !== 1'b0) fail("o_irq high with the FIFO empty");

    // EVQ_LEVEL: a level bit once COUNT reaches the programmed level
    write("EVT_ENABLE", 32'h1 << EVT_EVQ_LEVEL);
    write("EVQ_LEVEL", 32'd3);
    for (int n = 0; n < 3; n++) begin
      raise(0, done);
      tick(12);
      if (irq !== (n == 2))
        fail($sformatf("o_irq %b with %0d entries and EVQ_LEVEL 3", irq, n + 1));
      expect_bit("EVT_STATUS", EVT_EVQ_LEVEL, n == 2, "EVQ_LEVEL");
    end
    write("EVT_STATUS", 32'h1 << EVT_EVQ_LEVEL);
    expect_bit("EVT_STATUS", EVT_EVQ_LEVEL, 1, "EVQ_LEVEL is not cleared by a write");
    write("EVQ_LEVEL", 32'd0);
    tick(4);
    expect_bit("EVT_STATUS", EVT_EVQ_LEVEL, 0, "EVQ_LEVEL zero");
    write("EVT_ENABLE", 32'h0);
    drain_background();
    irq_watch = 0;
  endtask

  task automatic drain_background();
    bit [31:0] status, data;
    bit [63:0] stamp;
    int code;
    int chain;
    bit valid;
    read("EVQ_STATUS", status);
    repeat (int'(status[5:0])) begin
      read_head(code, data, stamp, valid, chain);
      write("EVQ_POP", 32'h1);
      check_event(code, chain, data, stamp);
    end
  endtask

  // SWITCH TABLE THROUGH REGISTERS
  function automatic int lowest_free(bit [7:0] armed);
    for (int entry = 0; entry < SW_TABLE; entry++) if (!armed[entry]) return entry;
    return -1;
  endfunction

  // An accepted ARM takes the lowest free entry
  task automatic check_accepted(bit [31:0] prior, bit [31:0] later, string what, output int index);
    index = last_index(later);
    if (later[SW_LAST_REJECTED]) fail($sformatf("%s rejected (SW_STATUS 0x%08x)", what, later));
    else if (index != lowest_free(armed_of(prior)))
      fail(
          $sformatf(
          "%s took entry %0d, the lowest free one is %0d", what, index, lowest_free(armed_of(prior))
          ));
    else if (armed_of(later) != (armed_of(prior) | (8'b1 << index)))
      fail($sformatf(
           "%s: ARMED %b, was %b, entry %0d", what, armed_of(later), armed_of(prior), index));
  endtask

  task automatic arm_and_learn(longint lead, bit satellite, output int index,
                               output bit [63:0] when, input string what, input int chain = 0,
                               input bit handover = 0);
    bit [31:0] prior, later;
    read("SW_STATUS", prior);
    arm_switch(lead, satellite, when, chain, handover);
    tick(6);
    read("SW_STATUS", later);
    check_accepted(prior, later, what, index);
  endtask

  task automatic expect_reject(longint lead, bit satellite, bit [31:0] reason, string what,
                               ref int rejected, input int chain = 0, input bit handover = 0);
    bit [31:0] prior, later;
    bit [63:0] when;
    read("SW_STATUS", prior);
    arm_switch(lead, satellite, when, chain, handover);
    push_event(EV_SW_REJECTED, reason, last_done + 1, what);
    if (satellite && !handover)
      expect_event(EV_SEG_DISCARDED, 0, last_done + 1, EVENT_SLACK, "segment of a rejected switch",
                   1, 0, 0);
    rejected++;
    tick(6);
    read("SW_STATUS", later);
    if (armed_of(later) != armed_of(prior))
      fail($sformatf("%s changed ARMED from %b to %b", what, armed_of(prior), armed_of(later)));
    if (!later[SW_LAST_REJECTED] || later[SW_LAST_LATE] != reason[0] ||
        later[SW_LAST_CONFLICT] != reason[1] || later[SW_LAST_ABSENT] != reason[3])
      fail($sformatf("%s: SW_STATUS 0x%08x for reasons 0x%0x", what, later, reason));
    expect_value("SW_REJECTED_COUNT", 32'hFFFFFFFF, rejected, what);
  endtask

  task automatic case_switch();
    int entry[4];
    int spare;
    bit satellite[4] = '{1, 0, 0, 1};
    bit [63:0] when[4];
    bit [63:0] spare_when;
    bit [31:0] value;
    int rejected = 0;
    longint far = 20 * FRAME;
    longint set_done, clear_done;

    // four entries two frames apart, far ahead
    for (int n = 0; n < 4; n++)
      arm_and_learn(far + 2 * n * FRAME, satellite[n], entry[n], when[n], $sformatf("entry %0d", n
                    ));
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'hF, "four entries");
    expect_reject(far + 10 * FRAME, 0, SW_REASON_FULL, "fifth switch", rejected);

    // cancel a beam entry by index, then a conflict within one frame
    write("SW_CMD", SW_CANCEL | (32'(entry[1]) << 4));
    push_event(EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, entry[1]), last_done + 1,
               "cancel by index");
    tick(6);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'hF & ~(32'h1 << entry[1]), "cancelled entry");
    expect_reject(far + 4 * FRAME + FRAME / 2, 0, SW_REASON_CONFLICT,
                  "switch half a frame from another", rejected);
    expect_reject(MIN_LEAD - 1, 0, SW_REASON_LATE, "switch one cycle late", rejected);
    arm_and_learn(far + 12 * FRAME, 0, spare, spare_when,
                  "switch three frames clear of the others");

    // cancel a satellite entry: segment discarded and cancel event in one cycle
    write("SW_CMD", SW_CANCEL | (32'(entry[0]) << 4));
    push_event(EV_SEG_DISCARDED, entry_word(EV_SEG_DISCARDED, entry[0]), last_done + 1,
               "segment of the cancelled satellite switch");
    push_event(EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, entry[0]), last_done + 1,
               "satellite switch cancelled");
    write("SW_CMD", SW_CANCEL | (32'(entry[2]) << 4));
    push_event(EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, entry[2]), last_done + 1,
               "beam switch cancelled");
    write("SW_CMD", SW_CANCEL | (32'(spare) << 4));
    push_event(EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, spare), last_done + 1,
               "beam switch cancelled");
    tick(6);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h1 << entry[3], "one satellite entry left");

    // clear-all with one satellite entry left
    write("SW_CMD", SW_CLEAR_ALL);
    push_event(EV_SEG_DISCARDED, entry_word(EV_SEG_DISCARDED, entry[3]), last_done + 1,
               "segment of the cleared switch");
    push_event(EV_SW_CANCELLED, entry_word(EV_SW_CANCELLED, entry[3]), last_done + 1,
               "switch cleared");
    tick(6);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, "clear-all");
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 0, "nothing applied");
    drain("switch table");

    // datapath reset clears the table
    arm_and_learn(far, 1, entry[0], when[0], "satellite entry before the datapath reset");
    arm_and_learn(far + 2 * FRAME, 0, entry[1], when[1], "beam entry before the datapath reset");
    datapath_reset(100, set_done, clear_done);
    expect_event(EV_SEG_DISCARDED, entry_word(EV_SEG_DISCARDED, entry[0]), set_done + 1,
                 EVENT_SLACK, "segment cleared by the datapath reset");
    expect_event(EV_SW_CANCELLED, 0, set_done, 8, "switches cleared by the datapath reset", 1, 0,
                 0);
    tick(6);
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, "datapath reset");
    drain("datapath reset", 0);
    expect_value("SW_REJECTED_COUNT", 32'hFFFFFFFF, rejected,
                 "rejected count kept through the datapath reset");
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 0, "applied count after the datapath reset");

    // a beam switch applied while the chain runs with the bypass
    write("CTRL", CTRL_ENABLE | CTRL_ACQ_BYPASS);
    push_event(EV_MODE_CHANGE, MODE_SYNC, last_done + 2, "enable with bypass");
    expect_event(EV_MODE_CHANGE, MODE_TRACK, cycle, 2 * MIN_LEAD, "SYNC to TRACK", 1);
    background[EV_ACQ_FAIL] = 1;
    arm_and_learn(MIN_LEAD + 2000, 0, entry[0], when[0], "beam switch to apply");
    push_event(EV_SW_APPLIED, entry_word(EV_SW_APPLIED, entry[0]), cycle_of(when[0]),
               "switch applied", 1);
    push_event(EV_MODE_CHANGE, MODE_ACQUIRE, cycle_of(when[0]) + 2, "ACQUIRE on the switch", 1);
    wait_until(cycle_of(when[0]) + 40);
    expect_value("SW_STATUS", armed_bits(8'h1 << entry[0]), 32'h0, "applied entry freed");
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 1, "one switch applied");
    expect_value("STATUS", 32'h7, MODE_ACQUIRE, "mode after the switch");
    expect_bit("EVT_STATUS", EVT_SW_APPLIED, 1, "switch applied");
    drain("switch applied", 0);
    begin
      int applied = -1, changed = -1;
      foreach (popped[n]) begin
        if (popped[n].code == EV_SW_APPLIED) applied = n;
        if (popped[n].code == EV_MODE_CHANGE && popped[n].data == MODE_ACQUIRE) changed = n;
      end
      if (applied >= 0 && changed >= 0 && cycle_of(
              popped[changed].stamp
          ) != cycle_of(
              popped[applied].stamp
          ) + 2)
        fail("MODE_CHANGE to ACQUIRE not two cycles after SW_APPLIED");
    end

    // a satellite switch applied beside a pending time-started segment
    stage_segment(t_of(cycle) + 64'(30 * MIN_LEAD) * 65536, 0, 0);
    write("EPH_CMD", EPH_ARM);
    tick(6);
    expect_value("EPH_STATUS", 32'h3, 32'h2, "pending segment beside a satellite switch");
    arm_and_learn(MIN_LEAD + 3000, 1, entry[0], when[0], "satellite switch to apply");
    push_event(EV_SW_APPLIED, entry_word(EV_SW_APPLIED, entry[0]), cycle_of(when[0]),
               "satellite switch applied");
    expect_event(EV_SEG_DISCARDED, 0, cycle_of(when[0]), 8, "pending segment discarded", 1, 0, 0);
    wait_until(cycle_of(when[0]) + 40);
    expect_value("EPH_STATUS", 32'h3, 32'h1, "switch segment active, pending discarded");
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 2, "two switches applied");
    write("CTRL", 32'h0);
    push_event(EV_MODE_CHANGE, MODE_DISABLED, last_done + 2, "disable");
    tick(10);
    drain("satellite switch applied", 0);
  endtask

  // SWITCHES ACROSS AN EPOCH LOAD
  // The switch at when lands on the first slot of its chain whose T reaches it, exactly
  function automatic void expect_flagged(bit [63:0] when, string what, int chain = 0);
    int found = 0;
    foreach (flagged[n]) begin
      if (flagged[n].chain == chain && $signed(
              flagged[n].t - when
          ) >= 0 && $signed(
              flagged[n].t_before - when
          ) < 0) begin
        found++;
        if (flagged[n].t != when)
          fail($sformatf(
               "%s flagged at T 0x%016x, %0d units after its time",
               what,
               flagged[n].t,
               $signed(
                   flagged[n].t - when
               )
               ));
      end
    end
    if (found != 1) fail($sformatf("%s: %0d flagged slots at its time", what, found));
  endfunction

  // One PPS pulse from the next cycle on; edge_cycle is the cycle whose closing
  // edge first samples it
  task automatic pps_pulse(output longint edge_cycle);
    pps <= 1;
    edge_cycle = cycle + 1;
    tick(50);
    pps <= 0;
  endtask

  task automatic arm_at_time(bit [63:0] when, bit satellite, output int index, input string what,
                             input int chain = 0, input bit handover = 0);
    bit [31:0] prior, later;
    read("SW_STATUS", prior);
    write64("SW_TIME", when);
    write64("SW_TX_EPOCH", 64'h0);
    write("SW_CFG", switch_cfg(satellite, chain, handover));
    write("SW_CMD", SW_ARM);
    tick(6);
    read("SW_STATUS", later);
    check_accepted(prior, later, what, index);
  endtask

  task automatic case_switch_load();
    // two entries end up behind the new T, one on it and one ahead of it
    bit satellite[4] = '{1, 0, 0, 1};
    longint offset[4] = '{-2 * FRAME - 200, -FRAME - 100, 8, FRAME + 31_000};
    string name[4] = '{
        "satellite entry behind",
        "beam entry behind",
        "beam entry on the new T",
        "satellite entry ahead"
    };
    int entry[4];
    bit [63:0] when[4];
    bit [63:0] epoch;
    bit [31:0] status_before, rejected_before, value;
    bit [7:0] behind;
    bit [7:0] applied;
    longint first_edge, load_edge, old_origin, lo_done;
    bit [31:0] low, high;
    int loaded;

    background[EV_PPS_OUTLIER]   = 1;
    background[EV_PPS_MISSING]   = 1;
    background[EV_EPOCH_LOADED]  = 1;
    background[EV_SEG_ACTIVATED] = 1;
    stage_segment(64'h0, 64'h0000_1000_0000_0000, 64'h0);
    epoch = t_of(cycle) + 64'(40 * FRAME) * 65536;
    for (int n = 0; n < 4; n++) begin
      when[n] = epoch + 64'(offset[n]) * 65536;
      arm_at_time(when[n], satellite[n], entry[n], name[n]);
    end

    // a rejected ARM leaves LAST fields that the load must keep
    arm_switch(MIN_LEAD / 2, 0, value);
    push_event(EV_SW_REJECTED, SW_REASON_LATE | SW_REASON_FULL, last_done + 1,
               "late ARM into a full table");
    tick(6);
    drain("armed before the load");
    read("SW_STATUS", status_before);
    read("SW_REJECTED_COUNT", rejected_before);
    if (armed_of(
            status_before
        ) != 8'hF || !status_before[SW_LAST_REJECTED] || !status_before[SW_LAST_LATE])
      fail($sformatf("SW_STATUS 0x%08x before the load", status_before));
    clear_sticky();

    // load at the second edge, the first one after the reference
    write64("TB_EPOCH", epoch);
    write("TB_CMD", 32'h1);
    pps_pulse(first_edge);
    tick(1000);
    pps_pulse(load_edge);
    old_origin = origin;
    origin = load_edge - longint'(epoch >> 16);
    behind = 8'(1 << entry[0]) | 8'(1 << entry[1]);
    push_event(EV_SEG_DISCARDED, 32'h1 << entry[0], load_edge + 8,
               "segment of the satellite entry behind the load", 1);
    push_event(EV_SW_APPLIED, entry_word(EV_SW_APPLIED, entry[2]), load_edge + 8, name[2], 1);
    push_event(EV_SW_REJECTED, SW_REASON_LATE | (32'(behind) << 4), load_edge + 8,
               "entries behind the load rejected", 1);
    applied = 8'(1 << entry[2]);
    tick(100);

    // T follows the loaded time line from the eighth cycle after the edge
    read("TB_T_LO", low);
    lo_done = last_done;
    read("TB_T_HI", high);
    if ({high, low} != t_of(lo_done - 1))
      fail($sformatf("TB_T 0x%016x after the load, expected 0x%016x", {high, low}, t_of(lo_done - 1)
           ));
    read("SW_STATUS", value);
    if (armed_of(value) != (armed_of(status_before) & ~behind & ~applied))
      fail($sformatf(
           "ARMED %b after the load, expected %b",
           armed_of(
               value
           ),
           armed_of(
               status_before
           ) & ~behind & ~applied
           ));
    if (value[11:4] != status_before[11:4])
      fail($sformatf(
           "SW_STATUS 0x%08x after the load, LAST fields were 0x%08x", value, status_before));
    expect_value("SW_REJECTED_COUNT", 32'hFFFFFFFF, rejected_before + 2,
                 "two entries rejected by the load");
    expect_bit("ERR_STATUS", ERR_SW_REJECTED, 1, "entries rejected by the load");
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 1, "entry on the new T applied");
    expect_value("EPH_STATUS", 32'h1, 32'h0, "the rejected satellite entry loads nothing");
    drain("epoch load", 0);
    loaded = 0;
    foreach (background_seen[n]) begin
      if (background_seen[n].code == EV_EPOCH_LOADED) begin
        loaded++;
        if (background_seen[n].stamp != 64'(load_edge + 6 - old_origin) << 16)
          fail($sformatf(
               "EPOCH_LOADED stamped 0x%016x, expected T of the sixth cycle after the edge",
               background_seen[n].stamp
               ));
      end
    end
    if (loaded != 1) fail($sformatf("%0d EPOCH_LOADED events", loaded));

    // the entry ahead applies on its own sample
    push_event(EV_SW_APPLIED, entry_word(EV_SW_APPLIED, entry[3]), cycle_of(when[3]), name[3]);
    wait_until(cycle_of(when[3]) + 40);
    expect_flagged(when[2], name[2]);
    expect_flagged(when[3], name[3]);
    if (flagged.size() != 2)
      fail($sformatf("%0d switch-flagged slots, expected 2", flagged.size()));
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h0, "table empty");
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 2, "only the entries ahead applied");
    expect_value("EPH_STATUS", 32'h1, 32'h1, "satellite entry ahead loaded");
    expect_value("STATUS", 32'h7, MODE_DISABLED, "mode with the chain disabled");
    drain("entries ahead applied", 0);
  endtask

  // ARM, then CANCEL of the entry it takes, written at the minimum APB spacing
  task automatic case_switch_arm_cancel();
    bit [31:0] prior, value;
    bit [63:0] when[2];
    bit [63:0] keeper_when;
    int index;
    int keeper;
    longint arm_done;

    stage_segment(64'h0, 64'h0000_2000_0000_0000, 64'h0);
    for (int round = 0; round < 2; round++) begin
      bit satellite = round == 0;
      if (round == 1) arm_at_time(t_of(cycle) + 64'(20 * FRAME) * 65536, 0, keeper, "keeper entry");
      read("SW_STATUS", prior);
      index = lowest_free(armed_of(prior));
      when[round] = t_of(cycle + 40) + 64'(MIN_LEAD + 1000) * 65536;
      write64("SW_TIME", when[round]);
      write64("SW_TX_EPOCH", 64'h0);
      write("SW_CFG", switch_cfg(satellite));
      write("SW_CMD", SW_ARM);
      arm_done = last_done;
      write("SW_CMD", SW_CANCEL | (32'(index) << 4));
      if (last_done != arm_done + 2)
        fail($sformatf("CANCEL completed %0d cycles after the ARM", last_done - arm_done));
      if (satellite)
        push_event(EV_SEG_DISCARDED, 32'h1 << index, last_done + 1, "segment of the cancelled ARM");
      push_event(EV_SW_CANCELLED, 32'h1 << index, last_done + 1, "entry cancelled after its fill");
      tick(6);
      read("SW_STATUS", value);
      if (armed_of(
              value
          ) != armed_of(
              prior
          ) || last_index(
              value
          ) != index || value[SW_LAST_REJECTED])
        fail($sformatf("SW_STATUS 0x%08x after ARM and CANCEL, 0x%08x before", value, prior));
      drain($sformatf("ARM and CANCEL, round %0d", round));
    end
    wait_until(cycle_of(when[1]) + 40);
    if (flagged.size() != 0) fail($sformatf("%0d switch-flagged slots", flagged.size()));
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 0, "cancelled switches never apply");
    expect_value("SW_STATUS", SW_ARMED_MASK, 32'h1 << keeper, "keeper entry still armed");
    expect_value("EPH_STATUS", 32'h1, 32'h0, "no segment loaded");
    drain("after the cancelled switches");
  endtask

  // SWITCH AND PPS EVENT DATA
  // SW_APPLIED is stamped with T of the applied sample, the first at or after
  // SW_TIME, and sets its sticky bit two cycles later
  task automatic case_switch_stamp();
    bit [63:0] when;
    bit [63:0] landing;
    longint done;
    longint landing_cycle;
    int found;
    int first;
    write("EVT_ENABLE", 32'h1 << EVT_SW_APPLIED);
    irq_watch = 1;
    for (int n = 0; n < 3; n++) begin
      clear_sticky();
      done = cycle + 40;
      when = t_of(done) + 64'(MIN_LEAD + 100 + n) * 65536 + 64'(n) * 64'h7FFF;
      landing = (when + 64'hFFFF) & ~64'hFFFF;
      landing_cycle = cycle_of(landing);
      write64("SW_TIME", when);
      write64("SW_TX_EPOCH", 64'h0);
      write("SW_CFG", 32'd1 << 16);
      write_at(done, "SW_CMD", SW_ARM);
      push_event(EV_SW_APPLIED, entry_word(EV_SW_APPLIED, 0), landing_cycle, "switch applied");
      wait_until(landing_cycle + 10);
      for (longint c = landing_cycle - 2; c <= landing_cycle + 6; c++)
      if (irq_log.exists(c) && irq_log[c] != (c >= landing_cycle + 3))
        fail($sformatf(
             "switch %0d: o_irq %b in cycle %0d, SW_APPLIED bit due in %0d",
             n,
             irq_log[c],
             c,
             landing_cycle + 2
             ));
      first = popped.size();
      drain($sformatf("switch %0d applied", n));
      found = 0;
      for (int k = first; k < popped.size(); k++) begin
        if (popped[k].code == EV_SW_APPLIED) begin
          found++;
          if (popped[k].stamp != landing)
            fail($sformatf(
                 "switch %0d at 0x%016x: SW_APPLIED stamped 0x%016x, expected 0x%016x",
                 n,
                 when,
                 popped[k].stamp,
                 landing
                 ));
        end
      end
      if (found != 1) fail($sformatf("switch %0d: %0d SW_APPLIED events", n, found));
    end
    expect_value("SW_APPLIED_COUNT", 32'hFFFFFFFF, 3, "three switches applied");
    expect_value("STATUS", 32'h7, MODE_DISABLED, "mode with the chain disabled");
    write("EVT_ENABLE", 32'h0);
    irq_watch = 0;
  endtask

  // Three edges four cycles apart from FREE: the first sets the reference,
  // the second waits and is evaluated as an outlier in ACQ, and the third
  // finds both taken and is dropped
  task automatic case_pps_drop();
    longint edge_cycle[3];
    bit [31:0] value;
    // a pulse needs a low sample after the reset to be an edge
    tick(1);
    for (int n = 0; n < 3; n++) begin
      pps <= 1;
      edge_cycle[n] = cycle + 1;
      tick(2);
      pps <= 0;
      tick(2);
    end
    expect_event(EV_PPS_OUTLIER, 32'h0, edge_cycle[2], 12, "edge dropped without evaluation", 0, 1);
    expect_event(EV_PPS_OUTLIER, 32'h8000_0000, edge_cycle[1], 48,
                 "waiting edge a second early, clipped error", 0, 1);
    model_count += 2;
    tick(100);
    expect_value("TB_PPS_COUNT", 32'hFFFFFFFF, 1, "reference edge");
    expect_value("TB_OUTLIER_COUNT", 32'hFFFFFFFF, 2, "evaluated and dropped outliers");
    expect_value("TB_LAST_ERROR", 32'hFFFFFFFF, 32'h8000_0000,
                 "the dropped edge leaves the evaluated error");
    expect_value("TB_STATUS", 32'h7, 32'h0, "not locked");
    expect_bit("ERR_STATUS", ERR_PPS_OUTLIER, 1, "outliers");
    drain("three close edges");
  endtask

  // ACQUISITION ON NOISE
  task automatic bring_up_segment(bit [63:0] tx_epoch, longint delay0, input int chain = 0);
    bit [31:0] value;
    write64("TX_EPOCH", tx_epoch, chain);
    stage_segment(t_of(origin + SEGMENT_LEAD), 0, delay0, chain);
    write("EPH_CMD", EPH_ARM, chain);
    wait_until(origin + SEGMENT_LEAD + 20);
    read("EPH_STATUS", value, chain);
    if (!value[0]) fail($sformatf("ephemeris segment not active (EPH_STATUS 0x%08x)", value));
  endtask

  task automatic case_acq_noise();
    bit [31:0] value;
    bit [31:0] failures_counted;
    bit [63:0] tx_epoch = t_of(origin + 2 * SEGMENT_LEAD);
    int frames = 3;
    int last_frame = -1;
    event_t fails[$];
    noise_sigma = 0.25 * FULL_SCALE / $sqrt(2.0);
    source_kind[0] = 1;
    bring_up_segment(tx_epoch, 0);
    push_event(EV_SEG_ACTIVATED, 0, origin + SEGMENT_LEAD, "first segment");
    write("CTRL", CTRL_ENABLE);
    push_event(EV_MODE_CHANGE, MODE_ACQUIRE, last_done + 2, "enable without bypass");
    background[EV_ACQ_FAIL] = 1;
    wait_until(origin + 2 * SEGMENT_LEAD + frames * FRAME + FRAME / 2);
    expect_value("STATUS", 32'h7, MODE_ACQUIRE, "acquisition on noise");
    read("ACQ_FAIL_COUNT", failures_counted);
    expect_value("ACQ_SUCCESS_COUNT", 32'hFFFFFFFF, 0, "noise");
    expect_value("ACQ_STATUS", 32'h2, 32'h0, "noise");
    expect_value("LOOP_STATUS", 32'hFFFFFFFF, 0, "loops frozen in ACQUIRE");
    expect_bit("ERR_STATUS", ERR_ACQ_FAIL, 1, "acquisition failures");
    expect_bit("EVT_STATUS", EVT_ACQ_DONE, 0, "noise");
    drain("acquisition on noise", 0);

    // one ACQ_FAIL per frame, numbered by the frame, inside that frame
    foreach (background_seen[n])
      if (background_seen[n].code == EV_ACQ_FAIL) fails.push_back(background_seen[n]);
    if (fails.size() < frames || fails.size() > frames + 1)
      fail($sformatf("%0d ACQ_FAIL events over %0d frames", fails.size(), frames + 1));
    if (failures_counted != fails.size())
      fail($sformatf("ACQ_FAIL_COUNT %0d, %0d events", failures_counted, fails.size()));
    foreach (fails[n]) begin
      longint frame = longint'(fails[n].data);
      bit [63:0] preamble = tx_epoch + 64'(frame * FRAME) * 65536;
      if (last_frame >= 0 && frame != last_frame + 1)
        fail($sformatf("ACQ_FAIL for frame %0d after frame %0d", frame, last_frame));
      if ($signed(
              fails[n].stamp - preamble
          ) < 0 || $signed(
              fails[n].stamp - preamble
          ) >= FRAME * 65536)
        fail($sformatf("ACQ_FAIL of frame %0d stamped outside its frame", frame));
      last_frame = int'(frame);
    end
    source_kind[0] = 0;
    write("CTRL", 32'h0);
  endtask

  // PER-FRAME METRICS
  string metric_name[10] = '{
      "MET_FRAME",
      "MET_ARRIVAL_LO",
      "MET_ARRIVAL_HI",
      "MET_CFO",
      "MET_PPOW",
      "MET_NVAR",
      "MET_EVM_ERR",
      "MET_EVM_REF",
      "MET_DROP_COUNT",
      "MET_GAP_COUNT"
  };

  task automatic wait_metrics(longint limit, output bit ready);
    bit [31:0] value;
    ready = 0;
    while (cycle < limit) begin
      tick(2000);
      read("EVT_STATUS", value);
      if (value[EVT_METRICS_READY]) begin
        write("EVT_STATUS", 32'h1 << EVT_METRICS_READY);
        ready = 1;
        return;
      end
    end
  endtask

  task automatic read_metrics(output bit [31:0] set[10]);
    foreach (metric_name[n]) read(metric_name[n], set[n]);
  endtask

  task automatic case_metrics();
    string dir;
    tb_case cfg;
    tb_orbit orbit;
    tb_ephem_fit fit;
    real carrier_hz;
    longint tx_epoch;
    longint segment_start;
    longint segment_span = 1048576;
    int frames;
    bit [31:0] set[10], again[10], late[10], next[10];
    bit ready;
    int sets = 0;
    int last_frame = -1;
    bit [63:0] last_arrival;
    longint end_cycle;
    int gap_frame = 2;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=<run folder> is required");
    cfg = new();
    if (!cfg.load({dir, "/case.cfg"})) $fatal(1, "cannot read %s/case.cfg", dir);
    frames = int'(cfg.whole("frames", 4));
    carrier_hz = (cfg.text("carrier", "ka") == "ku") ? 12.0e9 : 20.0e9;
    tx_epoch = cfg.whole("tx_epoch", 0);
    orbit = new(
        cfg.number(
            "orbit_alt_km", 550.0
        ),
        cfg.number(
            "terminal_offset_km", 0.0
        ),
        cfg.number(
            "pass_time_s", 0.0
        )
    );
    channel = new(orbit, carrier_hz, real'(tx_epoch), 0.0, 64'(cfg.whole("seed", 1)) + 101);
    if (!channel.load_tx({dir, "/tx.txt"})) $fatal(1, "cannot read %s/tx.txt", dir);
    channel.set_taps(cfg.text("taps", "0:0:0"));
    channel.set_blockage("");
    channel.set_impairments(cfg.number("snr_db", 0.0), cfg.has_value("snr_db"), 0.0);
    fit = new(orbit, carrier_hz, 0.0, 0.0, 1);
    metric_orbit = orbit;
    metric_carrier_hz = carrier_hz;
    end_cycle = longint'(channel.arrival_cycle(real'(frames) * FRAME)) + 20000;

    // known gaps in the middle of one frame
    gap_from = channel_origin() + longint'(channel.arrival_cycle((real'(gap_frame) + 0.5) * FRAME));
    gap_to = gap_from + 4;
    end_cycle += channel_origin();
    watchdog = end_cycle + 400000;

    // bring-up as after any release: configuration, epoch, two segments, enable
    write("FRAME_CFG0", (32'd25 << 16));
    write("FRAME_CFG1", (32'd128 << 16) | 32'd64);
    write64("TX_EPOCH", t_of(channel_origin() + tx_epoch));
    segment_start = SEGMENT_LEAD;
    fit.fit(real'(segment_start), real'(segment_span));
    arm_fitted(fit, segment_start);
    wait_until(channel_origin() + segment_start + 20);
    expect_value("EPH_STATUS", 32'h1, 32'h1, "first segment active");
    segment_start += segment_span;
    fit.fit(real'(segment_start), real'(segment_span));
    arm_fitted(fit, segment_start);
    write("CTRL", CTRL_ENABLE | CTRL_ACQ_BYPASS);
    background[EV_MODE_CHANGE] = 1;
    background[EV_ACQ_FAIL] = 1;
    background[EV_SEG_ACTIVATED] = 1;
    background[EV_ACQ_DONE] = 1;

    while (cycle < end_cycle) begin
      bit [31:0] status;
      wait_metrics(end_cycle, ready);
      read("EPH_STATUS", status);
      if (!status[1] && cycle - channel_origin() + MIN_LEAD + 1000 < segment_start + segment_span) begin
        segment_start += segment_span;
        fit.fit(real'(segment_start), real'(segment_span));
        arm_fitted(fit, segment_start);
      end
      if (!ready) break;
      read_metrics(set);
      check_metric_set(set, last_frame, last_arrival, gap_frame);
      sets++;

      // S5: half read before the next frame end, the rest after it
      if (sets == 2) begin
        read_metrics(again);
        foreach (again[n])
        if (again[n] != set[n])
          fail($sformatf(
               "%s 0x%08x on a second read of the same frame, first 0x%08x",
               metric_name[n],
               again[n],
               set[n]
               ));
        foreach (split_first[n]) read(metric_name[split_first[n]], late[split_first[n]]);
        wait_metrics(end_cycle, ready);
        if (!ready) fail("no frame end during the split read");
        foreach (split_second[n]) read(metric_name[split_second[n]], late[split_second[n]]);
        foreach (late[n])
        if (late[n] != set[n])
          fail($sformatf(
               "split read: %s 0x%08x, the set of frame %0d had 0x%08x",
               metric_name[n],
               late[n],
               set[0][15:0],
               set[n]
               ));
        read_metrics(next);
        check_metric_set(next, last_frame, last_arrival, gap_frame);
        sets++;
      end
    end
    $display("%0d LLR symbols delivered, %0d metric sets", llr_symbols, sets);
    if (llr_symbols == 0) fail("no LLR symbol delivered");
    if (sets < frames - 2) fail($sformatf("%0d metric sets over %0d frames", sets, frames));
    drain("metrics", 0);
    channel_on = 0;
    write("CTRL", 32'h0);
  endtask

  // The channel model counts its cycles from the second cycle after the release
  function automatic longint channel_origin();
    return origin + 1;
  endfunction

  // The split read takes the low half of the arrival before a frame end and the high half after it
  int split_first [4] = '{0, 1, 3, 4};
  int split_second[6] = '{2, 5, 6, 7, 8, 9};

  task automatic arm_fitted(tb_ephem_fit fit, longint start, input int chain = 0);
    write64("EPH_START", t_of(channel_origin() + start), chain);
    for (int k = 0; k < 4; k++) begin
      write64($sformatf("EPH_DOPPLER%0d", k), round_long(fit.doppler[k] * 18446744073709551616.0),
              chain);
      write64($sformatf("EPH_DELAY%0d", k), round_long(fit.delay[k] * 1099511627776.0), chain);
    end
    write("EPH_CMD", EPH_ARM, chain);
  endtask

  function automatic void check_metric_set(bit [31:0] set[10], ref int last_frame,
                                           ref bit [63:0] last_arrival, input int gap_frame);
    int frame = int'(set[0][15:0]);
    int signed_frame = (frame >= 32768) ? frame - 65536 : frame;
    bit [63:0] arrival = {set[2], set[1]};
    real truth = channel.arrival_cycle(real'(signed_frame) * FRAME);
    real error = real'(longint'(arrival - t_of(channel_origin()))) / 65536.0 - truth;
    real doppler = orbit_doppler(truth);
    real cfo = real'($signed(set[3])) / 1099511627776.0 * SAMPLE_RATE;
    $display(
        "metrics of frame %0d: arrival error %.3f samples, CFO %.1f Hz (channel %.1f Hz), drop %0d, gap %0d",
        signed_frame, error, cfo, doppler, set[8], set[9]);
    if (!set[0][31]) fail($sformatf("MET_FRAME 0x%08x not valid", set[0]));
    if (set[0][30:16] != 0) fail($sformatf("MET_FRAME 0x%08x has reserved bits set", set[0]));
    if (last_frame >= 0 && frame != ((last_frame + 1) & 'hFFFF))
      fail($sformatf("metrics of frame %0d after frame %0d", frame, last_frame));
    last_frame = frame;

    // A frame whose preamble came before the enable has no arrival or EVM to check
    if (signed_frame < 0) begin
      $display("metric set of frame %0d, before the first received preamble", signed_frame);
      return;
    end
    if (error > 2.0 || error < -2.0)
      fail($sformatf(
           "MET_ARRIVAL of frame %0d is %.3f samples from the channel's arrival", frame, error));
    if ((cfo - doppler > 2000.0 || cfo - doppler < -2000.0) &&
        (cfo + doppler > 2000.0 || cfo + doppler < -2000.0))
      fail($sformatf("MET_CFO %.1f Hz in frame %0d, channel Doppler %.1f Hz", cfo, frame, doppler));
    if (set[8] != 0) fail($sformatf("MET_DROP_COUNT %0d with a sink that never stalls", set[8]));
    if (set[9] != ((frame == gap_frame) ? 5 : 0))
      fail($sformatf("MET_GAP_COUNT %0d in frame %0d", set[9], frame));
    if (set[7] == 0) fail($sformatf("MET_EVM_REF zero in frame %0d", frame));
    if (set[6] >= set[7])
      fail($sformatf("MET_EVM_ERR %0d not below MET_EVM_REF %0d", set[6], set[7]));
    last_arrival = arrival;
  endfunction

  tb_orbit metric_orbit;
  real metric_carrier_hz;

  function automatic real orbit_doppler(real arrival_cycle);
    return metric_orbit.doppler_hz(channel.true_samples(arrival_cycle) / SAMPLE_RATE,
                                   metric_carrier_hz);
  endfunction

  `include "tb_ctrl_order.svh"
  `include "tb_ctrl_collide.svh"
  `include "tb_ctrl_chains.svh"

  // MAIN
  initial begin
    rst_n = 0;
    pps = 0;
    llr_tready = 1;
    bus_idle();
    failures = 0;
    llr_symbols = 0;
    foreach (source_kind[c]) source_kind[c] = 0;
    noise_until = -1;
    channel_on = 0;
    channel_chains = 1;
    gap_from = -1;
    gap_to = -2;
    foreach (drive_at[c]) drive_at[c] = -1;
    irq_watch = 0;
    in_reset_before = 0;
    bus_busy = 0;
    foreach (ctrl_value[c]) ctrl_value[c] = 0;
    model_count = 0;
    model_drops = 0;
    load_register_table();
    load_header_table();
    if (!$value$plusargs("case=%s", test_case)) $fatal(1, "+case=<name> is required");
    begin
      int seed = 1;
      void'($value$plusargs("seed=%d", seed));
      rng = new(64'(seed));
    end

    channel_on = (test_case == "metrics" || test_case == "disc_bank" || test_case == "handover");
    if (test_case == "handover") channel_chains = CHAINS'(2);
    tick(16);
    block_reset(0);

    case (test_case)
      "regmap": case_regmap();
      "modes": case_modes();
      "events": case_events();
      "evq_full": case_evq_full();
      "resets": case_resets();
      "irq": case_irq();
      "switch": case_switch();
      "switch_load": case_switch_load();
      "switch_arm_cancel": case_switch_arm_cancel();
      "switch_stamp": case_switch_stamp();
      "pps_drop": case_pps_drop();
      "acq_noise": case_acq_noise();
      "metrics": case_metrics();
      "regmap_header": case_regmap_header();
      "pps_burst": case_pps_burst();
      "holdover_load": case_holdover_load();
      "load_in_flight": case_load_in_flight();
      "switch_load_reset": case_switch_load_reset();
      "mode_order": case_mode_order();
      "eph_fire": case_eph_fire();
      "switch_apply": case_switch_apply();
      "evq_collide": case_evq_collide();
      "frame_commit": case_frame_commit();
      "eph_copy": case_eph_copy();
      "reset_access": case_reset_access();
      "disc_bank": case_disc_bank();
      "switch_absent": case_switch_absent();
      "switch2": case_switch2();
      "handover": case_handover();
      "reset_clear": case_reset_clear();
      "collide2": case_collide2();
      "order2": case_order2();
      "irq2": case_irq2();
      "resets2": case_resets2();
      default: $fatal(1, "unknown case %s", test_case);
    endcase

    tick(20);
    if (failures == 0) $display("PASS tb_ctrl %s", test_case);
    else $error("FAIL tb_ctrl %s: %0d failures", test_case, failures);
    $finish;
  end

endmodule
