// Full-size symbols with stalls and resets through the LLR output check wrapper, for the simulation twins of its proofs.
module tb_fv_llr_out;

  import cup_pkg::*;

  localparam int unsigned SYMBOLS = 300;

  logic          clk = 1'b0;
  logic          rst_n;
  logic    [1:0] flush;
  llrbin_t       llr;
  logic          tready;
  logic          pick;
  int            sent_a = 0;
  int            ordered = 0;
  int            flagged = 0;
  int            beats = 0;

  always #1 clk = !clk;

  fv_llr_out u_fv (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_flush (flush),
      .i_llr   (llr),
      .i_tready(tready),
      .i_pick  (pick)
  );

  // EVENT COUNTS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      sent_a  <= sent_a + int'(u_fv.a_out && tready && u_fv.tlast);
      ordered <= ordered + int'(u_fv.b_out && u_fv.a_sent_r && u_fv.beat_r == '0 && tready);
      flagged <= flagged + int'(u_fv.a_out && u_fv.out_drop && u_fv.beat_r == '0 && tready);
      beats   <= beats + int'(u_fv.handshake);
    end
  end

  // SINK
  // Mostly ready, with stalls long enough in some phases to drop symbols
  initial begin
    tready = 1'b0;
    forever begin
      @(negedge clk);
      if ($urandom_range(2999) == 0) begin
        tready = 1'b0;
        repeat ($urandom_range(3000, 12000)) @(negedge clk);
      end
      tready = $urandom_range(99) < 80;
    end
  end

  // SYMBOL SOURCE
  // Tags rise symbol by symbol and runs of symbols come from one chain. Some
  // symbols end early on a last flag, are cut by the next first bin or by a
  // cut pulse, and flushes of either chain come between and inside symbols.
  int chain;

  task automatic send_symbol(int frame, int symbol, mod_e modulation);
    int total;
    int cut;
    total = (symbol % 4 == 0) ? MAX_DATA_BINS : MAX_DATA_BINS - 1;
    cut = ($urandom_range(9) == 0) ? $urandom_range(1, total - 1) : total;
    llr.chain = chain_t'(chain);
    // now and then a flush of either chain inside the symbol
    if ($urandom_range(19) == 0) begin
      fork
        begin
          int which;
          which = $urandom_range(1);
          repeat ($urandom_range(1, 3000)) @(negedge clk);
          flush[which] = 1'b1;
          repeat ($urandom_range(1, 5)) @(negedge clk);
          flush[which] = 1'b0;
        end
      join_none
    end
    for (int index = 0; index < cut; index++) begin
      while ($urandom_range(
          9
      ) == 0) begin
        llr.valid = 1'b0;
        @(negedge clk);
      end
      llr.valid = 1'b1;
      llr.cut = 1'b0;
      llr.first = (index == 0);
      llr.last = (index == total - 1) || ((cut < total) && (index == cut - 1) && $urandom_range(1));
      for (int i = 0; i < LLRS_PER_BEAT; i++) begin
        llr.llr[i] = LLR_W'($urandom);
      end
      llr.modulation = modulation;
      llr.tag.frame = FRAME_W'(frame);
      llr.tag.symbol = SYMBOL_W'(symbol);
      llr.tag.frame_gen = frame[0];
      @(negedge clk);
    end
    llr.valid = 1'b0;
    llr.cut   = (cut < total) && ($urandom_range(2) == 0);
    @(negedge clk);
    llr.cut = 1'b0;
    repeat ($urandom_range(2, 1500)) @(negedge clk);
  endtask

  initial begin
    int frame;
    int symbol;
    rst_n = 1'b0;
    flush = '0;
    llr   = '0;
    pick  = 1'b0;
    chain = 0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    frame  = 5;
    symbol = 1;
    for (int count = 0; count < SYMBOLS; count++) begin
      pick = $urandom_range(1) == 0;
      send_symbol(frame, symbol, mod_e'($urandom_range(3)));
      if (count % 13 == 12) begin
        flush[$urandom_range(1)] = 1'b1;
        repeat ($urandom_range(1, 20)) @(negedge clk);
        flush = '0;
      end
      if ($urandom_range(5) == 0) begin
        chain = 1 - chain;
      end
      if (count == 150) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      symbol++;
      if (symbol > 127) begin
        symbol = 1;
        frame++;
      end
    end
    repeat (20000) @(negedge clk);
    if (sent_a < 15 || ordered < 6 || flagged < 2) begin
      $error("too few checked events: %0d tracked packets, %0d ordered pairs, %0d flagged", sent_a,
             ordered, flagged);
    end
    $display("tb_fv_llr_out: %0d beats, %0d tracked packets, %0d ordered pairs, %0d flagged",
             beats, sent_a, ordered, flagged);
    $finish;
  end

endmodule
