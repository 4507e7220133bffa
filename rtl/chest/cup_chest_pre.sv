// Preamble path: Zadoff-Chu derotation, even-bin estimate, comb initialization and inverse stream.
module cup_chest_pre
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic    [   ROOT_W-1:0] i_root,
    input  logic    [BACKOFF_W-1:0] i_backoff,
    input  logic                    i_load,        // root valid, one cycle before the first bin
    input  logic                    i_finv_on,
    input  logic                    i_bin,         // bin n issued to the buffer this cycle
    input  logic    [    BIN_W-1:0] i_n,
    input  cplx16_t                 i_y,           // buffer data, two cycles after i_bin
    output logic                    o_comb_we,
    output logic    [   COMB_W-1:0] o_comb_addr,
    output logic    [         31:0] o_comb_wdata,
    output logic                    o_done,        // last comb write issued
    output finv_t                   o_finv,
    output logic                    o_est_valid    // o_finv data, first and last of every pass
);

  localparam logic [ROOT_W-1:0] ZC_MOD = ROOT_W'(ZC_LEN);
  localparam logic [13:0] ZC_TO_ANGLE = 14'd10479;  // 2^24 / 1601
  localparam logic signed [15:0] PRE_SCALE = 16'sd28140;  // 2^16 / (sqrt(2) * CORDIC gain)
  localparam int unsigned META_STAGES = 26;
  localparam int unsigned RAMP_STAGES = 3;  // odd-entry rotation after the registered estimate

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
  logic [META_STAGES-1:0] live_r;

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
      live_r <= {live_r[META_STAGES-2:0], i_bin};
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
    end else begin
      late_valid_r <= rot_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_finv.valid <= 1'b0;
      o_est_valid  <= 1'b0;
    end else begin
      o_finv.valid <= rot_valid && i_finv_on;
      o_est_valid  <= rot_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_finv.first <= meta.first;
    o_finv.last  <= meta.last;
    o_finv.data  <= meta.even_active ? {hp_im, hp_re} : '0;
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
      write_r <= {write_r[RAMP_STAGES-1:1], late_valid_r && late_write_r};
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
  a_last_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rot_valid && meta.last |-> meta.write);
  a_ramp_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r[1] |->
      ramp_cos_copy_r == ramp_cos_r && ramp_sin_copy_r == ramp_sin_r);
`endif

endmodule
