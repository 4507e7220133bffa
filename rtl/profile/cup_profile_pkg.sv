// Delay-profile constants, word formats and tap geometry.
package cup_profile_pkg;

  import cup_pkg::*;
  import cup_fft_twiddle_pkg::*;

  // TRANSFORM
  localparam int unsigned POINTS = 2048;
  localparam int unsigned LOG2 = 11;
  localparam int unsigned WORD_POINTS = 4;  // points per RAM word
  localparam int unsigned WORDS = POINTS / WORD_POINTS;
  localparam int unsigned WORD_W = 9;
  localparam int unsigned M_MAX = 533;
  localparam int unsigned ENTRY_W = 11;
  localparam int unsigned DC_ENTRY = M_MAX;
  localparam int unsigned NEG_BASE = POINTS - M_MAX;  // point of m = -533
  localparam int unsigned DATA_W = 20;
  localparam int unsigned TW_W = 16;  // Q1.14
  localparam int unsigned ANGLE_W = 12;  // 2*pi/4096 units

  // POWERS
  localparam int unsigned ACC_W = 40;
  localparam int unsigned LANE_W = 20;
  localparam int unsigned WEIGHT_W = 48;

  // TAP GEOMETRY, lambda = l or l - 2048, d = 2 lambda / 3
  localparam int unsigned TAP_W = 12;
  localparam int signed SPAN_FIRST = -12;
  localparam int signed SPAN_LAST = 780;
  localparam int signed WINDOW_LAST = 768;
  localparam int signed PATH_TAPS = 4;
  localparam int signed CENTROID_TAPS = 4;
  localparam int unsigned FLOOR_FIRST = 792;
  localparam int unsigned FLOOR_LAST = 2024;
  localparam int unsigned FLOOR_RECIP = 54427;  // 2^26 / 1233 taps
  localparam int unsigned FLOOR_SHIFT = 26;
  localparam int unsigned TWO_THIRDS = 2796203;  // 2/3 * 2^22
  localparam int unsigned CENTROID_W = 24;  // significant bits kept for the centroid
  localparam int unsigned CUT_SHIFT_W = 6;

  // PROFILE COUNT AND GROUPS
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned TABLE_DEPTH = 32;
  localparam int unsigned GROUPS = 2;  // early and late profiles of a frame
  localparam int unsigned LATE_SYMBOL = 68;  // first symbol of the late group
  localparam int unsigned LINE_UPDATES = 16;  // least m_late - m_early for the line
  localparam int unsigned UPDATE_W = 8;

  typedef logic signed [DATA_W-1:0] pdata_t;

  typedef struct packed {
    pdata_t im;
    pdata_t re;
  } pcplx_t;

  // Points 4j .. 4j + 3, the first in the lowest quarter
  typedef pcplx_t [WORD_POINTS-1:0] pword_t;

  typedef logic [ACC_W-1:0] acc_t;
  typedef logic signed [TAP_W-1:0] tap_t;


  // cos(2*pi*n/4096), Q1.14
  function automatic logic signed [TW_W-1:0] cos4096(logic [ANGLE_W-1:0] n);
    logic [9:0] r;
    r = n[9:0];
    case (n[11:10])
      2'd0: return QUARTER_COS[{1'b0, r}];
      2'd1: return -QUARTER_COS[11'd1024-{1'b0, r}];
      2'd2: return -QUARTER_COS[{1'b0, r}];
      default: return QUARTER_COS[11'd1024-{1'b0, r}];
    endcase
  endfunction

  function automatic logic signed [TW_W-1:0] sin4096(logic [ANGLE_W-1:0] n);
    return cos4096(n - ANGLE_W'(1024));
  endfunction

  // Quarter-table entry and sign of cos(2*pi*n/4096) and sin(2*pi*n/4096),
  // for lookups split over pipeline stages
  typedef struct packed {
    logic negative;
    logic [10:0] index;
  } table_ref_t;

  function automatic table_ref_t cos_ref(logic [ANGLE_W-1:0] n);
    logic [10:0] r;
    r = {1'b0, n[9:0]};
    case (n[11:10])
      2'd0: return '{negative: 1'b0, index: r};
      2'd1: return '{negative: 1'b1, index: 11'd1024 - r};
      2'd2: return '{negative: 1'b1, index: r};
      default: return '{negative: 1'b0, index: 11'd1024 - r};
    endcase
  endfunction

  function automatic table_ref_t sin_ref(logic [ANGLE_W-1:0] n);
    return cos_ref(n - ANGLE_W'(1024));
  endfunction

  function automatic logic signed [TW_W-1:0] quarter_cos(logic [10:0] index);
    // index 1,024 is the only one with bit 10 set
    return index[10] ? QUARTER_COS[1024] : QUARTER_COS[{1'b0, index[9:0]}];
  endfunction

  function automatic logic [WORD_W-1:0] bitrev9(logic [WORD_W-1:0] value);
    logic [WORD_W-1:0] reversed;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      reversed[bit_index] = value[WORD_W-1-bit_index];
    end
    return reversed;
  endfunction


  // Word and quarter of tap l: point 4j + q holds tap bitrev9(j) + 512 bitrev2(q)
  function automatic logic [WORD_W-1:0] tap_word(logic [WORD_W-1:0] tap_low);
    return bitrev9(tap_low);
  endfunction

  function automatic logic [1:0] tap_quarter(logic [LOG2-1:0] tap);
    return {tap[LOG2-2], tap[LOG2-1]};
  endfunction

endpackage
