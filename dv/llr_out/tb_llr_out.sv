// LLR output testbench: symbol driver, stalling sink and a packing scoreboard.
module tb_llr_out;
  timeunit 1ns; timeprecision 10ps;
  import cup_pkg::*;

  localparam int unsigned PERIOD = SYM_LEN;
  localparam int unsigned BEAT_W = LLRS_PER_BEAT * LLR_W;
  localparam int unsigned CHAINS = 2;

  logic                  clk;
  logic                  rst_n;
  logic                  dp_rst_n;  // flush of chain 0 as a datapath reset
  logic     [CHAINS-1:0] flush;
  logic     [CHAINS-1:0] flush_extra;
  llrbin_t               llr;
  logic                  tvalid;
  logic                  tready;
  logic     [      47:0] tdata;
  logic                  tlast;
  logic     [      31:0] tuser;
  count_t   [CHAINS-1:0] drop_counts;
  count_t   [CHAINS-1:0] symbol_counts;
  count_t                drop_count;
  count_t                symbol_count;
  sym_tag_t              drop_tag;
  chain_t                drop_chain;

  assign flush = flush_extra | {{(CHAINS - 1) {1'b0}}, !dp_rst_n};
  assign drop_count = drop_counts[0] + drop_counts[1];
  assign symbol_count = symbol_counts[0] + symbol_counts[1];

  cup_llr_out #(
      .RX_CHAINS(CHAINS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_llr         (llr),
      .o_tvalid      (tvalid),
      .i_tready      (tready),
      .o_tdata       (tdata),
      .o_tlast       (tlast),
      .o_tuser       (tuser),
      .o_drop_count  (drop_counts),
      .o_drop_tag    (drop_tag),
      .o_drop_chain  (drop_chain),
      .o_symbol_count(symbol_counts)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // REFERENCE PACKER
  // Built from the output format alone: LLRs in bin order, b0 first, eight per
  // beat, the last beat padded with zeros.
  typedef struct {
    int unsigned frame;
    int unsigned symbol;
    mod_e modulation;
    int chain;
    bit must_deliver;
    bit forbidden;  // flushed or cut before it started at the port
    bit dropped;  // known to be dropped for room, so a later flush does not discard it
    int flag;  // drop flag expected, or -1 to take it from the skipped symbols
    int epoch;
    logic [BEAT_W-1:0] beats[$];
    int counts[$];
  } packet_t;

  packet_t expected[$];
  int errors;
  int epoch;
  int cycle;
  int delivered;
  int dropped_now;  // symbols skipped in the current epoch
  bit cut_next;  // the next first bin carries a cut of the symbol before
  int delivered_epoch;
  int drops_seen;
  string test_case;
  sym_tag_t skipped_tags[$];  // symbols the sink never saw, in order
  int skipped_chains[$];

  function automatic sym_tag_t tag_of(packet_t packet);
    return
    '{
        frame_gen: packet.frame[0],
        frame: FRAME_W'(packet.frame),
        symbol: SYMBOL_W'(packet.symbol)
    }
    ;
  endfunction

  function automatic int data_bin_count(int symbol);
    return ((symbol - 1) % 4 == 3) ? 2934 : 2933;
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 20) begin
        $error("tb_llr_out: cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // DRIVER
  // A reset takes the input away from the symbol being sent, as it would
  // from the upstream unit, by moving the owner number on.
  int   owner;
  event last_bin_sent;

  task automatic idle(int count, int id = owner);
    repeat (count) begin
      @(posedge clk);
      #0.1;
      if (id == owner) begin
        llr = '0;
      end
    end
  endtask

  // bins_sent below the symbol's data bins makes it short (the last flag on
  // the final bin only with flag_short), above it long (extra bins at the end)
  // cut_after stops the symbol after that many bins and cuts it, in the next
  // cycle or, with cut_with_next, on the next symbol's first bin
  task automatic send_symbol(int frame, int symbol, mod_e modulation, bit must_deliver,
                             int period = PERIOD, bit immediate = 1'b0, int bins_sent = -1,
                             bit flag_short = 1'b1, int chain = 0, int flag = -1,
                             int cut_after = -1, bit cut_with_next = 1'b0);
    packet_t packet;
    int bits;
    int phase;
    int sent;
    int llr_index;
    logic [BEAT_W-1:0] beat;
    int id;
    int due;
    int extra;
    id  = owner;
    due = data_bin_count(symbol);
    if (bins_sent < 0) begin
      bins_sent = due;
    end
    extra = (bins_sent > due) ? bins_sent - due : 0;
    bits  = 2 * (int'(modulation) + 1);
    phase = (symbol - 1) % 4;
    if (cut_after >= 0) begin
      bins_sent  = cut_after;
      flag_short = 1'b0;
    end
    packet.frame = frame;
    packet.symbol = symbol;
    packet.modulation = modulation;
    packet.chain = chain;
    packet.must_deliver = must_deliver && cut_after < 0;
    packet.forbidden = 1'b0;
    packet.dropped = 1'b0;
    packet.flag = flag;
    packet.epoch = (cut_after >= 0) ? -1 : epoch;
    beat = '0;
    llr_index = 0;
    sent = 0;
    for (int a = 0; a < ACTIVE_BINS + extra; a++) begin
      // an immediate symbol puts its first bin in the current cycle
      if (!(immediate && a == 0)) begin
        @(posedge clk);
        #0.1;
      end
      if (id != owner) begin
        continue;
      end
      llr = '0;
      llr.chain = chain_t'(chain);
      if (cut_after >= 0 && sent == bins_sent && !cut_with_next) begin
        llr.cut = 1'b1;
        cut_after = -1;
        expected[$].forbidden = 1'b1;
      end
      if ((a < ACTIVE_BINS && a % 12 == 3 * phase) || sent >= bins_sent) begin
        continue;
      end
      llr.valid = 1'b1;
      llr.first = (sent == 0);
      if (sent == 0 && cut_next) begin
        llr.cut  = 1'b1;
        cut_next = 1'b0;
        foreach (expected[i]) begin
          if (expected[i].epoch == -2) begin
            expected[i].epoch = -1;
            expected[i].forbidden = 1'b1;
          end
        end
      end
      llr.last = (sent == bins_sent - 1) && (bins_sent >= due || flag_short);
      if (llr.last) begin
        ->last_bin_sent;
      end
      llr.modulation = modulation;
      llr.tag.frame = FRAME_W'(frame);
      llr.tag.symbol = SYMBOL_W'(symbol);
      llr.tag.frame_gen = frame[0];
      for (int i = 0; i < LLRS_PER_BEAT; i++) begin
        llr.llr[i] = LLR_W'($urandom_range(0, 62) - 31);
        if (i < bits && sent < due) begin
          beat[(llr_index%LLRS_PER_BEAT)*LLR_W+:LLR_W] = llr.llr[i];
          llr_index++;
          if (llr_index % LLRS_PER_BEAT == 0) begin
            packet.beats.push_back(beat);
            packet.counts.push_back(LLRS_PER_BEAT);
            beat = '0;
          end
        end
      end
      sent++;
      // the packet is complete in the model with its last due bin
      if (sent == due) begin
        if (llr_index % LLRS_PER_BEAT != 0) begin
          packet.beats.push_back(beat);
          packet.counts.push_back(llr_index % LLRS_PER_BEAT);
        end
        expected[$].beats  = packet.beats;
        expected[$].counts = packet.counts;
      end
      if (sent == 1) begin
        expected.push_back(packet);
      end
    end
    if (cut_after >= 0 && cut_with_next) begin
      // marked forbidden when the next first bin brings the cut
      expected[$].epoch = -2;
      cut_next = 1'b1;
    end
    idle(period - ACTIVE_BINS - extra, id);
  endtask

  // DROP TAG MONITOR
  // Each change of the drop count shows the tag of the last symbol it counts
  count_t drop_count_prev;
  sym_tag_t drop_tags[$];
  int drop_chains[$];
  int drop_steps[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_count_prev = '0;
    end else if (drop_count != drop_count_prev) begin
      drop_tags.push_back(drop_tag);
      drop_chains.push_back(int'(drop_chain));
      drop_steps.push_back(int'(drop_count - drop_count_prev));
      drop_count_prev = drop_count;
    end
  end

  task automatic check_drop_tags();
    int skipped;
    skipped = 0;
    check(drop_tags.size() > 0, "no drop tag seen");
    foreach (drop_tags[i]) begin
      skipped += drop_steps[i];
      if (skipped <= skipped_tags.size()) begin
        check(
            drop_tags[i] == skipped_tags[skipped-1] && drop_chains[i] == skipped_chains[skipped-1],
            $sformatf(
            "drop tag %0d.%0d of chain %0d, expected %0d.%0d of chain %0d",
            drop_tags[i].frame,
            drop_tags[i].symbol,
            drop_chains[i],
            skipped_tags[skipped-1].frame,
            skipped_tags[skipped-1].symbol,
            skipped_chains[skipped-1]
            ));
      end
    end
    check(skipped == skipped_tags.size(), $sformatf(
          "drop count steps add to %0d, %0d symbols skipped", skipped, skipped_tags.size()));
  endtask

  // MONITOR
  bit in_packet;
  bit prev_stall;
  logic [47:0] prev_data;
  logic [31:0] prev_user;
  logic prev_last;
  int beat_index;
  packet_t current;
  bit dp_reset_seen;
  bit hold_quiet;  // TVALID must stay low until the datapath reset ends
  int kept_packets;  // packets shown when a datapath reset began
  logic dp_rst_n_prev;

  task automatic start_packet();
    int frame;
    int symbol;
    bit found;
    bit flag_expected;
    frame = int'(tuser[22:7]);
    symbol = int'(tuser[6:0]);
    found = 1'b0;
    flag_expected = (dropped_now != 0);
    while (expected.size() != 0) begin
      packet_t head;
      head = expected.pop_front();
      if (head.frame == frame && head.symbol == symbol && head.chain == int'(tuser[29])) begin
        current = head;
        found   = 1'b1;
        break;
      end
      check(!head.must_deliver, $sformatf("symbol %0d.%0d missing", head.frame, head.symbol));
      if (head.epoch == epoch) begin
        drops_seen++;
        skipped_tags.push_back(tag_of(head));
        skipped_chains.push_back(head.chain);
        flag_expected = 1'b1;
      end
    end
    check(found, $sformatf("unexpected packet %0d.%0d", frame, symbol));
    if (found) begin
      check(!current.forbidden, $sformatf(
            "flushed or cut symbol %0d.%0d of chain %0d delivered", frame, symbol, current.chain));
      if (current.flag >= 0) begin
        flag_expected = current.flag[0];
      end
    end
    check(tuser[25] == flag_expected, $sformatf(
          "drop flag %0d, expected %0d on %0d.%0d", tuser[25], flag_expected, frame, symbol));
    dropped_now = 0;
    beat_index  = 0;
    in_packet   = found;
  endtask

  // A flush discards every symbol of its chain that has not started at the port
  function automatic void mark_flushed(int c);
    bit shown_skipped;
    shown_skipped = 1'b0;
    foreach (expected[i]) begin
      if (expected[i].chain != c || expected[i].dropped) begin
        continue;
      end
      if (tvalid && !in_packet && !shown_skipped && expected[i].frame == int'(tuser[22:7]) &&
          expected[i].symbol == int'(tuser[6:0]) && int'(tuser[29]) == c) begin
        shown_skipped = 1'b1;
        continue;
      end
      expected[i].forbidden = 1'b1;
      expected[i].must_deliver = 1'b0;
      expected[i].epoch = -1;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int c = 0; c < CHAINS; c++) begin
        if (flush[c]) begin
          mark_flushed(c);
        end
      end
    end
    if (!rst_n) begin
      check(!tvalid, "TVALID during block reset");
      in_packet  = 1'b0;
      prev_stall = 1'b0;
      hold_quiet = 1'b0;
    end else begin
      if (prev_stall) begin
        check(tvalid && tdata == prev_data && tuser == prev_user && tlast == prev_last,
              "beat changed while stalled");
      end
      if (!dp_rst_n && dp_rst_n_prev) begin
        if (in_packet || tvalid) begin
          kept_packets++;
        end else begin
          hold_quiet = 1'b1;
        end
      end
      if (hold_quiet) begin
        check(!tvalid, "TVALID after a packet ended in datapath reset");
      end
      if (tvalid && tready) begin
        if (!in_packet) begin
          start_packet();
        end
        if (in_packet) begin
          check(beat_index < current.beats.size(), "too many beats");
          if (beat_index < current.beats.size()) begin
            check(tdata == current.beats[beat_index], $sformatf(
                  "data of beat %0d of %0d.%0d", beat_index, current.frame, current.symbol));
            check(int'(tuser[28:26]) == current.counts[beat_index] - 1, "LLR count");
            check(tuser[6:0] == current.symbol[6:0] && tuser[22:7] == current.frame[15:0],
                  "packet tag changed");
            check(tuser[24:23] == current.modulation, "modulation");
            check(tuser[31:30] == 2'b00, "TUSER high bits");
            check(int'(tuser[29]) == current.chain, "TUSER chain");
            check(tlast == (beat_index == current.beats.size() - 1), "TLAST position");
          end
          beat_index++;
          if (tlast) begin
            in_packet = 1'b0;
            delivered++;
            delivered_epoch++;
            if (!dp_rst_n) begin
              hold_quiet = 1'b1;
            end
          end
        end
      end
      prev_stall = tvalid && !tready;
      prev_data  = tdata;
      prev_user  = tuser;
      prev_last  = tlast;
      if (dp_rst_n) begin
        hold_quiet = 1'b0;
      end
    end
    dp_rst_n_prev = dp_rst_n;
  end

  // SINK
  int stall_min;
  int stall_max;
  int ready_percent;

  initial begin
    tready = 1'b1;
    forever begin
      @(posedge clk);
      #0.2;
      if (ready_percent < 100) begin
        tready = ($urandom_range(0, 99) < ready_percent);
      end
    end
  end

  task automatic stall(int count);
    int saved;
    saved = ready_percent;
    ready_percent = 100;
    @(posedge clk);
    #0.3;
    tready = 1'b0;
    repeat (count) @(posedge clk);
    #0.3;
    tready = 1'b1;
    ready_percent = saved;
  endtask

  // RESETS
  // Bins offered during a reset must be ignored; any packet of frame 999 fails
  task automatic offer_in_reset(int count);
    repeat (count) begin
      llr = '0;
      llr.valid = 1'b1;
      llr.first = 1'b1;
      llr.last = ($urandom_range(0, 1) == 0);
      llr.modulation = MOD_QPSK;
      llr.tag.frame = FRAME_W'(999);
      llr.tag.symbol = SYMBOL_W'($urandom_range(1, 127));
      @(posedge clk);
      #0.1;
    end
    llr = '0;
  endtask

  task automatic block_reset(int count);
    @(posedge clk);
    #0.1;
    rst_n = 1'b0;
    owner++;
    llr = '0;
    foreach (expected[i]) begin
      expected[i].epoch = -1;
      expected[i].must_deliver = 1'b0;
    end
    offer_in_reset(count);
    rst_n = 1'b1;
    epoch++;
    dropped_now = 0;
    delivered_epoch = 0;
  endtask

  // now starts the reset in the current cycle instead of the next one
  task automatic dp_reset(int count, bit now = 1'b0);
    if (!now) begin
      @(posedge clk);
      #0.1;
    end
    dp_rst_n = 1'b0;
    owner++;
    llr = '0;
    foreach (expected[i]) begin
      expected[i].epoch = -1;
      expected[i].must_deliver = 1'b0;
    end
    offer_in_reset(count);
    dp_rst_n = 1'b1;
    epoch++;
    dropped_now = 0;
  endtask

  function automatic bit pending();
    foreach (expected[i]) begin
      if (expected[i].epoch == epoch) begin
        return 1'b1;
      end
    end
    return in_packet;
  endfunction

  task automatic wait_drain(int limit);
    int waited;
    waited = 0;
    while (pending() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // CASES
  function automatic mod_e random_mod();
    return mod_e'($urandom_range(0, 3));
  endfunction

  task automatic run_short_stalls();
    ready_percent = 75;
    for (int s = 0; s < 24; s++) begin
      send_symbol(100 + s / 4, 1 + (s * 5) % 127, mod_e'((s / 4) % 4), 1'b1);
    end
  endtask

  task automatic run_qpsk();
    ready_percent = 100;
    for (int s = 1; s <= 8; s++) begin
      send_symbol(7, s, MOD_QPSK, 1'b1, 3300);
    end
    for (int s = 1; s <= 4; s++) begin
      send_symbol(8, s, MOD_64QAM, 1'b1, 3300);
    end
  endtask

  // A stall between a symbol's completion and the next admission grows the
  // backlog; up to about 1,400 cycles it stays within one 256-QAM symbol.
  task automatic run_backlog();
    ready_percent = 100;
    for (int s = 0; s < 16; s++) begin
      fork
        send_symbol(200, 1 + s, MOD_256QAM, 1'b1);
        begin
          repeat ($urandom_range(ACTIVE_BINS + 10, ACTIVE_BINS + 60)) @(posedge clk);
          stall(int'($urandom_range(200, 1340)));
        end
      join
    end
  endtask

  task automatic run_long_stall();
    ready_percent = 90;
    for (int s = 0; s < 14; s++) begin
      if (s == 1 || s == 8) begin
        fork
          stall(int'($urandom_range(3 * PERIOD, 4 * PERIOD)));
        join_none
      end
      send_symbol(300 + s / 7, 1 + s, (s < 7) ? MOD_256QAM : MOD_64QAM, 1'b0);
    end
    for (int s = 0; s < 3; s++) begin
      send_symbol(310, 20 + s, MOD_16QAM, 1'b1);
    end
  endtask

  task automatic run_dp_reset();
    ready_percent = 100;
    for (int round = 0; round < 4; round++) begin
      // backlog, then a reset while a packet is shown with TREADY low
      fork
        begin
          int id;
          id = owner;
          send_symbol(400 + round, 1, MOD_256QAM, 1'b0);
          if (id == owner) begin
            send_symbol(400 + round, 2, MOD_64QAM, 1'b0, 3400);
          end
        end
      join_none
      stall(PERIOD + 2000);
      wait (tvalid);
      repeat ($urandom_range(0, 200)) @(posedge clk);
      #0.3;
      tready = 1'b0;
      ready_percent = 100;
      fork
        begin
          repeat ($urandom_range(1, 400)) @(posedge clk);
          #0.3;
          tready = 1'b1;
        end
      join_none
      // long resets outlast the shown packet, one-cycle resets do not
      dp_reset((round % 2 == 0) ? int'($urandom_range(500, 3000)) : 1);
      send_symbol(410 + round, 3, random_mod(), 1'b1, PERIOD, 1'b1);
      wait_drain(4 * PERIOD);
      // a reset while a symbol is arriving and the port is idle
      fork
        send_symbol(420 + round, 4, random_mod(), 1'b0);
      join_none
      repeat ($urandom_range(10, 3000)) @(posedge clk);
      dp_reset(int'($urandom_range(1, 20)));
      send_symbol(430 + round, 6, random_mod(), 1'b1, 3300, 1'b1);
      wait_drain(4 * PERIOD);
      // a reset in the very cycle a packet is first shown, TREADY low
      #0.3;
      tready = 1'b0;
      fork
        send_symbol(440 + round, 7, random_mod(), 1'b0, 3300);
      join_none
      wait (tvalid);
      fork
        begin
          repeat ($urandom_range(1, 50)) @(posedge clk);
          #0.3;
          tready = 1'b1;
        end
      join_none
      dp_reset(int'($urandom_range(1, 100)), 1'b1);
      send_symbol(450 + round, 8, random_mod(), 1'b1, 3300, 1'b1);
      wait_drain(4 * PERIOD);
    end
    // resets swept over the cycles from a symbol's last bin to its first beat
    for (int offset = 0; offset < 10; offset++) begin
      fork
        send_symbol(460, 10 + offset, random_mod(), 1'b0, 3300);
      join_none
      @(last_bin_sent);
      repeat (offset) @(posedge clk);
      dp_reset(1 + offset % 3);
      send_symbol(470, 30 + offset, random_mod(), 1'b1, 3300, 1'b1);
      wait_drain(4 * PERIOD);
    end
  endtask

  task automatic run_block_reset();
    ready_percent = 70;
    for (int round = 0; round < 3; round++) begin
      fork
        begin
          int id;
          id = owner;
          send_symbol(500 + round, 1, MOD_256QAM, 1'b0);
          if (id == owner) begin
            send_symbol(500 + round, 2, MOD_16QAM, 1'b0);
          end
        end
      join_none
      wait (tvalid);
      repeat ($urandom_range(0, 1500)) @(posedge clk);
      block_reset(int'($urandom_range(1, 10)));
      send_symbol(510 + round, 3, random_mod(), 1'b1, 3300, 1'b1);
      wait_drain(4 * PERIOD);
      check(symbol_count == delivered_epoch, "symbol count after block reset");
      check(drop_count == 0, "drop count after block reset");
    end
  endtask

  // Short symbols are dropped whole with the flag on the next one, a long one
  // keeps its due bins, and no reservation may leak.
  task automatic run_malformed();
    ready_percent = 100;
    send_symbol(600, 1, MOD_16QAM, 1'b1);
    send_symbol(600, 2, MOD_256QAM, 1'b0, PERIOD, 1'b0, 1000, 1'b1);
    send_symbol(600, 3, MOD_64QAM, 1'b1);
    send_symbol(600, 4, MOD_256QAM, 1'b0, 600, 1'b0, 500, 1'b0);
    send_symbol(600, 5, MOD_256QAM, 1'b1);
    send_symbol(600, 6, MOD_QPSK, 1'b1, PERIOD, 1'b0, 2945);
    send_symbol(600, 7, MOD_256QAM, 1'b0, PERIOD, 1'b0, 2000, 1'b0);
    for (int s = 8; s < 14; s++) begin
      send_symbol(601, s, MOD_256QAM, 1'b1);
    end
    wait_drain(4 * PERIOD);
    // an early last flag frees the reservation at once, so the next symbol
    // fits even though the FIFO was full
    fork
      stall(2 * PERIOD + 200);
    join_none
    send_symbol(602, 1, MOD_256QAM, 1'b1);
    send_symbol(602, 2, MOD_256QAM, 1'b0, PERIOD, 1'b0, 1000, 1'b1);
    send_symbol(602, 3, MOD_256QAM, 1'b1);
    wait_drain(4 * PERIOD);
    // a first bin that aborts the symbol before it and is refused itself,
    // so the drop count steps by two and shows the refused symbol
    fork
      stall(3 * PERIOD);
    join_none
    send_symbol(603, 1, MOD_256QAM, 1'b1);
    send_symbol(603, 2, MOD_256QAM, 1'b0, 600, 1'b0, 500, 1'b0);
    send_symbol(603, 3, MOD_256QAM, 1'b0);
    send_symbol(603, 4, MOD_256QAM, 1'b1);
  endtask

  // FLUSHES PER CHAIN
  task automatic flush_chain(int c, int count);
    @(posedge clk);
    #0.1;
    flush_extra[c] = 1'b1;
    repeat (count) @(posedge clk);
    #0.1;
    flush_extra[c] = 1'b0;
  endtask

  // the sink stays ready from a given cycle on
  task automatic release_after(int count);
    fork
      begin
        repeat (count) @(posedge clk);
        #0.3;
        tready = 1'b1;
      end
    join_none
  endtask

  task automatic hold_sink();
    ready_percent = 100;
    #0.3;
    tready = 1'b0;
  endtask

  task automatic expect_counts(int drops0, int drops1, string what);
    check(int'(drop_counts[0]) == drops0 && int'(drop_counts[1]) == drops1, $sformatf(
          "%s: drop counts %0d/%0d, expected %0d/%0d",
          what,
          drop_counts[0],
          drop_counts[1],
          drops0,
          drops1
          ));
  endtask

  // H3 and the handover boundary: a flush of one chain never touches the
  // other chain's symbols, and the drop flag and TUSER name the right chain
  task automatic run_flush();
    int base0;
    int base1;
    ready_percent = 100;
    // A: chain 0 serves with two symbols queued behind a stall while chain 1
    // changes mode twice and goes through a datapath reset
    fork
      stall(PERIOD + 2500);
      begin
        repeat (2000) @(posedge clk);
        flush_chain(1, 1);
        repeat (3000) @(posedge clk);
        flush_chain(1, 300);
        repeat (1500) @(posedge clk);
        flush_chain(1, 1);
      end
    join_none
    for (int s = 1; s <= 4; s++) begin
      send_symbol(700, s, MOD_16QAM, 1'b1);
    end
    wait_drain(4 * PERIOD);
    expect_counts(0, 0, "mode changes of chain 1");
    // B: chain 1's first symbol queues behind chain 0's last ones and is
    // flushed; chain 0's are delivered, then chain 1 goes on
    hold_sink();
    send_symbol(701, 1, MOD_64QAM, 1'b1, 3400);
    send_symbol(701, 2, MOD_64QAM, 1'b1, 3400);
    send_symbol(900, 1, MOD_QPSK, 1'b0, 3400, 1'b0, -1, 1'b1, 1);
    flush_chain(1, 1);
    release_after(200);
    send_symbol(900, 2, MOD_QPSK, 1'b1, 3400, 1'b0, -1, 1'b1, 1, 0);
    wait_drain(4 * PERIOD);
    // C: a flush of chain 0 drops its queued symbol behind its started packet,
    // and chain 1's symbol behind both is delivered
    hold_sink();
    send_symbol(702, 1, MOD_QPSK, 1'b1, 3300);
    send_symbol(702, 2, MOD_QPSK, 1'b0, 3300);
    send_symbol(901, 1, MOD_256QAM, 1'b1, 3300, 1'b0, -1, 1'b1, 1);
    wait (tvalid);
    flush_chain(0, 20);
    release_after(100);
    wait_drain(4 * PERIOD);
    expect_counts(0, 0, "flushes");
    // D: chain 0's symbol is dropped for room and chain 1's next symbol
    // carries the flag; the drop names chain 0
    hold_sink();
    send_symbol(703, 1, MOD_256QAM, 1'b1);
    send_symbol(703, 2, MOD_256QAM, 1'b1);
    send_symbol(703, 3, MOD_256QAM, 1'b0);
    expected[$].dropped = 1'b1;
    expect_counts(1, 0, "room drop of chain 0");
    check(drop_chain == 1'b0 && drop_tag.frame == FRAME_W'(703) && drop_tag.symbol == 7'd3,
          "drop tag and chain of the room drop");
    release_after(1);
    idle(3000);
    send_symbol(902, 1, MOD_16QAM, 1'b1, PERIOD, 1'b0, -1, 1'b1, 1, 1);
    wait_drain(4 * PERIOD);
    // E: chain 1 takes chain 0's flag and is flushed while queued, so chain 0's
    // next delivered symbol carries it
    hold_sink();
    send_symbol(704, 1, MOD_256QAM, 1'b1, PERIOD, 1'b0, -1, 1'b1, 0, 0);
    send_symbol(704, 2, MOD_QPSK, 1'b1, PERIOD, 1'b0, -1, 1'b1, 0, 0);
    send_symbol(704, 3, MOD_256QAM, 1'b0);
    expected[$].dropped = 1'b1;
    send_symbol(903, 1, MOD_QPSK, 1'b0, PERIOD, 1'b0, -1, 1'b1, 1);
    flush_chain(1, 1);
    release_after(10);
    send_symbol(704, 4, MOD_QPSK, 1'b1, PERIOD, 1'b0, -1, 1'b1, 0, 1);
    wait_drain(4 * PERIOD);
    expect_counts(2, 0, "flag passed on");
    // F: chain 1's drop is forgiven by chain 1's flush before anything takes it
    hold_sink();
    send_symbol(904, 1, MOD_256QAM, 1'b1, PERIOD, 1'b0, -1, 1'b1, 1, 0);
    send_symbol(904, 2, MOD_256QAM, 1'b1, PERIOD, 1'b0, -1, 1'b1, 1, 0);
    send_symbol(904, 3, MOD_256QAM, 1'b0, PERIOD, 1'b0, -1, 1'b1, 1);
    expected[$].dropped = 1'b1;
    expect_counts(2, 1, "room drop of chain 1");
    check(drop_chain == 1'b1, "drop chain of chain 1's drop");
    fork
      flush_chain(1, 5);
    join_none
    idle(20);
    release_after(1);
    idle(3200);
    send_symbol(705, 1, MOD_QPSK, 1'b1, PERIOD, 1'b0, -1, 1'b1, 0, 0);
    wait_drain(4 * PERIOD);
    // G: with only the flushed chain waiting, its space is free at once, so a
    // 256-QAM symbol right after the flush fits beside the stalled packet
    hold_sink();
    send_symbol(706, 1, MOD_256QAM, 1'b1, 3300);
    send_symbol(706, 2, MOD_64QAM, 1'b0, 3300);
    wait (tvalid);
    flush_chain(0, 1);
    release_after(1500);
    send_symbol(706, 3, MOD_256QAM, 1'b1, 3300, 1'b1);
    wait_drain(4 * PERIOD);
    // H: chain 1's symbol is flushed in each of the cycles around its last
    // bin, while its words and descriptor move through the queues
    for (int offset = 0; offset < 10; offset++) begin
      hold_sink();
      send_symbol(707, 1 + offset, MOD_QPSK, 1'b1, 3210);
      fork
        begin
          @(last_bin_sent);
          if (offset == 0) begin
            // in the cycle of the last bin itself
            flush_extra[1] = 1'b1;
            @(posedge clk);
            #0.1;
            flush_extra[1] = 1'b0;
          end else begin
            repeat (offset - 1) @(posedge clk);
            flush_chain(1, 1);
          end
        end
      join_none
      send_symbol(905, 1 + offset, MOD_QPSK, 1'b0, 3220, 1'b0, -1, 1'b1, 1);
      release_after(1);
      send_symbol(707, 20 + offset, MOD_16QAM, 1'b1, 3300, 1'b0, -1, 1'b1, 0, 0);
      wait_drain(4 * PERIOD);
    end
    expect_counts(2, 1, "end of the flush cases");
  endtask

  // Cut symbols are discarded uncounted and unflagged; a flag that a cut
  // symbol had taken goes to the next one
  task automatic run_cut();
    ready_percent = 90;
    send_symbol(800, 1, MOD_16QAM, 1'b1);
    send_symbol(800, 2, MOD_256QAM, 1'b0, PERIOD, 1'b0, -1, 1'b1, 0, -1, 1000);
    send_symbol(800, 3, MOD_64QAM, 1'b1, PERIOD, 1'b0, -1, 1'b1, 0, 0);
    send_symbol(800, 4, MOD_256QAM, 1'b0, 2000, 1'b0, -1, 1'b1, 0, -1, 500, 1'b1);
    send_symbol(800, 5, MOD_QPSK, 1'b1, PERIOD, 1'b1, -1, 1'b1, 0, 0);
    // a cut on an idle cycle with no symbol open does nothing
    #0.1;
    llr.cut = 1'b1;
    idle(1);
    send_symbol(910, 6, MOD_QPSK, 1'b1, PERIOD, 1'b0, -1, 1'b1, 1, 0);
    send_symbol(910, 7, MOD_64QAM, 1'b0, PERIOD, 1'b0, -1, 1'b1, 1, -1, 2900);
    wait_drain(4 * PERIOD);
    expect_counts(0, 0, "cut symbols");
    // a room drop, then the next symbol takes the flag and is cut
    hold_sink();
    send_symbol(801, 1, MOD_256QAM, 1'b1, PERIOD, 1'b0, -1, 1'b1, 0, 0);
    send_symbol(801, 2, MOD_256QAM, 1'b1, PERIOD, 1'b0, -1, 1'b1, 0, 0);
    send_symbol(801, 3, MOD_256QAM, 1'b0);
    expected[$].dropped = 1'b1;
    release_after(1);
    idle(2000);
    send_symbol(801, 4, MOD_QPSK, 1'b0, PERIOD, 1'b0, -1, 1'b1, 0, -1, 100);
    send_symbol(801, 5, MOD_QPSK, 1'b1, PERIOD, 1'b0, -1, 1'b1, 0, 1);
    wait_drain(4 * PERIOD);
    expect_counts(1, 0, "drop before a cut");
    check(symbol_counts[1] == 1, "chain 1 symbol count");
  endtask

  // WATCHDOG
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_llr_out: timeout");
  end

  // MAIN
  initial begin
    if (!$value$plusargs("case=%s", test_case)) begin
      $fatal(1, "tb_llr_out: +case missing");
    end
    llr = '0;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    flush_extra = '0;
    cut_next = 1'b0;
    ready_percent = 100;
    errors = 0;
    epoch = 0;
    cycle = 0;
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    dp_rst_n = 1'b1;
    case (test_case)
      "short_stalls": run_short_stalls();
      "qpsk": run_qpsk();
      "backlog": run_backlog();
      "long_stall": run_long_stall();
      "dp_reset": run_dp_reset();
      "block_reset": run_block_reset();
      "malformed": run_malformed();
      "flush": run_flush();
      "cut": run_cut();
      default: $fatal(1, "tb_llr_out: unknown case %s", test_case);
    endcase
    ready_percent = 100;
    tready = 1'b1;
    wait_drain(8 * PERIOD);
    idle(50);
    foreach (expected[i]) begin
      check(!expected[i].must_deliver, $sformatf(
            "symbol %0d.%0d never delivered", expected[i].frame, expected[i].symbol));
      if (expected[i].epoch == epoch) begin
        drops_seen++;
        skipped_tags.push_back(tag_of(expected[i]));
        skipped_chains.push_back(expected[i].chain);
      end
    end
    check(!in_packet, "packet left open");
    if (test_case == "dp_reset") begin
      check(kept_packets >= 8, "too few datapath resets met a shown packet");
    end
    check(delivered > 0, "nothing delivered");
    if (test_case == "long_stall" || test_case == "malformed" || test_case == "flush" ||
        test_case == "cut") begin
      check(drops_seen > 0, "long stall dropped nothing");
      check(drop_count == drops_seen, $sformatf(
            "drop count %0d, skipped %0d", drop_count, drops_seen));
      check_drop_tags();
    end else if (test_case != "dp_reset" && test_case != "block_reset") begin
      check(drop_count == 0, "unexpected drops");
    end
    $display("tb_llr_out %s: %0d cycles, %0d packets delivered, %0d dropped, %0d kept, %0d errors",
             test_case, cycle, delivered, drop_count, kept_packets, errors);
    if (errors != 0) begin
      $error("tb_llr_out: %0d errors", errors);
    end
    $finish;
  end

endmodule
