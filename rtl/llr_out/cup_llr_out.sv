// LLR packing, whole-symbol FIFO and AXI4-Stream output shared by the receive chains.
module cup_llr_out
  import cup_pkg::*;
  import cup_llr_out_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic     [RX_CHAINS-1:0] i_flush,
    input  llrbin_t                  i_llr,
    output logic                     o_tvalid,
    input  logic                     i_tready,
    output logic     [         47:0] o_tdata,
    output logic                     o_tlast,
    output logic     [         31:0] o_tuser,
    output count_t   [RX_CHAINS-1:0] o_drop_count,
    output sym_tag_t                 o_drop_tag,
    output chain_t                   o_drop_chain,
    output count_t   [RX_CHAINS-1:0] o_symbol_count
);

  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned RQ_DEPTH = 4;
  // Each queued symbol holds at least a QPSK symbol's words, which bounds the
  // descriptors, so admission needs no check of its own for them.
  localparam int unsigned MIN_SYM_WORDS = 32'(symbol_words(symbol_beats(MOD_QPSK, SYMBOL_W'(1))));
  localparam int unsigned DESC_DEPTH = CAP_WORDS / MIN_SYM_WORDS + 1;
  localparam int unsigned WQ_W = WORD_W + 2 + $bits(desc_t);
  localparam int unsigned DQ_W = 1 + $bits(desc_t);
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned RQ_COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned ITEM_COUNT_W = $clog2(DESC_DEPTH + WQ_DEPTH + 2);

  typedef logic [RX_CHAINS-1:0] chains_t;

  function automatic logic chain_in(chains_t chains, chain_t chain);
    return (32'(chain) < RX_CHAINS) ? chains[32'(chain)] : 1'b0;
  endfunction

  // FLUSH
  // A flush discards the flushed chains' symbols that have not started at the
  // port. When nothing of another chain waits, the unit is cleared as a whole
  // and keeps only a started packet, so the freed space is usable at once.
  // Otherwise each discarded symbol keeps its words until the output reaches
  // it and skips it.
  logic run;
  logic keep;
  logic clear;
  logic other_waits;

  // PACKER
  logic admit;
  logic [WORDS_W-1:0] admit_words;
  chain_mask_t admit_drop;
  logic drop;
  logic abort;
  logic silent;
  logic pack_active;
  logic pack_flushing;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t pack_desc;  // chain and flags only
  /* verilator lint_on UNUSEDSIGNAL */
  sym_tag_t active_tag;
  logic pack_push;
  logic [WORD_W-1:0] pack_word;
  logic pack_last;
  logic pack_abort;
  desc_t word_desc;
  chain_mask_t clear_owed;
  logic [WORDS_W-1:0] reserved_r;
  logic [WORDS_W-1:0] reserved_nxt;

  cup_llr_out_pack #(
      .RX_CHAINS(RX_CHAINS)
  ) u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_flush      (i_flush),
      .i_owed       (clear_owed),
      .i_llr        (i_llr),
      .i_free_words (WORDS_W'(CAP_WORDS) - reserved_r),
      .o_admit      (admit),
      .o_admit_words(admit_words),
      .o_admit_drop (admit_drop),
      .o_drop       (drop),
      .o_abort      (abort),
      .o_silent     (silent),
      .o_active     (pack_active),
      .o_flushing   (pack_flushing),
      .o_active_desc(pack_desc),
      .o_active_tag (active_tag),
      .o_push       (pack_push),
      .o_word       (pack_word),
      .o_word_last  (pack_last),
      .o_word_abort (pack_abort),
      .o_word_desc  (word_desc)
  );

  assign run = i_rst_n && !clear;

  // WRITE QUEUE
  logic wq_pop;
  logic [WQ_W-1:0] wq_data;
  logic wq_empty;
  logic wq_full;
  logic [WQ_COUNT_W-1:0] wq_count;
  logic [WORD_W-1:0] wq_word;
  logic wq_last;
  logic wq_abort;
  desc_t wq_desc;

  cup_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .i_clk  (i_clk),
      .i_rst_n(run),
      .i_push (pack_push),
      .i_data ({pack_word, pack_last, pack_abort, word_desc}),
      .i_pop  (wq_pop),
      .o_data (wq_data),
      .o_empty(wq_empty),
      .o_full (wq_full),
      .o_count(wq_count)
  );

  assign {wq_word, wq_last, wq_abort, wq_desc} = wq_data;

  // RAM SCHEDULE
  // Writes take every other cycle while the reader wants the RAM, which is
  // the packer's peak rate of one word per two bins.
  logic phase_r;
  logic read_want;
  logic ram_write;
  logic ram_read;
  logic discard;
  logic [ADDR_W-1:0] commit_ptr_r;  // end of the last complete symbol
  logic [ADDR_W-1:0] commit_ptr_nxt;
  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] wr_ptr_nxt;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_nxt;
  logic [ADDR_W-1:0] rd_ptr_inc;
  logic [WORD_W-1:0] ram_rdata;
  logic inflight_r;
  logic [RQ_COUNT_W-1:0] rq_count;
  logic active_r;
  logic [WORDS_W-1:0] read_left_r;
  logic [WORDS_W-1:0] read_left_nxt;

  assign read_want = active_r && (read_left_r != '0) &&
      (32'(rq_count) + 32'(inflight_r) < RQ_DEPTH);
  // An abort marker takes a write slot without touching the RAM and rewinds
  // the write pointer over the symbol's words.
  assign wq_pop = run && !wq_empty && (phase_r || !read_want);
  assign discard = wq_pop && wq_abort;
  assign ram_write = wq_pop && !wq_abort;
  assign ram_read = !wq_pop && read_want;

  function automatic logic [ADDR_W-1:0] next_addr(logic [ADDR_W-1:0] addr);
    return (addr == ADDR_W'(CAP_WORDS - 1)) ? '0 : addr + 1'b1;
  endfunction

  assign rd_ptr_inc = next_addr(rd_ptr_r);

  cup_ram_sp #(
      .DEPTH(CAP_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   ((ram_write || ram_read) && i_rst_n),
      .i_we   (ram_write),
      .i_addr (ram_write ? wr_ptr_r : rd_ptr_r),
      .i_wdata(wq_word),
      .o_rdata(ram_rdata)
  );

  // DESCRIPTORS
  // A descriptor enters when the symbol's last word is in the RAM, so only
  // complete symbols are ever released to the port. A flushed symbol enters
  // marked dead, or is one of the chain's entries counted dead at the flush.
  logic desc_pop;
  logic desc_push;
  logic desc_kill_in;
  logic desc_head_kill;
  desc_t desc_head;
  logic desc_empty;
  logic desc_full;
  logic [DESC_COUNT_W-1:0] desc_count;
  logic head_dead;
  logic load;
  logic skip;

  assign desc_push = ram_write && wq_last;

  cup_fifo #(
      .WIDTH(DQ_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_queue (
      .i_clk  (i_clk),
      .i_rst_n(run),
      .i_push (desc_push),
      .i_data ({desc_kill_in, wq_desc}),
      .i_pop  (desc_pop),
      .o_data ({desc_head_kill, desc_head}),
      .o_empty(desc_empty),
      .o_full (desc_full),
      .o_count(desc_count)
  );

  // KILL COUNTS
  // At a flush of chain c, every last word of c in the write queue and every
  // entry of c in the descriptor queue is dead. Both queues keep their order,
  // so counting the dead ones and taking them first at the head is exact.
  logic [RX_CHAINS-1:0][  WQ_COUNT_W-1:0] wq_words_r;  // entries of the chain
  logic [RX_CHAINS-1:0][  WQ_COUNT_W-1:0] wq_words_nxt;
  logic [RX_CHAINS-1:0][  WQ_COUNT_W-1:0] wq_lasts_r;  // last words of the chain
  logic [RX_CHAINS-1:0][  WQ_COUNT_W-1:0] wq_lasts_nxt;
  logic [RX_CHAINS-1:0][  WQ_COUNT_W-1:0] wq_dead_r;
  logic [RX_CHAINS-1:0][  WQ_COUNT_W-1:0] wq_dead_nxt;
  logic [RX_CHAINS-1:0][DESC_COUNT_W-1:0] dq_entries_r;
  logic [RX_CHAINS-1:0][DESC_COUNT_W-1:0] dq_entries_nxt;
  logic [RX_CHAINS-1:0][DESC_COUNT_W-1:0] dq_dead_r;
  logic [RX_CHAINS-1:0][DESC_COUNT_W-1:0] dq_dead_nxt;

  always_comb begin
    desc_kill_in = 1'b0;
    head_dead    = 1'b0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      logic push_here;
      logic pop_here;
      logic last_in;
      logic last_out;
      logic enter;
      logic leave;
      push_here = pack_push && (32'(word_desc.chain) == c);
      pop_here = wq_pop && (32'(wq_desc.chain) == c);
      last_in = push_here && pack_last;
      last_out = pop_here && wq_last;
      enter = desc_push && (32'(wq_desc.chain) == c);
      leave = desc_pop && (32'(desc_head.chain) == c);
      if (last_out && (wq_dead_r[c] != '0 || i_flush[c])) begin
        desc_kill_in = 1'b1;
      end
      if (!desc_empty && (32'(desc_head.chain) == c) && (dq_dead_r[c] != '0 || i_flush[c])) begin
        head_dead = 1'b1;
      end
      wq_words_nxt[c] = wq_words_r[c] + WQ_COUNT_W'(push_here) - WQ_COUNT_W'(pop_here);
      wq_lasts_nxt[c] = wq_lasts_r[c] + WQ_COUNT_W'(last_in) - WQ_COUNT_W'(last_out);
      dq_entries_nxt[c] = dq_entries_r[c] + DESC_COUNT_W'(enter) - DESC_COUNT_W'(leave);
      wq_dead_nxt[c] = wq_dead_r[c] - WQ_COUNT_W'(last_out && wq_dead_r[c] != '0);
      dq_dead_nxt[c] = dq_dead_r[c] - DESC_COUNT_W'(leave && dq_dead_r[c] != '0);
      if (i_flush[c]) begin
        wq_dead_nxt[c] = wq_lasts_nxt[c];
        dq_dead_nxt[c] = dq_entries_nxt[c];
      end
    end
    head_dead = head_dead || desc_head_kill;
  end

  always_ff @(posedge i_clk) begin
    if (!run) begin
      wq_words_r   <= '0;
      wq_lasts_r   <= '0;
      wq_dead_r    <= '0;
      dq_entries_r <= '0;
      dq_dead_r    <= '0;
    end else begin
      wq_words_r   <= wq_words_nxt;
      wq_lasts_r   <= wq_lasts_nxt;
      wq_dead_r    <= wq_dead_nxt;
      dq_entries_r <= dq_entries_nxt;
      dq_dead_r    <= dq_dead_nxt;
    end
  end

  // READ QUEUE
  logic rq_rst_n;
  logic rq_pop;
  logic [WORD_W-1:0] rq_word;
  logic rq_empty;
  logic rq_full;
  logic drop_active;  // the loaded packet has not started and its chain is flushed

  assign rq_rst_n = i_rst_n && !drop_active && !(clear && !keep);

  cup_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(RQ_DEPTH)
  ) u_read_queue (
      .i_clk  (i_clk),
      .i_rst_n(rq_rst_n),
      .i_push (inflight_r),
      .i_data (ram_rdata),
      .i_pop  (rq_pop),
      .o_data (rq_word),
      .o_empty(rq_empty),
      .o_full (rq_full),
      .o_count(rq_count)
  );

  // OUTPUT PACKET
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t active_desc_r;  // flags are kept in active_drop_r
  /* verilator lint_on UNUSEDSIGNAL */
  chain_mask_t active_drop_r;  // drop flags that the packet carries
  chain_mask_t carry_r;  // flags of skipped symbols, for the next packet
  chain_mask_t carry_nxt;
  logic [BEATS_W-1:0] beat_r;
  logic half_r;
  logic shown_r;
  logic [ADDR_W-1:0] end_ptr_r;
  logic [ADDR_W-1:0] end_ptr_sum;
  logic handshake;
  logic last_beat;

  assign o_tvalid = i_rst_n && active_r && !rq_empty;
  assign last_beat = (beat_r == active_desc_r.beats - 1'b1);
  assign handshake = o_tvalid && i_tready;
  assign rq_pop = handshake && (half_r || last_beat);
  assign desc_pop = run && !active_r && !desc_empty;
  assign load = desc_pop && !head_dead;
  assign skip = desc_pop && head_dead;
  assign keep = active_r && (shown_r || o_tvalid);
  assign drop_active = active_r && !keep && chain_in(i_flush, active_desc_r.chain);

  // Packet end address, for the write pointer after a datapath reset
  assign end_ptr_sum = (32'(rd_ptr_r) + 32'(symbol_words(
      desc_head.beats
  )) >= CAP_WORDS) ? ADDR_W'(32'(rd_ptr_r) + 32'(symbol_words(
      desc_head.beats
  )) - CAP_WORDS) : ADDR_W'(32'(rd_ptr_r) + 32'(symbol_words(
      desc_head.beats
  )));

  assign o_tdata = half_r ? rq_word[WORD_W-1:BEAT_W] : rq_word[BEAT_W-1:0];
  assign o_tlast = last_beat;

  always_comb begin
    o_tuser = '0;
    o_tuser[TUSER_SYMBOL_LSB+:SYMBOL_W] = active_desc_r.symbol;
    o_tuser[TUSER_FRAME_LSB+:FRAME_W] = active_desc_r.frame;
    o_tuser[TUSER_MOD_LSB+:2] = active_desc_r.modulation;
    o_tuser[TUSER_DROP_BIT] = active_drop_r != '0;
    o_tuser[TUSER_COUNT_LSB+:COUNT_W] = last_beat ? active_desc_r.last_count :
        COUNT_W'(LLRS_PER_BEAT - 1);
    o_tuser[TUSER_CHAIN_BIT] = active_desc_r.chain;
  end

  // A skipped or dropped symbol passes on the flags of other chains' drops;
  // those of its own chain were forgiven by the flush that killed it.
  always_comb begin
    carry_nxt = carry_r;
    if (skip) begin
      carry_nxt = carry_nxt | (desc_head.drop & ~chain_bit(desc_head.chain));
    end
    if (drop_active) begin
      carry_nxt = carry_nxt | (active_drop_r & ~chain_bit(active_desc_r.chain));
    end
    if (load) begin
      carry_nxt = '0;
    end
    carry_nxt = carry_nxt & ~chain_mask_t'(i_flush);
  end

  // OUTPUT STATE
  logic active_nxt;
  logic [BEATS_W-1:0] beat_nxt;
  logic half_nxt;
  logic shown_nxt;

  always_comb begin
    active_nxt    = active_r;
    beat_nxt      = beat_r;
    half_nxt      = half_r;
    shown_nxt     = shown_r || o_tvalid;
    read_left_nxt = read_left_r - WORDS_W'(ram_read);
    if (handshake) begin
      beat_nxt = beat_r + 1'b1;
      half_nxt = !half_r;
      if (last_beat) begin
        active_nxt = 1'b0;
        shown_nxt  = 1'b0;
      end
    end
    if (load) begin
      active_nxt    = 1'b1;
      beat_nxt      = '0;
      half_nxt      = 1'b0;
      shown_nxt     = 1'b0;
      read_left_nxt = symbol_words(desc_head.beats);
    end
    // a packet not yet shown is dropped by a flush of its chain
    if (drop_active) begin
      active_nxt = 1'b0;
    end
  end

  // POINTERS AND SPACE
  always_comb begin
    wr_ptr_nxt = ram_write ? next_addr(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = ram_read ? rd_ptr_inc : rd_ptr_r;
    commit_ptr_nxt = (ram_write && wq_last) ? next_addr(wr_ptr_r) : commit_ptr_r;
    reserved_nxt = reserved_r + (admit ? admit_words : '0) - WORDS_W'(ram_read) -
        (discard ? symbol_words(wq_desc.beats) : '0);
    if (discard) begin
      wr_ptr_nxt = commit_ptr_r;
    end
    if (skip) begin
      rd_ptr_nxt   = end_ptr_sum;
      reserved_nxt = reserved_nxt - symbol_words(desc_head.beats);
    end
    if (drop_active) begin
      rd_ptr_nxt   = end_ptr_r;
      reserved_nxt = reserved_nxt - read_left_nxt;
    end
    if (clear) begin
      if (keep) begin
        wr_ptr_nxt     = end_ptr_r;
        commit_ptr_nxt = end_ptr_r;
        reserved_nxt   = read_left_nxt;
      end else begin
        wr_ptr_nxt     = '0;
        commit_ptr_nxt = '0;
        rd_ptr_nxt     = '0;
        reserved_nxt   = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= 1'b0;
      wr_ptr_r      <= '0;
      commit_ptr_r  <= '0;
      rd_ptr_r      <= '0;
      reserved_r    <= '0;
      inflight_r    <= 1'b0;
      active_r      <= 1'b0;
      beat_r        <= '0;
      half_r        <= 1'b0;
      shown_r       <= 1'b0;
      read_left_r   <= '0;
      end_ptr_r     <= '0;
      active_desc_r <= '0;
      active_drop_r <= '0;
      carry_r       <= '0;
    end else begin
      phase_r      <= !phase_r;
      wr_ptr_r     <= wr_ptr_nxt;
      commit_ptr_r <= commit_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      reserved_r   <= reserved_nxt;
      inflight_r   <= ram_read && !drop_active && !(clear && !keep);
      active_r     <= active_nxt;
      beat_r       <= beat_nxt;
      half_r       <= half_nxt;
      shown_r      <= shown_nxt;
      read_left_r  <= read_left_nxt;
      carry_r      <= carry_nxt;
      if (load) begin
        end_ptr_r     <= end_ptr_sum;
        active_desc_r <= desc_head;
        active_drop_r <= desc_head.drop | carry_r;
      end
    end
  end

  // FULL CLEAR
  // Symbols that wait and carry flags of other chains owe them again after a
  // clear, so each chain's flagged symbols are counted from admission.
  logic [MAX_CHAINS-1:0][ITEM_COUNT_W-1:0] flagged_r;
  logic [MAX_CHAINS-1:0][ITEM_COUNT_W-1:0] flagged_nxt;

  // Only registers and the input bin decide, because the clear acts on the packer
  always_comb begin
    other_waits = 1'b0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (!i_flush[c]) begin
        other_waits = other_waits || (pack_active && 32'(pack_desc.chain) == c) ||
            (pack_flushing && 32'(pack_desc.chain) == c) || (wq_words_r[c] != '0) ||
            (dq_entries_r[c] != '0) || (active_r && !keep && 32'(active_desc_r.chain) == c) ||
            (i_llr.valid && 32'(i_llr.chain) == c);
      end
    end
    clear = i_rst_n && (i_flush != '0) && !other_waits;
    for (int c = 0; c < MAX_CHAINS; c++) begin
      clear_owed[c] = clear && (flagged_r[c] != '0);
      flagged_nxt[c] = flagged_r[c] + ITEM_COUNT_W'(admit && admit_drop[c]) -
          ITEM_COUNT_W'((abort || silent) && pack_desc.drop[c]) -
          ITEM_COUNT_W'(desc_pop && desc_head.drop[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!run) begin
      flagged_r <= '0;
    end else begin
      flagged_r <= flagged_nxt;
    end
  end

  // COUNTERS
  count_t [RX_CHAINS-1:0] drop_count_r;
  count_t [RX_CHAINS-1:0] symbol_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r   <= '0;
      symbol_count_r <= '0;
    end else begin
      for (int c = 0; c < RX_CHAINS; c++) begin
        logic refused_here;
        logic aborted_here;
        // A cycle can refuse one symbol and abort the one before it
        refused_here = drop && (32'(i_llr.chain) == c);
        aborted_here = abort && (32'(pack_desc.chain) == c);
        if (refused_here || aborted_here) begin
          drop_count_r[c] <= (drop_count_r[c] > count_t'('1) - count_t'(2)) ? '1 :
              drop_count_r[c] + count_t'(refused_here) + count_t'(aborted_here);
        end
        if (handshake && last_beat && (32'(active_desc_r.chain) == c) &&
            symbol_count_r[c] != '1) begin
          symbol_count_r[c] <= symbol_count_r[c] + 1'b1;
        end
      end
    end
  end

  assign o_drop_count = drop_count_r;

  // LAST DROPPED SYMBOL
  // A refused symbol is younger than the one its first bin aborts
  sym_tag_t drop_tag_r;
  chain_t   drop_chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_tag_r   <= '0;
      drop_chain_r <= '0;
    end else if (drop || abort) begin
      drop_tag_r   <= drop ? i_llr.tag : active_tag;
      drop_chain_r <= drop ? i_llr.chain : pack_desc.chain;
    end
  end

  assign o_drop_tag = drop_tag_r;
  assign o_drop_chain = drop_chain_r;
  assign o_symbol_count = symbol_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BEATS_W-1:0] beats_seen_r;
  logic packet_open_r;
  chain_t packet_chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_seen_r  <= '0;
      packet_open_r <= 1'b0;
    end else if (handshake) begin
      beats_seen_r   <= o_tlast ? '0 : beats_seen_r + 1'b1;
      packet_open_r  <= !o_tlast;
      packet_chain_r <= active_desc_r.chain;
    end
  end

  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tuser
  ) && $stable(
      o_tlast
  ))
  else $error("cup_llr_out: output changed while stalled");

  a_tlast_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handshake |-> o_tlast == (beats_seen_r + 1'b1 == symbol_beats(
      active_desc_r.modulation, active_desc_r.symbol
  )))
  else $error("cup_llr_out: TLAST not on the symbol's last beat");

  a_packet_one_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handshake && packet_open_r |-> o_tuser[TUSER_CHAIN_BIT] == packet_chain_r)
  else $error("cup_llr_out: a packet mixes chains");

  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reserved_r) <= CAP_WORDS)
  else $error("cup_llr_out: reservation beyond capacity");

  a_write_queue :
  assert property (@(posedge i_clk) disable iff (!run) pack_push |-> !wq_full)
  else $error("cup_llr_out: write queue overflow");

  a_read_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> !rq_full)
  else $error("cup_llr_out: read queue overflow");

  a_desc_queue :
  assert property (@(posedge i_clk) disable iff (!run) desc_push |-> !desc_full)
  else $error("cup_llr_out: descriptor queue overflow");

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid)
  else $error("cup_llr_out: TVALID during block reset");

  a_admit_in_run :
  assert property (@(posedge i_clk) admit |-> run && !chain_in(i_flush, i_llr.chain))
  else $error("cup_llr_out: admission during reset or a flush of the chain");

  a_desc_bound :
  assert property (@(posedge i_clk) disable iff (!run) 32'(desc_count) < DESC_DEPTH)
  else $error("cup_llr_out: more queued symbols than the capacity allows");

  a_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wq_count) <= WQ_DEPTH)
  else $error("cup_llr_out: write queue count out of range");

  a_skip_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |-> !active_r && read_left_r == '0)
  else $error("cup_llr_out: a symbol skipped while a packet is read");

`endif

endmodule
