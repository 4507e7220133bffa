// Natural-order pass: comb update, Wiener output stream and preamble comb initialization.
module cup_chest_pass
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input pass_cfg_t i_cfg,
    input frame_cfg_tab_t i_frame_cfg,
    input mode_e i_mode,
    input logic i_drop,  // re-anchor: the comb is invalid and the pass in flight is stale
    input logic i_disc_clear,
    input cplx16_t i_plateau_p,
    output logic o_bank_rd,
    output logic [BIN_W-1:0] o_bank_addr,
    input cplx16_t i_bank_rdata,
    output logic o_comb_en,
    output logic o_comb_we,
    output logic [COMB_W-1:0] o_comb_addr,
    output logic [31:0] o_comb_wdata,
    input logic [31:0] i_comb_rdata,
    input logic i_coef_rst_n,
    input logic i_coef_we,
    input logic [9:0] i_coef_addr,
    input logic [15:0] i_coef_wdata,
    output eqin_t o_eq,
    output prof_in_t o_prof,
    output finv_t o_finv,
    output finv_t o_pre_est,  // preamble estimate of every pass, CFO left in
    output logic o_comb_init,
    output logic o_comb_valid,
    output logic o_comb_written,  // a preamble has filled the comb since reset
    output logic [FFT_EXP_W-1:0] o_comb_exp,
    output logic o_busy,
    output logic o_comb_busy,
    output logic o_bank_done
);

  localparam int unsigned PIPE = 43;  // read issue to FIR output
  localparam int unsigned LS_STAGE = 5;  // new comb value ready
  localparam int unsigned FIR_STAGE = 29;  // output front enters the FIR
  localparam int unsigned PRE_STAGE = 31;  // preamble comb write

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PREP,
    ST_RUN,
    ST_DRAIN
  } state_e;

  // JOB
  state_e state_r;
  pass_cfg_t cfg_r;
  logic preamble_r;
  logic partial_r;  // window head read as zeros: product only, comb untouched
  logic set_r;
  logic [ROOT_W-1:0] root_r;
  logic [BACKOFF_W-1:0] backoff_r;
  logic demap_r;
  logic refresh_r;
  logic finv_on_r;
  logic signed [4:0] diff_r;
  logic signed [TRIG_W-1:0] ls_cos_r;  // 3/4 cos, Q2.14
  logic signed [TRIG_W-1:0] ls_sin_r;
  logic comb_valid_r;
  logic comb_init_r;
  logic stale_r;  // the pass in flight is older than a re-anchor
  logic comb_written_r;
  logic [FFT_EXP_W-1:0] comb_exp_r;

  logic [BIN_W-1:0] t_r;
  logic [BIN_W-1:0] addr_r;
  logic [1:0] r3_r;
  logic [COMB_W-1:0] c_r;
  logic [PIPE:0] live_r;
  logic running;
  logic last_issue;
  logic pre_done;

  assign running = state_r == ST_RUN;
  assign last_issue = running && (t_r == (preamble_r ? BIN_W'(FFT_N - 1) : BIN_W'(ACTIVE_BINS - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:  if (i_start) state_r <= ST_PREP;
        ST_PREP:  state_r <= ST_RUN;
        ST_RUN:   if (last_issue) state_r <= ST_DRAIN;
        ST_DRAIN: if (live_r == '0) state_r <= ST_IDLE;
        default:  state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
      preamble_r <= 1'b0;
      partial_r <= 1'b0;
      set_r <= 1'b0;
      demap_r <= 1'b0;
      refresh_r <= 1'b0;
      finv_on_r <= 1'b0;
    end else if (state_r == ST_IDLE && i_start) begin
      cfg_r <= i_cfg;
      preamble_r <= i_cfg.job.preamble;
      partial_r <= i_cfg.job.partial;
      set_r <= i_frame_cfg[i_cfg.job.tag.frame_gen].wiener_set;
      demap_r <= comb_valid_r && !i_disc_clear && (i_mode == MODE_TRACK);
      refresh_r <= comb_valid_r && !i_disc_clear && (i_mode == MODE_TRACK) &&
          !i_cfg.job.preamble && (i_cfg.phase == 2'd3) && i_cfg.job.prompt;
      finv_on_r <= i_cfg.job.preamble && (i_mode == MODE_ACQUIRE || i_mode == MODE_HOLDOVER);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      root_r <= i_frame_cfg[i_cfg.job.tag.frame_gen].zc_root;
      backoff_r <= i_frame_cfg[i_cfg.job.tag.frame_gen].backoff;
      diff_r <= exp_diff(i_cfg.job.exponent, comb_exp_r);
      ls_cos_r <= TRIG_W'((18'(i_cfg.cos_phi) * 18'sd3 + 18'sd2) >>> 2);
      ls_sin_r <= TRIG_W'((18'(i_cfg.sin_phi) * 18'sd3 + 18'sd2) >>> 2);
    end
  end

  // COMB STATE
  // A preamble pass that was in flight at a re-anchor still writes every comb
  // entry, but the comb stays invalid. The comb initialization of the cycle
  // of a re-anchor request is held back too, because the mode machine enters
  // SYNC in that cycle. A partial preamble, whose window head before a
  // re-anchor reads as zeros, only feeds the inverse stream. It writes no comb
  // entry, keeps the comb's exponent and gives the slope no estimate.
  logic pre_live;

  assign pre_live = pre_done && !stale_r && !i_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_valid_r   <= 1'b0;
      comb_written_r <= 1'b0;
      comb_exp_r     <= '0;
      comb_init_r    <= 1'b0;
      stale_r        <= 1'b0;
    end else begin
      comb_init_r <= pre_live;
      if (pre_done) begin
        comb_written_r <= 1'b1;
      end
      if (i_disc_clear || i_drop) begin
        comb_valid_r <= 1'b0;
      end else if (pre_live) begin
        comb_valid_r <= 1'b1;
      end
      if (state_r == ST_IDLE && i_start) begin
        stale_r <= 1'b0;
      end else if (i_drop && state_r != ST_IDLE) begin
        stale_r <= 1'b1;
      end
      if (state_r == ST_IDLE && i_start && i_cfg.job.preamble && !i_cfg.job.partial) begin
        comb_exp_r <= i_cfg.job.exponent;
      end
    end
  end

  assign o_comb_init = comb_init_r && !i_drop;
  assign o_comb_valid = comb_valid_r;
  assign o_comb_written = comb_written_r;
  assign o_comb_exp = comb_exp_r;

  // READ FRONT
  logic [BIN_W-1:0] t_next;

  assign t_next = t_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ST_PREP) begin
      t_r <= '0;
      addr_r <= preamble_r ? '0 : bin_of_active('0);
      r3_r <= '0;
      c_r <= '0;
    end else if (running) begin
      t_r <= t_next;
      addr_r <= preamble_r ? t_next : bin_of_active(t_next);
      r3_r <= (r3_r == 2'd2) ? 2'd0 : r3_r + 2'd1;
      c_r <= (r3_r == 2'd2) ? c_r + 1'b1 : c_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[PIPE-1:0], running};
    end
  end

  assign o_bank_rd   = running;
  assign o_bank_addr = addr_r;
  assign o_bank_done = last_issue;

  // DATA STAGES 0 TO 5
  // Reads sit on stages with a = 0 mod 3 and writes five stages later, so the
  // one-port comb never sees both in one cycle.
  logic entry0;
  logic pilot0;
  logic [LS_STAGE:1] entry_r;
  logic [LS_STAGE:1] pilot_r;
  logic neg_r;  // pilot below DC, stage 1
  logic [COMB_W-1:0] entry_c_r[LS_STAGE+1];
  cplx16_t y2_r;
  logic [31:0] old_r[2:LS_STAGE];

  assign entry0 = !preamble_r && (r3_r == 2'd0);
  assign pilot0 = entry0 && (c_r[1:0] == cfg_r.phase);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
      pilot_r <= '0;
      neg_r   <= 1'b0;
    end else begin
      entry_r <= {entry_r[LS_STAGE-1:1], running && entry0};
      pilot_r <= {pilot_r[LS_STAGE-1:1], running && pilot0};
      neg_r   <= (c_r < COMB_W'(COMB_ENTRIES)) && PILOT_NEG[c_r];
    end
  end

  always_ff @(posedge i_clk) begin
    entry_c_r[1] <= c_r;
    for (int stage = 2; stage <= LS_STAGE; stage++) begin
      entry_c_r[stage] <= entry_c_r[stage-1];
    end
    y2_r <= i_bank_rdata;
    old_r[2] <= i_comb_rdata;
    for (int stage = 3; stage <= LS_STAGE; stage++) begin
      old_r[stage] <= old_r[stage-1];
    end
  end

  // LEAST SQUARES
  // L = Y / X * exp(-j phi) with 1 / X = +-3/4
  // The sign of a pilot below DC goes into the factors, so the products need no
  // negation after their sum. The factors stay within +-12,288. Each product is
  // taken as two halves of its factor, and the halves join in the sum.
  localparam int unsigned LS_LOW_W = TRIG_W / 2;

  typedef logic signed [SAMPLE_W+LS_LOW_W:0] ls_low_t;
  typedef logic signed [SAMPLE_W+TRIG_W-LS_LOW_W-1:0] ls_high_t;

  function automatic ls_low_t ls_low(sample_t y, logic [LS_LOW_W-1:0] factor);
    return ls_low_t'(y) * ls_low_t'($signed({1'b0, factor}));
  endfunction

  function automatic ls_high_t ls_high(sample_t y, logic signed [TRIG_W-LS_LOW_W-1:0] factor);
    return ls_high_t'(y) * ls_high_t'(factor);
  endfunction

  function automatic logic signed [47:0] ls_join(ls_high_t high, ls_low_t low);
    return (48'(high) <<< LS_LOW_W) + 48'(low);
  endfunction

  logic signed [TRIG_W-1:0] ls_cos;  // factors of the pilot at stage 2
  logic signed [TRIG_W-1:0] ls_sin;
  logic signed [TRIG_W-1:0] ls_cos_copy;
  logic signed [TRIG_W-1:0] ls_sin_copy;
  cplx16_t ls_y_copy;
  ls_low_t ls_rc_low_r;
  ls_low_t ls_is_low_r;
  ls_low_t ls_ic_low_r;
  ls_low_t ls_rs_low_r;
  ls_high_t ls_rc_high_r;
  ls_high_t ls_is_high_r;
  ls_high_t ls_ic_high_r;
  ls_high_t ls_rs_high_r;
  logic signed [47:0] ls_re_r;
  logic signed [47:0] ls_im_r;
  cplx16_t ls_r;
  logic [4:0] ls_shift;
  logic signed [47:0] ls_round_r;
  logic [4:0] ls_shift_r;  // rounding shift of the symbol, steady through a pass

  // The factors are chosen a stage ahead, so the products read registers.
  always_ff @(posedge i_clk) begin
    ls_cos <= neg_r ? -ls_cos_r : ls_cos_r;
    ls_sin <= neg_r ? -ls_sin_r : ls_sin_r;
  end

  // Every product reads its own operands, because a register that loads two
  // products is too slow before layout buffers it. The copies are zero away
  // from pilots, where no product is used, so that synthesis keeps them apart.
  always_ff @(posedge i_clk) begin
    ls_cos_copy <= pilot_r[1] ? (neg_r ? -ls_cos_r : ls_cos_r) : '0;
    ls_sin_copy <= pilot_r[1] ? (neg_r ? -ls_sin_r : ls_sin_r) : '0;
    ls_y_copy   <= pilot_r[1] ? i_bank_rdata : '0;
  end

  // The rounding half joins the sum of the products, so that the last stage
  // only shifts and saturates. It is registered from the shift, which is set
  // in the idle state, well before the first value of a pass gets here.
  assign ls_shift = 5'(6'sd14 - 6'(COMB_FRAC) - 6'(diff_r));

  always_ff @(posedge i_clk) begin
    ls_round_r <= (ls_shift == '0) ? '0 : 48'sd1 <<< (ls_shift - 5'd1);
  end

  always_ff @(posedge i_clk) begin
    ls_rc_low_r <= ls_low(y2_r.i, ls_cos[LS_LOW_W-1:0]);
    ls_rc_high_r <= ls_high(y2_r.i, ls_cos[TRIG_W-1:LS_LOW_W]);
    ls_is_low_r <= ls_low(y2_r.q, ls_sin[LS_LOW_W-1:0]);
    ls_is_high_r <= ls_high(y2_r.q, ls_sin[TRIG_W-1:LS_LOW_W]);
    ls_ic_low_r <= ls_low(ls_y_copy.q, ls_cos_copy[LS_LOW_W-1:0]);
    ls_ic_high_r <= ls_high(ls_y_copy.q, ls_cos_copy[TRIG_W-1:LS_LOW_W]);
    ls_rs_low_r <= ls_low(ls_y_copy.i, ls_sin_copy[LS_LOW_W-1:0]);
    ls_rs_high_r <= ls_high(ls_y_copy.i, ls_sin_copy[TRIG_W-1:LS_LOW_W]);
    ls_re_r <= ls_join(ls_rc_high_r, ls_rc_low_r) + ls_join(ls_is_high_r, ls_is_low_r) + ls_round_r;
    ls_im_r <= ls_join(ls_ic_high_r, ls_ic_low_r) - ls_join(ls_rs_high_r, ls_rs_low_r) + ls_round_r;
    ls_shift_r <= ls_shift;
    ls_r.i <= shift_sat16(ls_re_r, ls_shift_r);
    ls_r.q <= shift_sat16(ls_im_r, ls_shift_r);
  end

  // COMB UPDATE
  logic [31:0] new_value;
  logic data_shift;
  logic data_write;

  assign new_value  = pilot_r[LS_STAGE] ? ls_r : old_r[LS_STAGE];
  assign data_shift = entry_r[LS_STAGE];
  assign data_write = pilot_r[LS_STAGE];

  // PREAMBLE PATH
  logic pre_we;
  logic [COMB_W-1:0] pre_addr;
  logic [31:0] pre_wdata;
  finv_t pre_finv;

  cup_chest_pre u_pre (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_root      (root_r),
      .i_backoff   (backoff_r),
      .i_load      (state_r == ST_PREP),
      .i_finv_on   (finv_on_r),
      .i_whole     (!partial_r),
      .i_plateau_p (i_plateau_p),
      .i_bin       (running && preamble_r),
      .i_n         (addr_r),
      .i_y         (y2_r),
      .o_comb_we   (pre_we),
      .o_comb_addr (pre_addr),
      .o_comb_wdata(pre_wdata),
      .o_done      (pre_done),
      .o_finv      (pre_finv),
      .o_est       (o_pre_est)
  );

  assign o_finv = pre_finv;

  // COMB PORT
  assign o_comb_en = (running && entry0 && !pilot0) || data_write || pre_we;
  assign o_comb_we = data_write || pre_we;
  assign o_comb_addr = pre_we ? pre_addr : (data_write ? entry_c_r[LS_STAGE] : c_r);
  assign o_comb_wdata = pre_we ? pre_wdata : new_value;
  assign o_comb_busy = running || (preamble_r ? (live_r[PRE_STAGE:0] != '0) : (live_r[LS_STAGE:0] != '0));

  // WIENER INTERPOLATION
  logic fir_valid;
  cplx16_t fir_h;
  cplx16_t fir_h_comb;
  logic [ACTIVE_W-1:0] fir_a;

  cup_chest_fir u_fir (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (state_r == ST_PREP),
      .i_set        (set_r),
      .i_cos        (cfg_r.cos_phi),
      .i_sin        (cfg_r.sin_phi),
      .i_diff       (diff_r),
      .i_shift      (data_shift),
      .i_shift_value(new_value),
      .i_bin        (live_r[FIR_STAGE-1] && !preamble_r),
      .i_coef_rst_n (i_coef_rst_n),
      .i_coef_we    (i_coef_we),
      .i_coef_addr  (i_coef_addr),
      .i_coef_wdata (i_coef_wdata),
      .o_valid      (fir_valid),
      .o_h          (fir_h),
      .o_h_comb     (fir_h_comb),
      .o_a          (fir_a)
  );

  // Y AND PILOT FLAG TO THE OUTPUT
  localparam int unsigned Y_DELAY = PIPE - 2;
  cplx16_t y_pipe_r[Y_DELAY];
  logic [Y_DELAY-1:0] pilot_pipe_r;
  logic pilot2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot2_r <= 1'b0;
      pilot_pipe_r <= '0;
    end else begin
      pilot2_r <= pilot_r[1];
      pilot_pipe_r <= {pilot_pipe_r[Y_DELAY-2:0], pilot2_r};
    end
  end

  always_ff @(posedge i_clk) begin
    y_pipe_r[0] <= y2_r;
    for (int stage = 1; stage < Y_DELAY; stage++) begin
      y_pipe_r[stage] <= y_pipe_r[stage-1];
    end
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eq.valid <= 1'b0;
      o_eq.first <= 1'b0;
      o_eq.last  <= 1'b0;
      o_eq.pilot <= 1'b0;
      o_eq.demap <= 1'b0;
      o_eq.bin   <= '0;
      o_eq.tag   <= '0;
    end else begin
      o_eq.valid <= fir_valid;
      o_eq.first <= fir_a == '0;
      o_eq.last  <= fir_a == ACTIVE_W'(ACTIVE_BINS - 1);
      o_eq.pilot <= pilot_pipe_r[Y_DELAY-1];
      o_eq.demap <= demap_r;
      o_eq.bin   <= bin_of_active(fir_a);
      o_eq.tag   <= cfg_r.job.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    o_eq.y <= y_pipe_r[Y_DELAY-1];
    o_eq.h <= fir_h;
    o_eq.nvar <= cfg_r.nvar;
  end

  // PROFILE TAP
  // The comb-format estimate keeps one scale from one preamble to the next,
  // whatever the exponents of the symbols in between.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_prof.valid <= 1'b0;
      o_prof.first <= 1'b0;
      o_prof.last <= 1'b0;
      o_prof.refresh <= 1'b0;
      o_prof.bin <= '0;
      o_prof.tag <= '0;
    end else begin
      o_prof.valid <= fir_valid;
      o_prof.first <= fir_a == '0;
      o_prof.last <= fir_a == ACTIVE_W'(ACTIVE_BINS - 1);
      o_prof.refresh <= refresh_r;
      o_prof.bin <= bin_of_active(fir_a);
      o_prof.tag <= cfg_r.job.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    o_prof.h <= fir_h_comb;
  end

  assign o_busy = state_r != ST_IDLE;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_comb_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(data_write && running && entry0 && !pilot0));
  a_comb_no_mix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pre_we && data_write));
  a_prof_with_eq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prof.valid == o_eq.valid);
  a_refresh_demaps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prof.valid && o_prof.refresh |-> o_eq.demap);
  a_fir_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fir_valid == (live_r[PIPE-1] && !preamble_r));
  a_pre_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_done |-> state_r != ST_IDLE);
  a_start_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !i_drop);
  a_comb_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comb_valid_r |-> comb_written_r);
  a_partial_comb_untouched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) partial_r |->
      !o_comb_en && !pre_done && !o_pre_est.valid);
  a_partial_exp_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) partial_r && state_r != ST_IDLE |-> $stable(
      comb_exp_r
  ));
`endif

endmodule
