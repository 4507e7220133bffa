// Symbol admission and packing of bin LLRs into two-beat RAM words.
module cup_llr_out_pack
  import cup_pkg::*;
  import cup_llr_out_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,        // block reset
    input  logic                        i_clear,        // forget the symbol in progress
    input  logic        [RX_CHAINS-1:0] i_flush,        // chains whose bins are ignored
    input  chain_mask_t                 i_owed,         // drop flags of discarded symbols
    input  llrbin_t                     i_llr,
    input  logic        [  WORDS_W-1:0] i_free_words,
    output logic                        o_admit,        // reserve o_admit_words
    output logic        [  WORDS_W-1:0] o_admit_words,
    output chain_mask_t                 o_admit_drop,   // drop flags the admitted symbol takes
    output logic                        o_drop,         // a symbol refused at its first bin
    output logic                        o_abort,        // an admitted symbol ended malformed
    output logic                        o_silent,       // a symbol cut or flushed, not counted
    output logic                        o_active,       // a symbol is in progress
    output logic                        o_flushing,     // the last word of a symbol is pushed
    output desc_t                       o_active_desc,
    output sym_tag_t                    o_active_tag,   // tag of the admitted symbol
    output logic                        o_push,
    output logic        [   WORD_W-1:0] o_word,
    output logic                        o_word_last,
    output logic                        o_word_abort,   // marker without data: discard the symbol
    output desc_t                       o_word_desc     // descriptor, valid with last or abort
);

  localparam int unsigned SLOT_W = $clog2(WORD_LLRS);
  localparam int unsigned WIDE_LLRS = WORD_LLRS + LLRS_PER_BEAT;
  localparam int unsigned WIDE_W = WIDE_LLRS * LLR_W;
  localparam int unsigned TOTAL_W = SLOT_W + 1;
  localparam int unsigned LLR_COUNT_W = $clog2(LLRS_PER_BEAT + 1);

  // ADMISSION
  logic bin;
  logic first_bin;
  logic [BEATS_W-1:0] beats;
  logic [WORDS_W-1:0] words;
  logic fits;
  logic active_r;
  logic active_nxt;
  logic live;  // the symbol in progress survives a cut or flush of this cycle
  chain_mask_t owed_r;  // chains with a drop not yet flagged on an admitted symbol
  chain_mask_t owed_nxt;
  chain_mask_t owed_now;
  chain_mask_t flush_mask;
  desc_t desc_r;
  desc_t desc_nxt;
  sym_tag_t active_tag_r;
  logic [BEATS_W-1:0] bins_left_r;  // data bins still due from the active symbol
  logic [BEATS_W-1:0] bins_left_nxt;
  logic accept;
  logic final_bin;

  function automatic logic flushed(logic [RX_CHAINS-1:0] flush, chain_t chain);
    return (32'(chain) < RX_CHAINS) ? flush[32'(chain)] : 1'b0;
  endfunction

  assign flush_mask = chain_mask_t'(i_flush);
  assign bin = i_rst_n && !i_clear && i_llr.valid && !flushed(i_flush, i_llr.chain);
  assign first_bin = bin && i_llr.first;
  assign beats = symbol_beats(i_llr.modulation, i_llr.tag.symbol);
  assign words = symbol_words(beats);
  assign fits = i_free_words >= words;
  assign o_admit = first_bin && fits;
  assign o_admit_words = words;
  assign o_drop = first_bin && !fits;

  // A cut from the selector or a flush of its chain ends the symbol in
  // progress ahead of the bin of the same cycle, uncounted and unflagged.
  assign o_silent = i_rst_n && !i_clear && active_r && (i_llr.cut || flushed(
      i_flush, desc_r.chain
  ));
  assign live = active_r && !o_silent;

  // A symbol ends with its last due bin. A new first bin, a last flag before
  // that or a bin of another chain aborts it, and bins after it are ignored,
  // so a malformed stream never leaves a partial symbol in the FIFO.
  assign o_abort = bin && live &&
      (i_llr.first || (i_llr.last && bins_left_r != BEATS_W'(1)) || i_llr.chain != desc_r.chain);
  assign accept = bin && (first_bin ? fits : live && !o_abort);
  assign final_bin = accept && !first_bin && (bins_left_r == BEATS_W'(1));

  // DROP FLAGS
  // A flag owed for a chain is forgiven when that chain is flushed. The flags
  // of a discarded symbol are owed again, by the next admitted symbol.
  always_comb begin
    owed_now = owed_r | i_owed;
    if (o_silent) begin
      owed_now = owed_now | desc_r.drop;
    end
    if (o_abort) begin
      owed_now = owed_now | desc_r.drop | chain_bit(desc_r.chain);
    end
    owed_now = owed_now & ~flush_mask;
  end

  assign o_admit_drop = owed_now;

  always_comb begin
    active_nxt    = live;
    owed_nxt      = owed_now;
    desc_nxt      = desc_r;
    bins_left_nxt = bins_left_r - BEATS_W'(accept);
    if (first_bin) begin
      active_nxt = fits;
      if (fits) begin
        owed_nxt            = '0;
        desc_nxt.symbol     = i_llr.tag.symbol;
        desc_nxt.frame      = i_llr.tag.frame;
        desc_nxt.modulation = i_llr.modulation;
        desc_nxt.chain      = i_llr.chain;
        desc_nxt.drop       = owed_now;
        desc_nxt.beats      = beats;
        desc_nxt.last_count = COUNT_W'(symbol_llrs(i_llr.modulation, i_llr.tag.symbol) - 1);
        bins_left_nxt       = data_bins(i_llr.tag.symbol) - 1'b1;
      end else begin
        owed_nxt = owed_now | chain_bit(i_llr.chain);
      end
    end else if (o_abort || final_bin) begin
      active_nxt = 1'b0;
    end
  end

  assign o_active = active_r;
  assign o_active_desc = desc_r;

  // PACKING
  logic [SLOT_W-1:0] held_r;  // LLRs waiting for a full word
  logic [SLOT_W-1:0] held_nxt;
  logic [SLOT_W-1:0] start_slot;
  logic [WORD_W-1:0] acc_r;
  logic [WORD_W-1:0] acc_nxt;
  logic [BEAT_W-1:0] incoming;
  logic [WIDE_W-1:0] merged;
  logic [TOTAL_W-1:0] total;
  logic [LLR_COUNT_W-1:0] bits;
  logic flush_r;
  logic flush_nxt;
  logic [WORD_W-1:0] flush_word_r;
  logic [WORD_W-1:0] flush_word_nxt;

  assign bits = LLR_COUNT_W'(bits_per_bin(i_llr.modulation));

  always_comb begin
    for (int i = 0; i < LLRS_PER_BEAT; i++) begin
      incoming[i*LLR_W+:LLR_W] = (LLR_COUNT_W'(i) < bits) ? i_llr.llr[i] : '0;
    end
  end

  // A symbol starts on an empty accumulator, so its first bin never fills a word
  assign start_slot = first_bin ? '0 : held_r;
  assign merged = WIDE_W'(first_bin ? '0 : acc_r) | (WIDE_W'(incoming) << (LLR_W * start_slot));
  assign total = TOTAL_W'(start_slot) + TOTAL_W'(bits);

  always_comb begin
    held_nxt       = held_r;
    acc_nxt        = acc_r;
    flush_nxt      = 1'b0;
    flush_word_nxt = flush_word_r;
    o_push         = flush_r || o_abort || o_silent;
    o_word         = flush_word_r;
    o_word_last    = flush_r;
    o_word_abort   = o_abort || o_silent;
    if (accept) begin
      if (total >= TOTAL_W'(WORD_LLRS)) begin
        o_push      = 1'b1;
        o_word      = merged[WORD_W-1:0];
        o_word_last = final_bin && (total == TOTAL_W'(WORD_LLRS));
        acc_nxt     = WORD_W'(merged >> WORD_W);
        held_nxt    = SLOT_W'(total - TOTAL_W'(WORD_LLRS));
      end else begin
        acc_nxt  = merged[WORD_W-1:0];
        held_nxt = SLOT_W'(total);
      end
      if (final_bin) begin
        if (total < TOTAL_W'(WORD_LLRS)) begin
          o_push      = 1'b1;
          o_word      = merged[WORD_W-1:0];
          o_word_last = 1'b1;
        end else if (total > TOTAL_W'(WORD_LLRS)) begin
          flush_nxt      = 1'b1;
          flush_word_nxt = WORD_W'(merged >> WORD_W);
        end
        held_nxt = '0;
        acc_nxt  = '0;
      end
    end
  end

  // The flushed or aborted symbol's descriptor is still in desc_r
  assign o_word_desc = desc_r;
  assign o_flushing  = flush_r;

  // A clear keeps the owed flags, which the parent returns with i_owed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      owed_r   <= '0;
      held_r   <= '0;
      flush_r  <= 1'b0;
    end else if (i_clear) begin
      active_r <= 1'b0;
      owed_r   <= owed_now;
      held_r   <= '0;
      flush_r  <= 1'b0;
    end else begin
      active_r <= active_nxt;
      owed_r   <= owed_nxt;
      held_r   <= held_nxt;
      flush_r  <= flush_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    acc_r        <= acc_nxt;
    flush_word_r <= flush_word_nxt;
    desc_r       <= desc_nxt;
    bins_left_r  <= bins_left_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (o_admit) begin
      active_tag_r <= i_llr.tag;
    end
  end


  assign o_active_tag = active_tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WORDS_W-1:0] words_pushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      words_pushed_r <= '0;
    end else if (o_push) begin
      words_pushed_r <= (o_word_last || o_word_abort) ? '0 : words_pushed_r + 1'b1;
    end
  end

  a_word_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push && o_word_last |-> words_pushed_r + 1'b1 == symbol_words(
      o_word_desc.beats
  ))
  else $error("cup_llr_out_pack: symbol word count differs from its reservation");

  a_short_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push && o_word_abort |-> words_pushed_r < symbol_words(
      o_word_desc.beats
  ))
  else $error("cup_llr_out_pack: aborted symbol filled its reservation");

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flush_r || o_abort || o_silent) |-> !(accept && total >= TOTAL_W'(WORD_LLRS)))
  else $error("cup_llr_out_pack: flush or abort met a full word");

  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({flush_r, o_abort, o_silent}))
  else $error("cup_llr_out_pack: flush and abort together");

  a_one_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !first_bin |-> i_llr.chain == desc_r.chain)
  else $error("cup_llr_out_pack: a symbol takes bins of two chains");
`endif

endmodule
