// LLR output descriptor type and symbol sizes.
package cup_llr_out_pkg;

  import cup_pkg::*;

  // WIDTHS
  localparam int unsigned BEAT_W = LLRS_PER_BEAT * LLR_W;
  localparam int unsigned WORD_BEATS = 2;  // two beats per RAM word
  localparam int unsigned WORD_W = WORD_BEATS * BEAT_W;
  localparam int unsigned WORD_LLRS = WORD_BEATS * LLRS_PER_BEAT;
  localparam int unsigned CAP_WORDS = MAX_SYM_BEATS;  // 2 x 2,934 beats
  localparam int unsigned ADDR_W = $clog2(CAP_WORDS);
  localparam int unsigned WORDS_W = $clog2(CAP_WORDS + 1);
  localparam int unsigned BEATS_W = $clog2(MAX_SYM_BEATS + 1);
  localparam int unsigned COUNT_W = $clog2(LLRS_PER_BEAT);
  localparam int unsigned DATA_BINS_SHORT = 2933;

  // TUSER FIELDS
  localparam int unsigned TUSER_SYMBOL_LSB = 0;
  localparam int unsigned TUSER_FRAME_LSB = 7;
  localparam int unsigned TUSER_MOD_LSB = 23;
  localparam int unsigned TUSER_DROP_BIT = 25;
  localparam int unsigned TUSER_COUNT_LSB = 26;
  localparam int unsigned TUSER_CHAIN_BIT = 29;

  typedef logic [MAX_CHAINS-1:0] chain_mask_t;

  typedef struct packed {
    logic [SYMBOL_W-1:0] symbol;
    logic [FRAME_W-1:0]  frame;
    mod_e                modulation;
    chain_t              chain;
    chain_mask_t         drop;        // chains whose dropped symbols the flag reports
    logic [BEATS_W-1:0]  beats;
    logic [COUNT_W-1:0]  last_count;  // valid LLRs in the last beat minus 1
  } desc_t;

  function automatic chain_mask_t chain_bit(chain_t chain);
    return chain_mask_t'(1) << chain;
  endfunction

  // Data bins of a symbol by pilot phase
  function automatic logic [BEATS_W-1:0] data_bins(logic [SYMBOL_W-1:0] symbol);
    return (pilot_phase(symbol) == 2'd3) ? BEATS_W'(MAX_DATA_BINS) : BEATS_W'(DATA_BINS_SHORT);
  endfunction

  // LLRs of a symbol, bins times bits per bin
  function automatic logic [BEATS_W+3:0] symbol_llrs(mod_e modulation, logic [SYMBOL_W-1:0] symbol);
    return (BEATS_W + 4)'(data_bins(symbol)) * (BEATS_W + 4)'(bits_per_bin(modulation));
  endfunction

  function automatic logic [BEATS_W-1:0] symbol_beats(mod_e modulation,
                                                      logic [SYMBOL_W-1:0] symbol);
    return BEATS_W'((symbol_llrs(modulation, symbol) + (BEATS_W + 4)'(LLRS_PER_BEAT - 1)) >>
                    $clog2(LLRS_PER_BEAT));
  endfunction

  function automatic logic [WORDS_W-1:0] symbol_words(logic [BEATS_W-1:0] beats);
    return (beats + BEATS_W'(1)) >> 1;
  endfunction

endpackage
