// Frame streams of two chains with handovers, cuts and mode changes through the selector check wrapper, for the simulation twins of its proofs.
module tb_fv_select;

  import cup_pkg::*;

  localparam int unsigned FRAMES = 600;
  localparam int unsigned SYMBOL_CYCLES = 8;
  localparam int unsigned FRAME_CYCLES = SYMS_PER_FRAME * SYMBOL_CYCLES;
  localparam tstamp_t SAMPLE = 64'h1_0000;
  localparam int unsigned SHORT_LAG = 2 * SYMBOL_CYCLES + 6;
  localparam int unsigned LONG_LAG = 2 * SYMBOL_CYCLES + 300;
  localparam int unsigned SLOW_GAP = 300;  // idle cycles between frames of the slow chain

  logic clk = 1'b0;
  logic rst_n;
  eqin_t [1:0] eq;
  sel_frame_t [1:0] frame;
  mode_e [1:0] mode;
  handover_t handover;
  int cycle = 0;
  int progress_checks = 0;
  int passed_ends = 0;
  int refusals = 0;
  int wait_checks = 0;
  int open_waits = 0;
  int handover_progress = 0;  // progress checks in a HANDOVER cycle
  int delivered = 0;
  int chain1_bins = 0;
  int frame_start[2] = '{0, 0};
  int first_data[2] = '{0, 0};  // cycle of the next symbol 1
  bit done = 1'b0;
  int slow_chain;  // the chain with the long lag

  always #1 clk = !clk;

  fv_select u_fv (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_eq      (eq),
      .i_frame   (frame),
      .i_mode    (mode),
      .i_handover(handover)
  );

  function automatic tstamp_t t_of(int at);
    // the low word of T wraps inside the run
    return 64'h0000_0042_FFFF_0000 + tstamp_t'(at) * SAMPLE;
  endfunction

  // EVENT COUNTS
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      progress_checks <= progress_checks + int'(u_fv.ready[0]) + int'(u_fv.ready[1]);
      passed_ends     <= passed_ends + int'(u_fv.passed_r[0] && !u_fv.passed[0]) +
          int'(u_fv.passed_r[1] && !u_fv.passed[1]);
      refusals <= refusals + int'(u_fv.ev[0].refused) + int'(u_fv.ev[1].refused);
      wait_checks <= wait_checks + int'(u_fv.waits[0]) + int'(u_fv.waits[1]);
      open_waits <= open_waits + int'(u_fv.waits[0] && !u_fv.held_passed[0]) +
          int'(u_fv.waits[1] && !u_fv.held_passed[1]);
      handover_progress <= handover_progress +
          int'(u_fv.handover_moves && (u_fv.ready[0] || u_fv.ready[1]));
      delivered <= delivered + int'(u_fv.deliver[0]) + int'(u_fv.deliver[1]);
      chain1_bins <= chain1_bins + int'(u_fv.out.eq.valid && u_fv.out.chain == 1'b1);
    end
  end

  // FRAME STREAMS
  // Frame k of chain c starts at a per-chain phase, commits a few cycles
  // later and sends symbols 0 to 127 after a lag. Now and then a frame
  // stops early or carries a stray symbol of a frame that is not in flight.
  // One chain has a long lag and idle cycles between its frames, so its
  // frames drift against the other chain's, either chain's first data symbol
  // can come first after a HANDOVER, and a frame of the slow chain can be
  // open with no passed frame of its chain in flight.
  task automatic chain_stream(int c, int lag, int period);
    int phase;
    phase = $urandom_range(0, FRAME_CYCLES - 1);
    repeat (phase) @(negedge clk);
    for (int k = 0; k < FRAMES; k++) begin
      int start;
      int last;
      start = cycle;
      frame_start[c] = cycle;
      first_data[c] = cycle + lag + SYMBOL_CYCLES;
      last = ($urandom_range(9) == 0) ? $urandom_range(1, SYMS_PER_FRAME - 1) : SYMS_PER_FRAME - 1;
      // the branches copy the loop values, because the loop goes on without them
      fork
        begin
          automatic int number = 100 * c + k;
          automatic int begun = start;
          repeat (3) @(negedge clk);
          frame[c].commit = 1'b1;
          frame[c].reanchor = 1'b0;
          frame[c].frame = FRAME_W'(number);
          frame[c].t = t_of(begun);
          @(negedge clk);
          frame[c].commit = 1'b0;
        end
        begin
          automatic int number = 100 * c + k;
          automatic int final_symbol = last;
          repeat (lag) @(negedge clk);
          for (int s = 0; s <= final_symbol; s++) begin
            logic demap;
            logic stray;
            demap = $urandom_range(19) != 0;
            stray = $urandom_range(199) == 0;
            for (int b = 0; b < SYMBOL_CYCLES - 3; b++) begin
              eq[c] = '0;
              eq[c].valid = 1'b1;
              eq[c].first = (b == 0);
              eq[c].last = (b == SYMBOL_CYCLES - 4);
              eq[c].demap = demap;
              eq[c].y = $urandom;
              eq[c].bin = BIN_W'(b);
              eq[c].tag.frame = FRAME_W'(stray ? number + 50 : number);
              eq[c].tag.symbol = SYMBOL_W'(s);
              @(negedge clk);
            end
            eq[c] = '0;
            repeat (3) @(negedge clk);
          end
        end
      join_any
      wait (cycle >= start + period);
      @(negedge clk);
    end
  endtask

  // DISTURBANCES
  // A HANDOVER to the other chain every few frames, on or near the start of
  // one of its frames, and cuts, re-anchors and mode changes of either chain
  task automatic disturb();
    int target;
    int named;
    int placement;
    bit aligned;
    bit on_symbol;
    bit old_off;
    target = 1;
    while (!done) begin
      repeat ($urandom_range(2 * FRAME_CYCLES, 5 * FRAME_CYCLES)) @(negedge clk);
      // most of them just after a frame of the serving chain starts, so that
      // the new chain's next frame overlaps it, and some on the first data
      // symbol of the new chain's frame, with T_h at its commit and half of
      // them with the old chain disabled just before
      placement = $urandom_range(7);
      aligned   = placement < 4;
      on_symbol = placement == 4 || placement == 5;
      old_off   = on_symbol && $urandom_range(1) == 0;
      if (aligned) begin
        for (int i = 0; i < 2 * FRAME_CYCLES && cycle != frame_start[1-target] + 5; i++) begin
          @(negedge clk);
        end
      end
      if (on_symbol) begin
        for (int i = 0; i < 2 * FRAME_CYCLES && cycle != first_data[target] - 10; i++) begin
          @(negedge clk);
        end
        if (old_off) begin
          mode[1-target] = MODE_DISABLED;
        end
        repeat (10) @(negedge clk);
      end
      // one in five names the chain that serves already
      named = target;
      if ($urandom_range(4) == 0) begin
        named = 1 - target;
      end
      handover.apply = 1'b1;
      handover.chain = named[0];
      handover.apply_time =
          t_of(on_symbol ? frame_start[target] : aligned ? cycle : cycle - $urandom_range(0, 40));
      @(negedge clk);
      handover = '0;
      if (old_off) begin
        repeat ($urandom_range(1, 50)) @(negedge clk);
        mode[1-target] = MODE_SYNC;
        repeat ($urandom_range(1, FRAME_CYCLES)) @(negedge clk);
        mode[1-target] = MODE_TRACK;
      end
      target = 1 - named;
      if ($urandom_range(2) == 0) begin
        int c;
        c = $urandom_range(1);
        repeat ($urandom_range(0, FRAME_CYCLES)) @(negedge clk);
        case ($urandom_range(
            3
        ))
          0: begin
            frame[c].cut = 1'b1;
            repeat ($urandom_range(1, 20)) @(negedge clk);
            frame[c].cut = 1'b0;
          end
          1: begin
            mode[c] = MODE_HOLDOVER;
            repeat ($urandom_range(1, FRAME_CYCLES)) @(negedge clk);
            mode[c] = MODE_TRACK;
          end
          2: begin
            mode[c] = MODE_DISABLED;
            repeat ($urandom_range(1, 50)) @(negedge clk);
            mode[c] = MODE_SYNC;
            repeat ($urandom_range(1, FRAME_CYCLES)) @(negedge clk);
            mode[c] = MODE_TRACK;
          end
          default: begin
            frame[c].commit = 1'b1;
            frame[c].reanchor = 1'b1;
            frame[c].t = t_of(cycle);
            @(negedge clk);
            frame[c].commit   = 1'b0;
            frame[c].reanchor = 1'b0;
          end
        endcase
      end
    end
  endtask

  initial begin
    rst_n    = 1'b0;
    eq       = '0;
    frame    = '0;
    mode     = {2{MODE_TRACK}};
    handover = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    slow_chain = $urandom_range(1);
    fork
      chain_stream(0, slow_chain == 0 ? LONG_LAG : SHORT_LAG,
                   slow_chain == 0 ? FRAME_CYCLES + SLOW_GAP : FRAME_CYCLES);
      chain_stream(1, slow_chain == 1 ? LONG_LAG : SHORT_LAG,
                   slow_chain == 1 ? FRAME_CYCLES + SLOW_GAP : FRAME_CYCLES);
      disturb();
    join_any
    done = 1'b1;
    repeat (50) @(negedge clk);
    if (progress_checks < 20 || passed_ends < 20 || refusals < 3 || wait_checks < 3 ||
        open_waits < 5 || handover_progress < 5 || delivered < 10000 || chain1_bins == 0) begin
      $error(
          "too few checked events: %0d progress checks (%0d in a HANDOVER cycle), %0d passed frames ended, %0d refusals, %0d waits (%0d on an open frame), %0d bins delivered",
          progress_checks, handover_progress, passed_ends, refusals, wait_checks, open_waits,
          delivered);
    end
    $display(
        "tb_fv_select: %0d cycles, %0d progress checks (%0d in a HANDOVER cycle), %0d waits (%0d on an open frame), %0d passed frames ended, %0d refusals, %0d bins delivered",
        cycle, progress_checks, handover_progress, wait_checks, open_waits, passed_ends, refusals,
        delivered);
    $finish;
  end

endmodule
