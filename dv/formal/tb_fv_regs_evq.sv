// Random event bursts, pops and reads to the event FIFO check wrapper, for the simulation twins of its proofs.
module tb_fv_regs_evq;
  import cup_pkg::*;

  localparam int unsigned CYCLES = 400_000;
  localparam int unsigned RX_CHAINS = 2;
  localparam logic [15:0] ADDRS[8] = '{
      16'h0780,
      16'h0784,
      16'h0788,
      16'h078C,
      16'h0790,
      16'h0794,
      16'h0798,
      16'h079C
  };

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic                    wr_en;
  logic    [         15:0] wr_addr;
  logic    [         31:0] wr_data;
  logic    [         31:0] wr_mask;
  logic    [         15:0] rd_addr;
  tstamp_t                 t;
  ev_vec_t [RX_CHAINS-1:0] events;
  logic                    watch;
  logic    [          4:0] watch_index;
  chain_t                  watch_chain;

  always #1 clk = !clk;

  fv_regs_evq #(
      .RX_CHAINS(RX_CHAINS)
  ) u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_wr_en      (wr_en),
      .i_wr_addr    (wr_addr),
      .i_wr_data    (wr_data),
      .i_wr_mask    (wr_mask),
      .i_rd_addr    (rd_addr),
      .i_t          (t),
      .i_events     (events),
      .i_watch      (watch),
      .i_watch_index(watch_index),
      .i_watch_chain(watch_chain)
  );

  // EVENT COUNTS
  int followed = 0;
  int followed_burst = 0;
  int followed_chain = 0;
  int lost = 0;
  int dropped = 0;
  int full_pops = 0;
  int head_reads = 0;

  always_ff @(posedge clk) begin
    if (!u_fv.booting) begin
      followed <= followed + int'(u_fv.left_r);
      followed_burst <= followed_burst + int'(u_fv.left_r && u_fv.rank_r != '0);
      followed_chain <= followed_chain + int'(u_fv.left_r && u_fv.chain_r != '0);
      lost <= lost + int'(u_fv.lost_r);
      dropped <= dropped + int'(u_fv.refused);
      full_pops <= full_pops + int'(u_fv.count_r == 32 && u_fv.burst2_r != '0 && u_fv.pop);
      head_reads     <= head_reads + int'(u_fv.at_head && rd_addr inside {16'h0784, 16'h0788,
          16'h078C, 16'h0790});
    end
  end

  // STIMULUS
  // Phases of a few hundred cycles either fill the FIFO with bursts or drain
  // it with pops, so it runs full, empty and in between.
  initial begin
    static int phase_left = 0;
    static int event_rate = 0;
    static int pop_rate = 0;
    rst_n       = 1'b0;
    wr_en       = 1'b0;
    wr_addr     = '0;
    wr_data     = '0;
    wr_mask     = '0;
    rd_addr     = '0;
    t           = {$urandom, $urandom};
    events      = '0;
    watch       = 1'b0;
    watch_index = '0;
    watch_chain = '0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (phase_left == 0) begin
        event_rate = $urandom_range(0, 25);
        pop_rate   = $urandom_range(1, 90);
        phase_left = $urandom_range(50, 800);
      end
      phase_left--;

      t = t + 64'($urandom_range(65000, 66000));
      for (int k = 0; k < RX_CHAINS; k++) begin
        events[k].raise = '0;
        if ($urandom_range(99) < event_rate) begin
          events[k].raise = EV_CODES'({$urandom, $urandom});
          if ($urandom_range(19) == 0) events[k].raise = '1;
          if ($urandom_range(1) == 0)
            events[k].raise = EV_CODES'(1) << $urandom_range(EV_CODES - 1);
          if ($urandom_range(3) == 0) events[k].raise = '0;
        end
        for (int c = 0; c < EV_CODES; c++) events[k].data[c] = $urandom;
      end

      wr_en   = ($urandom_range(99) < pop_rate);
      wr_addr = ($urandom_range(9) == 0) ? ADDRS[$urandom_range(7)] : 16'h0794;
      wr_data = ($urandom_range(9) == 0) ? $urandom : 32'd1;
      wr_mask = ($urandom_range(9) == 0) ? {{24{1'b1}}, 8'($urandom)} : '1;
      if (wr_addr == 16'h079C && $urandom_range(1) == 0) wr_data = 32'($urandom_range(0, 40));
      rd_addr     = ADDRS[$urandom_range(7)];
      watch       = 1'($urandom);
      watch_index = 5'($urandom_range(0, EV_CODES));
      watch_chain = chain_t'($urandom_range(0, RX_CHAINS - 1));
      rst_n       = ($urandom_range(19_999) != 0);
      @(negedge clk);
    end
    if (followed < 1000 || followed_burst < 700 || followed_chain < 300 || lost < 900 || dropped < 60000 ||
        full_pops < 1000 || head_reads < 1500) begin
      $error("too few checked events");
    end
    $display(
        "tb_fv_regs_evq: %0d followed events popped (%0d behind another event of their cycle, %0d of chain 1), %0d lost",
        followed, followed_burst, followed_chain, lost);
    $display("tb_fv_regs_evq: %0d events dropped, %0d full writes with a pop, %0d head reads",
             dropped, full_pops, head_reads);
    $finish;
  end

endmodule
