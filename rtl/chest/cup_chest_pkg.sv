// Channel estimator constants, job descriptors and fixed-point helpers.
package cup_chest_pkg;

  import cup_pkg::*;

  // SIZES
  localparam int unsigned COMB_W = 11;  // comb entry index
  localparam int unsigned ACTIVE_W = 12;  // active index a
  localparam int unsigned ACC_W = 48;  // pilot sums
  localparam int unsigned WIDE_W = 56;  // noise numerator
  localparam int unsigned MAG_W = 34;  // correlation magnitude from the CORDIC
  localparam int unsigned TRIG_W = 16;  // cos and sin, Q2.14
  localparam int unsigned TRIG_FRAC = 14;
  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned CSHIFT_W = 19;  // comb entry scaled to the symbol, 18 bits used
  localparam int unsigned SR_DEPTH = 16;  // comb entries visible to the Wiener window
  localparam int unsigned ANCHOR_WAIT_W = 2;  // re-anchors whose first block is still in the FFT

  // A block is prompt when its first bin comes at most 1.5 symbol periods
  // after that of the block before it. The FFT releases a block when the next
  // window is complete, so a dropped window stretches that spacing from one
  // period to 8,704 cycles or more.
  localparam int unsigned PROMPT_GAP = SYM_LEN * 3 / 2;
  localparam int unsigned GAP_W = $clog2(PROMPT_GAP + 2);

  // Comb entries carry COMB_FRAC bits below the LSB of the last preamble
  localparam int unsigned COMB_FRAC = 3;

  // Exponent difference between a symbol and the comb is clamped to this range
  localparam int signed EXP_DIFF_MAX = 8;

  // Last comb entry below DC and first one above it
  localparam int unsigned COMB_NEG_LAST = 533;
  localparam int unsigned COMB_POS_FIRST = 534;

  // Symbol-buffer address of active index a
  function automatic logic [BIN_W-1:0] bin_of_active(logic [ACTIVE_W-1:0] a);
    if (a < ACTIVE_W'(ACTIVE_HALF)) begin
      return a + ACTIVE_W'(FFT_N - ACTIVE_HALF);
    end
    return a - ACTIVE_W'(ACTIVE_HALF - 1);
  endfunction

  // Round half up, shift right by amount and saturate to a 16-bit sample
  function automatic sample_t round_sat16(logic signed [47:0] value, logic [4:0] amount);
    logic signed [47:0] rounded;
    logic signed [47:0] shifted;
    if (amount == '0) begin
      rounded = value;
    end else begin
      rounded = value + (48'sd1 <<< (amount - 5'd1));
    end
    shifted = rounded >>> amount;
    if (shifted > 48'sd32767) begin
      return 16'sd32767;
    end else if (shifted < -48'sd32767) begin
      return -16'sd32767;
    end
    return sample_t'(shifted);
  endfunction

  // The same after the rounding half has been added
  function automatic sample_t shift_sat16(logic signed [47:0] rounded, logic [4:0] amount);
    logic signed [47:0] shifted;
    shifted = rounded >>> amount;
    if (shifted > 48'sd32767) begin
      return 16'sd32767;
    end else if (shifted < -48'sd32767) begin
      return -16'sd32767;
    end
    return sample_t'(shifted);
  endfunction

  // Clamped exponent difference, symbol minus comb
  function automatic logic signed [4:0] exp_diff(logic [FFT_EXP_W-1:0] symbol_exp,
                                                 logic [FFT_EXP_W-1:0] comb_exp);
    logic signed [5:0] diff;
    diff = $signed({2'b0, symbol_exp}) - $signed({2'b0, comb_exp});
    if (diff > 6'(EXP_DIFF_MAX)) begin
      return 5'(EXP_DIFF_MAX);
    end else if (diff < -6'(EXP_DIFF_MAX)) begin
      return -5'(EXP_DIFF_MAX);
    end
    return 5'(diff);
  endfunction

  // JOB DESCRIPTOR, one per symbol in the buffer
  typedef struct packed {
    logic                 preamble;
    logic                 disc;
    logic                 partial;   // window head before a re-anchor read as zeros
    logic                 prompt;    // left the FFT within PROMPT_GAP of the previous block
    logic [FFT_EXP_W-1:0] exponent;
    sym_tag_t             tag;
  } job_t;

  // PASS PARAMETERS from the pilot engine
  typedef struct packed {
    job_t                     job;
    logic [1:0]               phase;
    logic signed [TRIG_W-1:0] cos_phi;  // Q2.14
    logic signed [TRIG_W-1:0] sin_phi;
    logic [NVAR_W-1:0]        nvar;
  } pass_cfg_t;

endpackage
