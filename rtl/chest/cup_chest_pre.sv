// Preamble path: Zadoff-Chu derotation, even-bin estimate, comb initialization and CFO-free inverse stream.
module cup_chest_pre
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
  import cup_chest_shift_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic    [   ROOT_W-1:0] i_root,
    input  logic    [BACKOFF_W-1:0] i_backoff,
    input  logic                    i_load,        // root valid, one cycle before the first bin
    input  logic                    i_finv_on,
    input  logic                    i_whole,       // comb writes and estimate
    input  cplx16_t                 i_plateau_p,   // autocorrelation at the last plateau
    input  logic                    i_bin,         // bin n issued to the buffer this cycle
    input  logic    [    BIN_W-1:0] i_n,
    input  cplx16_t                 i_y,           // buffer data, two cycles after i_bin
    output logic                    o_comb_we,
    output logic    [   COMB_W-1:0] o_comb_addr,
    output logic    [         31:0] o_comb_wdata,
    output logic                    o_done,        // last comb write issued
    output finv_t                   o_finv,        // CFO shifted out, ACQUIRE and HOLDOVER
    output finv_t                   o_est          // whole preambles, CFO left in
);

  localparam logic [ROOT_W-1:0] ZC_MOD = ROOT_W'(ZC_LEN);
  localparam logic [13:0] ZC_TO_ANGLE = 14'd10479;  // 2^24 / 1601
  localparam logic signed [15:0] PRE_SCALE = 16'sd28140;  // 2^16 / (sqrt(2) * CORDIC gain)
  localparam int unsigned META_STAGES = 26;
  localparam int unsigned RAMP_STAGES = 3;  // odd-entry rotation after the registered estimate
  localparam int unsigned SHIFT_STAGES = 5;  // bin shift ahead of the inverse stream's rotation
  localparam int unsigned LIVE_STAGES = META_STAGES + SHIFT_STAGES;
  localparam int unsigned SHIFT_DROP = 8;  // product bits below three guard bits
  localparam int unsigned SHIFT_TAP_W = 2 * SAMPLE_W - SHIFT_DROP + 1;
  localparam int unsigned SHIFT_SUM_W = SHIFT_TAP_W + 2;
  // Half a turn and half a table step, so the entry is the rounded angle
  localparam logic signed [ANGLE_W:0] ENTRY_BIAS = (ANGLE_W + 1)'(
      (1 << (ANGLE_W - 1)) + (1 << (ANGLE_W - 8)));
  localparam int unsigned SHIFT_Y_W = SAMPLE_W + 4;

  // ZADOFF-CHU INDEX
  // Phase index q(m) = u*m*(m+1)/2 mod 1601 is stepped in natural bin order. Positive
  // bins start at m = 800 where q = -u/8 and the step u*801 = u/2, both mod 1601.
  function automatic logic [ROOT_W-1:0] mod_add(logic [ROOT_W-1:0] x, logic [ROOT_W-1:0] y);
    logic [ROOT_W:0] sum;
    sum = {1'b0, x} + {1'b0, y};
    return (sum >= {1'b0, ZC_MOD}) ? ROOT_W'(sum - {1'b0, ZC_MOD}) : ROOT_W'(sum);
  endfunction

  function automatic logic [ROOT_W-1:0] mod_half(logic [ROOT_W-1:0] x);
    logic [ROOT_W:0] sum;
    sum = x[0] ? {1'b0, x} + {1'b0, ZC_MOD} : {1'b0, x};
    return ROOT_W'(sum >> 1);
  endfunction

  logic [ROOT_W-1:0] eighth;
  logic [ROOT_W-1:0] zc_q_r;
  logic [ROOT_W-1:0] zc_step_r;
  logic [ROOT_W-1:0] use_q;
  logic [ROOT_W-1:0] use_step;
  logic even_active;
  logic neg_start;

  assign eighth = mod_half(mod_half(mod_half(i_root)));
  assign even_active = !i_n[0] && ((i_n >= BIN_W'(2) && i_n <= BIN_W'(ACTIVE_HALF))
      || i_n >= BIN_W'(FFT_N - ACTIVE_HALF));
  assign neg_start = i_n == BIN_W'(FFT_N - ACTIVE_HALF);
  assign use_q = neg_start ? '0 : zc_q_r;
  assign use_step = neg_start ? i_root : zc_step_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      zc_q_r <= (eighth == '0) ? '0 : ZC_MOD - eighth;
      zc_step_r <= mod_half(i_root);
    end else if (i_bin && even_active) begin
      zc_q_r <= mod_add(use_q, use_step);
      zc_step_r <= mod_add(use_step, i_root);
    end
  end

  // COMB INITIALIZATION INDEX
  // r3 and c track a = 3c + r3 of bin k; entry c of bin k-1 is written when r3 = 1.
  logic [1:0] r3_r;
  logic [COMB_W-1:0] c_r;
  logic signed [BIN_W:0] k;
  logic write_now;
  logic take_prev;
  logic dc_edge;

  assign k = (i_n < BIN_W'(FFT_N / 2)) ? $signed({1'b0, i_n}) : $signed({1'b0, i_n}) - 13'sd4096;

  always_ff @(posedge i_clk) begin
    if (i_bin) begin
      if (i_n == BIN_W'(0)) begin
        r3_r <= 2'd1;
        c_r  <= COMB_W'(COMB_NEG_LAST);
      end else if (i_n == BIN_W'(FFT_N - ACTIVE_HALF - 1)) begin
        r3_r <= 2'd0;
        c_r  <= '0;
      end else begin
        r3_r <= (r3_r == 2'd2) ? 2'd0 : r3_r + 2'd1;
        c_r  <= (r3_r == 2'd2) ? c_r + 1'b1 : c_r;
      end
    end
  end

  always_comb begin
    write_now = 1'b0;
    take_prev = 1'b0;
    dc_edge   = 1'b0;
    if ((k >= 13'sd2 && k <= 13'sd1600) || (k >= -13'sd1599 && k <= -13'sd1)) begin
      if (r3_r == 2'd1) begin
        write_now = 1'b1;
        take_prev = k[0];
      end
      if (k == -13'sd1) begin
        write_now = 1'b1;
        dc_edge   = 1'b1;
      end
    end
  end

  // META PIPE TO THE CORDIC OUTPUT
  typedef struct packed {
    logic              write;
    logic              take_prev;
    logic              dc_edge;
    logic [COMB_W-1:0] entry;
    logic              even_active;
    logic              first;
    logic              last;
  } meta_t;

  meta_t meta_r[META_STAGES];
  logic [LIVE_STAGES-1:0] live_r;

  always_ff @(posedge i_clk) begin
    meta_r[0].write <= write_now;
    meta_r[0].take_prev <= take_prev;
    meta_r[0].dc_edge <= dc_edge;
    meta_r[0].entry <= c_r;
    meta_r[0].even_active <= even_active;
    meta_r[0].first <= i_n == '0;
    meta_r[0].last <= i_n == BIN_W'(FFT_N - 1);
    for (int stage = 1; stage < META_STAGES; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[LIVE_STAGES-2:0], i_bin};
    end
  end

  // ANGLE AND PRESCALE
  logic signed [ANGLE_W-1:0] angle1_r;
  logic signed [ANGLE_W-1:0] angle2_r;
  logic signed [ANGLE_W-1:0] angle3_r;
  logic signed [31:0] scaled_re;
  logic signed [31:0] scaled_im;
  logic signed [SAMPLE_W+3:0] y3_re_r;  // four fraction bits
  logic signed [SAMPLE_W+3:0] y3_im_r;

  assign scaled_re = i_y.i * PRE_SCALE;
  assign scaled_im = i_y.q * PRE_SCALE;

  always_ff @(posedge i_clk) begin
    angle1_r <= ANGLE_W'(use_q * ZC_TO_ANGLE);
    angle2_r <= angle1_r;
    angle3_r <= angle2_r;
    y3_re_r  <= (SAMPLE_W + 4)'(scaled_re >>> 12);
    y3_im_r  <= (SAMPLE_W + 4)'(scaled_im >>> 12);
  end

  // ROTATION BY conj(z)
  logic rot_valid;
  logic signed [21:0] hp_re_wide;
  logic signed [21:0] hp_im_wide;
  logic signed [ANGLE_W-1:0] rot_z_unused;

  // Four guard bits below the sample LSB absorb the micro-rotation truncation
  cup_chest_cordic #(
      .DATA_W   (SAMPLE_W + 4),
      .VECTORING(1'b0)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(live_r[2]),
      .i_x    (y3_re_r),
      .i_y    (y3_im_r),
      .i_z    (angle3_r),
      .o_valid(rot_valid),
      .o_x    (hp_re_wide),
      .o_y    (hp_im_wide),
      .o_z    (rot_z_unused)
  );

  // EVEN-BIN ESTIMATE
  sample_t hp_re;
  sample_t hp_im;
  sample_t comb_re;
  sample_t comb_im;
  cplx16_t comb0_r;  // comb units, this bin and the previous ones
  cplx16_t comb1_r;
  cplx16_t comb2_r;
  logic    late_valid_r;
  logic    late_write_r;
  logic    late_take_prev_r;
  logic    late_dc_edge_r;
  logic    late_last_r;
  logic [COMB_W-1:0] late_entry_r;
  meta_t   meta;

  assign meta = meta_r[META_STAGES-1];
  assign hp_re = round_sat16(48'(hp_re_wide), 5'd4);
  assign hp_im = round_sat16(48'(hp_im_wide), 5'd4);
  assign comb_re = round_sat16(48'(hp_re_wide), 5'(4 - COMB_FRAC));
  assign comb_im = round_sat16(48'(hp_im_wide), 5'(4 - COMB_FRAC));

  always_ff @(posedge i_clk) begin
    if (rot_valid) begin
      comb0_r <= {comb_im, comb_re};
    end
    if (late_valid_r) begin
      comb1_r <= comb0_r;
      comb2_r <= comb1_r;
    end
    late_write_r <= meta.write;
    late_take_prev_r <= meta.take_prev;
    late_dc_edge_r <= meta.dc_edge;
    late_last_r <= meta.last;
    late_entry_r <= meta.entry;
  end

  // The odd entries start a cycle after the rounding of the even ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= 1'b0;
      o_est.valid  <= 1'b0;
    end else begin
      late_valid_r <= rot_valid;
      o_est.valid  <= rot_valid && i_whole;
    end
  end

  always_ff @(posedge i_clk) begin
    o_est.first <= meta.first;
    o_est.last  <= meta.last;
    o_est.data  <= meta.even_active ? {hp_im, hp_re} : '0;
  end

  // BIN-SHIFT TAPS
  // The plateau's angle is pi times the CFO in subcarriers, so the table
  // entry is the angle rounded to 1/128 turn. A zero vector has no angle
  // and takes the middle entry, which passes the bins unchanged. The taps
  // are taken at the first bin and hold for the pass.
  cplx16_t plateau_r;
  logic signed [ANGLE_W-1:0] plateau_angle;
  logic signed [SHIFT_Y_W+1:0] plateau_x_unused;
  logic signed [SHIFT_Y_W+1:0] plateau_y_unused;
  logic plateau_nonzero;
  logic plateau_angle_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ANGLE_W:0] angle_biased;  // bits below the table step are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  logic shift_last_r;  // the angle rounds up to the last entry
  logic [6:0] shift_entry_r;
  shift_taps_t entry_taps_r;
  shift_taps_t taps_r;

  cup_chest_cordic #(
      .DATA_W   (SHIFT_Y_W),
      .VECTORING(1'b1)
  ) u_plateau_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(plateau_nonzero),
      .i_x    ({plateau_r.i, 4'd0}),
      .i_y    ({plateau_r.q, 4'd0}),
      .i_z    ('0),
      .o_valid(plateau_angle_valid),
      .o_x    (plateau_x_unused),
      .o_y    (plateau_y_unused),
      .o_z    (plateau_angle)
  );

  assign plateau_nonzero = plateau_r != '0;
  assign angle_biased = ENTRY_BIAS + plateau_angle;

  always_ff @(posedge i_clk) begin
    plateau_r     <= i_plateau_p;
    shift_last_r  <= plateau_angle_valid && angle_biased[ANGLE_W];
    shift_entry_r <= plateau_angle_valid ? angle_biased[ANGLE_W-1:ANGLE_W-7] : 7'(SHIFT_STEPS);
    entry_taps_r  <= shift_last_r ? SHIFT_TAPS[SHIFT_ENTRIES-1] : SHIFT_TAPS[{1'b0, shift_entry_r}];
    if (i_bin && i_n == '0) begin
      taps_r <= i_finv_on ? entry_taps_r : SHIFT_TAPS[SHIFT_STEPS];
    end
  end

  // BIN SHIFT
  // Bin n leaves when bin n + 1 arrives, so each tap sees its own bin.
  cplx16_t y_mid_r;
  cplx16_t y_below_r;
  cplx16_t shift_in[3];
  cplx16_t shift_tap[3];
  logic signed [2*SAMPLE_W-1:0] prod_ii_r[3];
  logic signed [2*SAMPLE_W-1:0] prod_qq_r[3];
  logic signed [2*SAMPLE_W-1:0] prod_iq_r[3];
  logic signed [2*SAMPLE_W-1:0] prod_qi_r[3];
  logic signed [SHIFT_TAP_W-1:0] tap_re_r[3];
  logic signed [SHIFT_TAP_W-1:0] tap_im_r[3];
  logic signed [SHIFT_SUM_W-1:0] pair_re_r;
  logic signed [SHIFT_SUM_W-1:0] pair_im_r;
  logic signed [SHIFT_SUM_W-1:0] above_re_r;
  logic signed [SHIFT_SUM_W-1:0] above_im_r;
  logic signed [SHIFT_SUM_W-1:0] total_re_r;
  logic signed [SHIFT_SUM_W-1:0] total_im_r;
  logic signed [SHIFT_Y_W-1:0] shift_re_r;  // four fraction bits, as y3
  logic signed [SHIFT_Y_W-1:0] shift_im_r;

  assign shift_in[0]  = y_below_r;
  assign shift_in[1]  = y_mid_r;
  assign shift_in[2]  = i_y;
  assign shift_tap[0] = taps_r.below;
  assign shift_tap[1] = taps_r.mid;
  assign shift_tap[2] = taps_r.above;

  function automatic logic signed [SHIFT_Y_W-1:0] shift_out(logic signed [SHIFT_SUM_W-1:0] sum);
    logic signed [SHIFT_SUM_W-1:0] scaled;
    scaled = sum >>> (SHIFT_OUT_SHIFT - SHIFT_DROP);
    if (scaled > SHIFT_SUM_W'((1 << (SHIFT_Y_W - 1)) - 1)) begin
      return {1'b0, {(SHIFT_Y_W - 1) {1'b1}}};
    end else if (scaled < -SHIFT_SUM_W'(1 << (SHIFT_Y_W - 1))) begin
      return {1'b1, {(SHIFT_Y_W - 1) {1'b0}}};
    end
    return SHIFT_Y_W'(scaled);
  endfunction

  always_ff @(posedge i_clk) begin
    y_mid_r   <= i_y;
    y_below_r <= y_mid_r;
    for (int tap = 0; tap < 3; tap++) begin
      prod_ii_r[tap] <= shift_in[tap].i * shift_tap[tap].i;
      prod_qq_r[tap] <= shift_in[tap].q * shift_tap[tap].q;
      prod_iq_r[tap] <= shift_in[tap].i * shift_tap[tap].q;
      prod_qi_r[tap] <= shift_in[tap].q * shift_tap[tap].i;
      tap_re_r[tap]  <= SHIFT_TAP_W'(prod_ii_r[tap] >>> SHIFT_DROP) -
          SHIFT_TAP_W'(prod_qq_r[tap] >>> SHIFT_DROP);
      tap_im_r[tap]  <= SHIFT_TAP_W'(prod_iq_r[tap] >>> SHIFT_DROP) +
          SHIFT_TAP_W'(prod_qi_r[tap] >>> SHIFT_DROP);
    end
    pair_re_r  <= SHIFT_SUM_W'(tap_re_r[0]) + SHIFT_SUM_W'(tap_re_r[1]);
    pair_im_r  <= SHIFT_SUM_W'(tap_im_r[0]) + SHIFT_SUM_W'(tap_im_r[1]);
    above_re_r <= SHIFT_SUM_W'(tap_re_r[2]);
    above_im_r <= SHIFT_SUM_W'(tap_im_r[2]);
    total_re_r <= pair_re_r + above_re_r;
    total_im_r <= pair_im_r + above_im_r;
    shift_re_r <= shift_out(total_re_r);
    shift_im_r <= shift_out(total_im_r);
  end

  // INVERSE-STREAM ROTATION BY conj(z)
  logic signed [ANGLE_W-1:0] shift_angle_r[SHIFT_STAGES];
  typedef struct packed {
    logic even_active;
    logic first;
    logic last;
  } finv_meta_t;

  finv_meta_t shift_meta_r[SHIFT_STAGES];
  logic shift_valid;
  logic signed [21:0] shift_hp_re_wide;
  logic signed [21:0] shift_hp_im_wide;
  logic signed [ANGLE_W-1:0] shift_z_unused;
  finv_meta_t shift_meta;
  sample_t shift_hp_re;
  sample_t shift_hp_im;

  always_ff @(posedge i_clk) begin
    shift_angle_r[0] <= angle3_r;
    shift_meta_r[0]  <= '{even_active: meta.even_active, first: meta.first, last: meta.last};
    for (int stage = 1; stage < SHIFT_STAGES; stage++) begin
      shift_angle_r[stage] <= shift_angle_r[stage-1];
      shift_meta_r[stage]  <= shift_meta_r[stage-1];
    end
  end

  cup_chest_cordic #(
      .DATA_W   (SHIFT_Y_W),
      .VECTORING(1'b0)
  ) u_shift_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(live_r[2+SHIFT_STAGES]),
      .i_x    (shift_re_r),
      .i_y    (shift_im_r),
      .i_z    (shift_angle_r[SHIFT_STAGES-1]),
      .o_valid(shift_valid),
      .o_x    (shift_hp_re_wide),
      .o_y    (shift_hp_im_wide),
      .o_z    (shift_z_unused)
  );

  assign shift_meta  = shift_meta_r[SHIFT_STAGES-1];
  assign shift_hp_re = round_sat16(48'(shift_hp_re_wide), 5'd4);
  assign shift_hp_im = round_sat16(48'(shift_hp_im_wide), 5'd4);

  // INVERSE STREAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_finv.valid <= 1'b0;
    end else begin
      o_finv.valid <= shift_valid && i_finv_on;
    end
  end

  always_ff @(posedge i_clk) begin
    o_finv.first <= shift_meta.first;
    o_finv.last  <= shift_meta.last;
    o_finv.data  <= shift_meta.even_active ? {shift_hp_im, shift_hp_re} : '0;
  end

  // RAMP STEP OF THE FRAME
  logic signed [TRIG_W-1:0] ramp_cos_r;  // Q2.14
  logic signed [TRIG_W-1:0] ramp_sin_r;
  logic signed [TRIG_W-1:0] ramp_cos_copy_r;  // for the imaginary products
  logic signed [TRIG_W-1:0] ramp_sin_copy_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      ramp_cos_r <= BACKOFF_TRIG[i_backoff][TRIG_W-1:0];
      ramp_sin_r <= BACKOFF_TRIG[i_backoff][2*TRIG_W-1:TRIG_W];
    end
  end

  // The copies follow a cycle behind, which the load long ahead of the first
  // entry allows. They keep each register on one product, and synthesis does
  // not merge them because they differ in the cycle after a load.
  always_ff @(posedge i_clk) begin
    ramp_cos_copy_r <= ramp_cos_r;
    ramp_sin_copy_r <= ramp_sin_r;
  end

  // ODD-ENTRY OPERANDS
  // With A = Hp(k-1) and B = Hp(k+1), A exp(-j theta) + B exp(j theta) is
  // cos (A + B) + j sin (B - A). At k = -1, A = 2 Hp(-2) and B = 0 give the
  // single-sided value with the same final halving.
  localparam int unsigned PAIR_W = SAMPLE_W + 1;  // neighbours are saturated to +-32,767
  localparam int unsigned PROD_W = PAIR_W + TRIG_W;

  logic signed [PAIR_W-1:0] sum_re_r;
  logic signed [PAIR_W-1:0] sum_im_r;
  logic signed [PAIR_W-1:0] dif_re_r;
  logic signed [PAIR_W-1:0] dif_im_r;
  cplx16_t plain_r[1:RAMP_STAGES];
  logic [RAMP_STAGES:1] rotate_r;
  logic [COMB_W-1:0] entry_r[1:RAMP_STAGES];
  logic [RAMP_STAGES:1] write_r;
  logic [RAMP_STAGES:1] last_r;

  always_ff @(posedge i_clk) begin
    if (late_dc_edge_r) begin
      sum_re_r <= PAIR_W'(comb1_r.i) <<< 1;
      sum_im_r <= PAIR_W'(comb1_r.q) <<< 1;
      dif_re_r <= -(PAIR_W'(comb1_r.i) <<< 1);
      dif_im_r <= -(PAIR_W'(comb1_r.q) <<< 1);
    end else begin
      sum_re_r <= PAIR_W'(comb2_r.i) + PAIR_W'(comb0_r.i);
      sum_im_r <= PAIR_W'(comb2_r.q) + PAIR_W'(comb0_r.q);
      dif_re_r <= PAIR_W'(comb0_r.i) - PAIR_W'(comb2_r.i);
      dif_im_r <= PAIR_W'(comb0_r.q) - PAIR_W'(comb2_r.q);
    end
    plain_r[1]  <= comb1_r;
    rotate_r[1] <= !late_take_prev_r;
    entry_r[1]  <= late_entry_r;
    last_r[1]   <= late_last_r;
    for (int stage = 2; stage <= RAMP_STAGES; stage++) begin
      plain_r[stage]  <= plain_r[stage-1];
      rotate_r[stage] <= rotate_r[stage-1];
      entry_r[stage]  <= entry_r[stage-1];
      last_r[stage]   <= last_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
    end else begin
      write_r <= {write_r[RAMP_STAGES-1:1], late_valid_r && late_write_r && i_whole};
    end
  end

  // ODD-ENTRY ROTATION
  logic signed [PROD_W-1:0] cos_re_r;
  logic signed [PROD_W-1:0] cos_im_r;
  logic signed [PROD_W-1:0] sin_re_r;
  logic signed [PROD_W-1:0] sin_im_r;
  logic signed [  PROD_W:0] turn_re_r;  // Q.14, twice the entry
  logic signed [  PROD_W:0] turn_im_r;

  always_ff @(posedge i_clk) begin
    cos_re_r  <= sum_re_r * ramp_cos_r;
    cos_im_r  <= sum_im_r * ramp_cos_copy_r;
    sin_re_r  <= dif_re_r * ramp_sin_r;
    sin_im_r  <= dif_im_r * ramp_sin_copy_r;
    turn_re_r <= (PROD_W + 1)'(cos_re_r) - (PROD_W + 1)'(sin_im_r);
    turn_im_r <= (PROD_W + 1)'(cos_im_r) + (PROD_W + 1)'(sin_re_r);
  end

  // COMB WRITE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_comb_we <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_comb_we <= write_r[RAMP_STAGES];
      o_done <= write_r[RAMP_STAGES] && last_r[RAMP_STAGES];
    end
  end

  always_ff @(posedge i_clk) begin
    o_comb_addr <= entry_r[RAMP_STAGES];
    if (rotate_r[RAMP_STAGES]) begin
      o_comb_wdata <= {
        round_sat16(48'(turn_im_r), 5'(TRIG_FRAC + 1)),
        round_sat16(48'(turn_re_r), 5'(TRIG_FRAC + 1))
      };
    end else begin
      o_comb_wdata <= plain_r[RAMP_STAGES];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_meta_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rot_valid == live_r[META_STAGES-1]);
  a_shift_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_valid == live_r[META_STAGES-1+SHIFT_STAGES]);
  a_taps_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bin && i_n == '0 |=> !$isunknown(
      taps_r
  ));
  a_taps_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[3+:SHIFT_STAGES] != '0 |-> $stable(
      taps_r
  ));
  a_last_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rot_valid && meta.last |-> meta.write);
  a_ramp_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r[1] |->
      ramp_cos_copy_r == ramp_cos_r && ramp_sin_copy_r == ramp_sin_r);
`endif

endmodule
