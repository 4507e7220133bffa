// LLR packing, whole-symbol FIFO and AXI4-Stream output.
module cup_llr_out
  import cup_pkg::*;
  import cup_llr_out_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_dp_rst_n,
    input  llrbin_t         i_llr,
    output logic            o_tvalid,
    input  logic            i_tready,
    output logic     [47:0] o_tdata,
    output logic            o_tlast,
    output logic     [31:0] o_tuser,
    output count_t          o_drop_count,
    output sym_tag_t        o_drop_tag,
    output count_t          o_symbol_count
);

  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned RQ_DEPTH = 4;
  // Each queued symbol holds at least a QPSK symbol's words, which bounds the
  // descriptors, so admission needs no check of its own for them.
  localparam int unsigned MIN_SYM_WORDS = 32'(symbol_words(symbol_beats(MOD_QPSK, SYMBOL_W'(1))));
  localparam int unsigned DESC_DEPTH = CAP_WORDS / MIN_SYM_WORDS + 1;
  localparam int unsigned WQ_W = WORD_W + 2 + $bits(desc_t);
  localparam int unsigned RQ_COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  // RESETS
  // The input side and every symbol not yet shown at the port are cleared by
  // either reset. A packet already shown is kept through a datapath reset.
  logic run;
  logic keep;

  assign run = i_rst_n && i_dp_rst_n;

  // PACKER
  logic admit;
  logic [WORDS_W-1:0] admit_words;
  logic drop;
  logic abort;
  sym_tag_t active_tag;
  logic pack_push;
  logic [WORD_W-1:0] pack_word;
  logic pack_last;
  logic pack_abort;
  desc_t pack_desc;
  logic [WORDS_W-1:0] reserved_r;
  logic [WORDS_W-1:0] reserved_nxt;

  cup_llr_out_pack u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (run),
      .i_llr        (i_llr),
      .i_free_words (WORDS_W'(CAP_WORDS) - reserved_r),
      .o_admit      (admit),
      .o_admit_words(admit_words),
      .o_drop       (drop),
      .o_abort      (abort),
      .o_active_tag (active_tag),
      .o_push       (pack_push),
      .o_word       (pack_word),
      .o_word_last  (pack_last),
      .o_word_abort (pack_abort),
      .o_word_desc  (pack_desc)
  );

  // WRITE QUEUE
  logic wq_pop;
  logic [WQ_W-1:0] wq_data;
  logic wq_empty;
  logic wq_full;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;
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
      .i_data ({pack_word, pack_last, pack_abort, pack_desc}),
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
  // complete symbols are ever released to the port.
  logic desc_pop;
  desc_t desc_head;
  logic desc_empty;
  logic desc_full;
  logic [DESC_COUNT_W-1:0] desc_count;

  cup_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_queue (
      .i_clk  (i_clk),
      .i_rst_n(run),
      .i_push (ram_write && wq_last),
      .i_data (wq_desc),
      .i_pop  (desc_pop),
      .o_data (desc_head),
      .o_empty(desc_empty),
      .o_full (desc_full),
      .o_count(desc_count)
  );

  // READ QUEUE
  logic rq_rst_n;
  logic rq_pop;
  logic [WORD_W-1:0] rq_word;
  logic rq_empty;
  logic rq_full;

  assign rq_rst_n = i_rst_n && (i_dp_rst_n || keep);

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
  desc_t active_desc_r;
  logic [BEATS_W-1:0] beat_r;
  logic half_r;
  logic shown_r;
  logic [ADDR_W-1:0] end_ptr_r;
  logic [ADDR_W-1:0] end_ptr_sum;
  logic load;
  logic handshake;
  logic last_beat;

  assign o_tvalid = i_rst_n && active_r && !rq_empty;
  assign last_beat = (beat_r == active_desc_r.beats - 1'b1);
  assign handshake = o_tvalid && i_tready;
  assign rq_pop = handshake && (half_r || last_beat);
  assign load = !active_r && !desc_empty;
  assign desc_pop = load;
  assign keep = active_r && (shown_r || o_tvalid);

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
    o_tuser[TUSER_DROP_BIT] = active_desc_r.drop;
    o_tuser[TUSER_COUNT_LSB+:COUNT_W] = last_beat ? active_desc_r.last_count :
        COUNT_W'(LLRS_PER_BEAT - 1);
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
    // a packet not yet shown is dropped by the datapath reset
    if (!i_dp_rst_n && !keep) begin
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
    if (!i_dp_rst_n) begin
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
    end else begin
      phase_r      <= !phase_r;
      wr_ptr_r     <= wr_ptr_nxt;
      commit_ptr_r <= commit_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      reserved_r   <= reserved_nxt;
      inflight_r   <= ram_read && (i_dp_rst_n || keep);
      active_r     <= active_nxt;
      beat_r       <= beat_nxt;
      half_r       <= half_nxt;
      shown_r      <= shown_nxt;
      read_left_r  <= read_left_nxt;
      if (load) begin
        end_ptr_r     <= end_ptr_sum;
        active_desc_r <= desc_head;
      end
    end
  end

  // COUNTERS
  count_t drop_count_r;
  count_t symbol_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r   <= '0;
      symbol_count_r <= '0;
    end else begin
      // A cycle can refuse one symbol and abort the one before it
      if (run && (drop || abort)) begin
        drop_count_r <= (drop_count_r > count_t'('1) - count_t'(2)) ? '1 :
            drop_count_r + count_t'(drop) + count_t'(abort);
      end
      if (handshake && last_beat && symbol_count_r != '1) begin
        symbol_count_r <= symbol_count_r + 1'b1;
      end
    end
  end

  assign o_drop_count = drop_count_r;

  // LAST DROPPED SYMBOL
  // A refused symbol is younger than the one its first bin aborts
  sym_tag_t drop_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_tag_r <= '0;
    end else if (run && (drop || abort)) begin
      drop_tag_r <= drop ? i_llr.tag : active_tag;
    end
  end

  assign o_drop_tag = drop_tag_r;
  assign o_symbol_count = symbol_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BEATS_W-1:0] beats_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_seen_r <= '0;
    end else if (handshake) begin
      beats_seen_r <= o_tlast ? '0 : beats_seen_r + 1'b1;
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
  assert property (@(posedge i_clk) disable iff (!run) ram_write && wq_last |-> !desc_full)
  else $error("cup_llr_out: descriptor queue overflow");

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid)
  else $error("cup_llr_out: TVALID during block reset");

  a_admit_in_run :
  assert property (@(posedge i_clk) admit |-> run)
  else $error("cup_llr_out: admission during reset");

  a_desc_bound :
  assert property (@(posedge i_clk) disable iff (!run) 32'(desc_count) < DESC_DEPTH)
  else $error("cup_llr_out: more queued symbols than the capacity allows");

  a_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wq_count) <= WQ_DEPTH)
  else $error("cup_llr_out: write queue count out of range");

`endif

endmodule
