// Per-frame metrics with a live set and a read bank.
module cup_regs_met
  import cup_pkg::*;
  import cup_reg_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    // register access
    input  logic           i_rd_en,
    input  reg_addr_t      i_rd_addr,
    output reg_data_t      o_rd_data,
    // chain
    input  logic           i_chain_off,
    input  logic           i_commit,
    input  logic           i_commit_gen,
    input  tstamp_t        i_commit_t,
    input  fcw_t           i_fcw_ephem,
    input  fcw_t           i_freq_corr,
    input  frame_cfg_tab_t i_frame_cfg,
    // The CPE and the traced bin number are not metrics
    /* verilator lint_off UNUSEDSIGNAL */
    input  disc_t          i_disc,
    input  obs_t           i_obs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  count_t         i_llr_drop_count,
    input  count_t         i_in_gap_count,
    // delay profile
    input  prof_result_t   i_prof,
    // a new live set
    output logic           o_ready
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned POWER_SUM_W = 40;
  localparam int unsigned EVM_SUM_W = 51;
  localparam int unsigned EVM_SHIFT = 12;
  localparam int unsigned TERM_W = 32;
  localparam int unsigned AXIS_W = 16;

  // VALUES AT THE COMMIT
  typedef struct packed {
    tstamp_t commit_t;
    fcw_t    fcw_ephem;
    fcw_t    freq_corr;
  } stash_t;

  stash_t [1:0] stash_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_r <= '0;
    end else if (i_commit) begin
      stash_r[i_commit_gen] <= '{
          commit_t: i_commit_t,
          fcw_ephem: i_fcw_ephem,
          freq_corr: i_freq_corr
      };
    end
  end

  // FRAME OPEN AND CLOSE
  // A discriminator set of another frame closes the open frame and opens its own
  logic               open_r;
  logic [FRAME_W-1:0] open_frame_r;
  logic               open_gen_r;
  logic               new_frame;
  logic               close;
  logic               data_disc;

  assign new_frame = i_disc.valid && !i_chain_off && (!open_r || (i_disc.tag.frame != open_frame_r));
  assign close = new_frame && open_r;
  assign data_disc = i_disc.valid && !i_disc.preamble && !i_chain_off && (new_frame || open_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      open_frame_r <= '0;
      open_gen_r   <= 1'b0;
    end else if (i_chain_off) begin
      open_r <= 1'b0;
    end else if (new_frame) begin
      open_r       <= 1'b1;
      open_frame_r <= i_disc.tag.frame;
      open_gen_r   <= i_disc.tag.frame_gen;
    end
  end

  // DISCRIMINATOR SUMS
  logic [    COUNT_W-1:0] disc_count_r;
  logic [POWER_SUM_W-1:0] nvar_sum;
  logic [POWER_SUM_W-1:0] ppow_sum;
  logic                   sums_clear;
  logic                   disc_clear_r;

  assign sums_clear = new_frame;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_count_r <= '0;
    end else begin
      if (sums_clear) begin
        disc_count_r <= '0;
      end
      if (data_disc) begin
        disc_count_r <= (sums_clear ? '0 : disc_count_r) + 1'b1;
      end
    end
  end

  // The terms are registered ahead of the adders, so that no input port
  // feeds an adder. Sets come a symbol apart, so only the late clear below
  // meets an add, the first of its frame.
  logic              disc_add_r;
  logic [NVAR_W-1:0] nvar_term_r;
  logic [NVAR_W-1:0] ppow_term_r;

  // The discriminator sums clear a cycle late, with the first term of the new
  // frame, to keep the frame compare off the adders. A close reads them before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_add_r   <= 1'b0;
      disc_clear_r <= 1'b0;
    end else begin
      disc_add_r   <= data_disc;
      disc_clear_r <= sums_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    nvar_term_r <= i_disc.nvar;
    ppow_term_r <= i_disc.pilot_power;
  end

  cup_regs_sum #(
      .TERM_W(NVAR_W),
      .SUM_W (POWER_SUM_W)
  ) u_nvar_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(disc_clear_r),
      .i_add  (disc_add_r),
      .i_term (nvar_term_r),
      .o_sum  (nvar_sum)
  );

  cup_regs_sum #(
      .TERM_W(NVAR_W),
      .SUM_W (POWER_SUM_W)
  ) u_ppow_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(disc_clear_r),
      .i_add  (disc_add_r),
      .i_term (ppow_term_r),
      .o_sum  (ppow_sum)
  );

  // EVM: DECISION
  // Levels round((2n+1) * 4096 / sqrt(N)) and thresholds round(2n * 4096 / sqrt(N))
  // of the unit-power constellations at the trace scale 1.0 = 4096
  localparam logic [3:0][7:0][AXIS_W-1:0] LEVEL = '{
      '{16'd4712, 16'd4084, 16'd3456, 16'd2827, 16'd2199, 16'd1571, 16'd942, 16'd314},
      '{16'd0, 16'd0, 16'd0, 16'd0, 16'd4424, 16'd3160, 16'd1896, 16'd632},
      '{16'd0, 16'd0, 16'd0, 16'd0, 16'd0, 16'd0, 16'd3886, 16'd1295},
      '{16'd0, 16'd0, 16'd0, 16'd0, 16'd0, 16'd0, 16'd0, 16'd2896}
  };
  localparam logic [3:0][7:1][AXIS_W-1:0] THRESHOLD = '{
      '{16'd4398, 16'd3770, 16'd3141, 16'd2513, 16'd1885, 16'd1257, 16'd628},
      '{16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'd3792, 16'd2528, 16'd1264},
      '{16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'd2591},
      '{16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF}
  };

  // Nearest level on one axis. A value on a threshold goes away from zero, zero goes positive.
  function automatic logic signed [AXIS_W-1:0] decide(logic signed [AXIS_W-1:0] x,
                                                      mod_e modulation);
    logic [AXIS_W-1:0] magnitude;
    logic [2:0] index;
    magnitude = x[AXIS_W-1] ? -x : x;
    index = '0;
    for (int n = 1; n < 8; n++) begin
      if (magnitude >= THRESHOLD[modulation][n]) begin
        index = 3'(n);
      end
    end
    return x[AXIS_W-1] ? -signed'(LEVEL[modulation][index]) : signed'(LEVEL[modulation][index]);
  endfunction

  function automatic logic signed [AXIS_W-1:0] saturate(logic signed [AXIS_W:0] value);
    if (value > (AXIS_W + 1)'(32767)) return AXIS_W'(32767);
    if (value < -(AXIS_W + 1)'(32767)) return -AXIS_W'(32767);
    return AXIS_W'(value);
  endfunction

  // EVM: PIPELINE
  logic                        obs_valid_r;
  cplx16_t                     obs_data_r;
  mod_e                        obs_modulation_i_r;
  mod_e                        obs_modulation_q_r;
  logic        [  FRAME_W-1:0] obs_frame_r;
  logic                        decide_valid_r;
  logic signed [   AXIS_W-1:0] error_i_r;
  logic signed [   AXIS_W-1:0] error_q_r;
  logic signed [   AXIS_W-1:0] ref_i_r;
  logic signed [   AXIS_W-1:0] ref_q_r;
  logic        [  FRAME_W-1:0] decide_frame_r;
  logic                        square_valid_r;
  logic        [ 2*AXIS_W-1:0] error_i2_r;
  logic        [ 2*AXIS_W-1:0] error_q2_r;
  logic        [ 2*AXIS_W-1:0] ref_i2_r;
  logic        [ 2*AXIS_W-1:0] ref_q2_r;
  logic        [  FRAME_W-1:0] square_frame_r;
  logic                        term_valid_r;
  logic        [   TERM_W-1:0] error_term_r;
  logic        [   TERM_W-1:0] ref_term_r;
  logic        [  FRAME_W-1:0] term_frame_r;
  logic signed [   AXIS_W-1:0] decided_i;
  logic signed [   AXIS_W-1:0] decided_q;
  logic                        evm_add;
  logic        [EVM_SUM_W-1:0] error_sum;
  logic        [EVM_SUM_W-1:0] ref_sum;

  assign decided_i = decide(obs_data_r.i, obs_modulation_i_r);
  assign decided_q = decide(obs_data_r.q, obs_modulation_q_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      obs_valid_r    <= 1'b0;
      decide_valid_r <= 1'b0;
      square_valid_r <= 1'b0;
      term_valid_r   <= 1'b0;
    end else begin
      obs_valid_r    <= i_obs.valid;
      decide_valid_r <= obs_valid_r;
      square_valid_r <= decide_valid_r;
      term_valid_r   <= square_valid_r;
    end
  end

  // Each axis decides with its own copy of the modulation, and the Q copy
  // is QPSK in idle cycles so that synthesis does not merge the two.
  always_ff @(posedge i_clk) begin
    obs_data_r         <= i_obs.data;
    obs_modulation_i_r <= i_frame_cfg[i_obs.tag.frame_gen].modulation;
    obs_modulation_q_r <= i_obs.valid ? i_frame_cfg[i_obs.tag.frame_gen].modulation : MOD_QPSK;
    obs_frame_r        <= i_obs.tag.frame;
    error_i_r          <= saturate((AXIS_W + 1)'(obs_data_r.i) - (AXIS_W + 1)'(decided_i));
    error_q_r          <= saturate((AXIS_W + 1)'(obs_data_r.q) - (AXIS_W + 1)'(decided_q));
    ref_i_r            <= decided_i;
    ref_q_r            <= decided_q;
    decide_frame_r     <= obs_frame_r;
    error_i2_r         <= error_i_r * error_i_r;
    error_q2_r         <= error_q_r * error_q_r;
    ref_i2_r           <= ref_i_r * ref_i_r;
    ref_q2_r           <= ref_q_r * ref_q_r;
    square_frame_r     <= decide_frame_r;
    error_term_r       <= error_i2_r + error_q2_r;
    ref_term_r         <= ref_i2_r + ref_q2_r;
    term_frame_r       <= square_frame_r;
  end

  assign evm_add = term_valid_r && open_r && !i_chain_off && (term_frame_r == open_frame_r);

  cup_regs_sum #(
      .TERM_W(TERM_W),
      .SUM_W (EVM_SUM_W)
  ) u_error_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(sums_clear),
      .i_add  (evm_add && !sums_clear),
      .i_term (error_term_r),
      .o_sum  (error_sum)
  );

  cup_regs_sum #(
      .TERM_W(TERM_W),
      .SUM_W (EVM_SUM_W)
  ) u_ref_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(sums_clear),
      .i_add  (evm_add && !sums_clear),
      .i_term (ref_term_r),
      .o_sum  (ref_sum)
  );

  // COUNTER BASES
  count_t drop_base_r;
  count_t gap_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_base_r <= '0;
      gap_base_r  <= '0;
    end else if (new_frame) begin
      drop_base_r <= i_llr_drop_count;
      gap_base_r  <= i_in_gap_count;
    end
  end

  // CLOSED FRAME
  typedef struct packed {
    logic [FRAME_W-1:0]   frame;
    stash_t               stash;
    logic [COUNT_W-1:0]   count;
    logic [EVM_SUM_W-1:0] error_sum;
    logic [EVM_SUM_W-1:0] ref_sum;
    count_t               drop_end;
    count_t               drop_base;
    count_t               gap_end;
    count_t               gap_base;
  } closed_t;

  closed_t closed_r;

  always_ff @(posedge i_clk) begin
    if (close) begin
      closed_r.frame     <= open_frame_r;
      closed_r.stash     <= stash_r[open_gen_r];
      closed_r.count     <= disc_count_r;
      closed_r.error_sum <= error_sum;
      closed_r.ref_sum   <= ref_sum;
      closed_r.drop_end  <= i_llr_drop_count;
      closed_r.drop_base <= drop_base_r;
      closed_r.gap_end   <= i_in_gap_count;
      closed_r.gap_base  <= gap_base_r;
    end
  end

  // MEANS
  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_START  = 3'd1,
    ST_DIVIDE = 3'd2,
    ST_LOW    = 3'd3,
    ST_HIGH   = 3'd4,
    ST_LATCH  = 3'd5
  } state_e;

  state_e                   state_r;
  state_e                   state_nxt;
  logic                     divide_start;
  logic                     divide_done;
  logic   [POWER_SUM_W-1:0] nvar_quotient;
  logic   [POWER_SUM_W-1:0] ppow_quotient;
  logic   [POWER_SUM_W-1:0] nvar_dividend_r;
  logic   [POWER_SUM_W-1:0] ppow_dividend_r;

  always_ff @(posedge i_clk) begin
    if (close) begin
      nvar_dividend_r <= nvar_sum;
      ppow_dividend_r <= ppow_sum;
    end
  end

  assign divide_start = (state_r == ST_START) && (closed_r.count != '0);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:   if (close) state_nxt = ST_START;
      ST_START:  state_nxt = (closed_r.count != '0) ? ST_DIVIDE : ST_LOW;
      ST_DIVIDE: if (divide_done) state_nxt = ST_LOW;
      ST_LOW:    state_nxt = ST_HIGH;
      ST_HIGH:   state_nxt = ST_LATCH;
      ST_LATCH:  state_nxt = ST_IDLE;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  cup_regs_div #(
      .LANES     (2),
      .DIVIDEND_W(POWER_SUM_W),
      .DIVISOR_W (COUNT_W)
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divide_start),
      .i_dividend({nvar_dividend_r, ppow_dividend_r}),
      .i_divisor (closed_r.count),
      .o_done    (divide_done),
      .o_quotient({nvar_quotient, ppow_quotient})
  );

  // CFO
  // The 48-bit sum takes a low step and a high step
  logic [32:0] cfo_low_r;
  logic [15:0] cfo_high_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [47:0] cfo_sum;  // low 8 bits are below the register's unit
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] cfo_value;
  logic        cfo_overflow;
  logic        mean_zero;

  assign mean_zero = (closed_r.count == '0);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LOW) begin
      cfo_low_r <= {1'b0, closed_r.stash.fcw_ephem[31:0]} + {1'b0, closed_r.stash.freq_corr[31:0]};
    end
    if (state_r == ST_HIGH) begin
      cfo_high_r <= closed_r.stash.fcw_ephem[47:32] + closed_r.stash.freq_corr[47:32]
          + 16'(cfo_low_r[32]);
    end
  end

  // 2^-48 to 2^-40 cycles per sample, saturated to 32 bits
  assign cfo_sum = {cfo_high_r, cfo_low_r[31:0]};
  assign cfo_overflow = (cfo_sum[47:39] != '0) && (cfo_sum[47:39] != '1);
  assign cfo_value = !cfo_overflow ? cfo_sum[39:8] : cfo_sum[47] ? 32'h8000_0000 : 32'h7FFF_FFFF;

  // HELD SET
  // A computed set waits here for its frame's profile result
  typedef struct packed {
    logic [63:0] arrival;
    logic [31:0] cfo;
    logic [31:0] ppow;
    logic [31:0] nvar;
    logic [31:0] evm_err;
    logic [31:0] evm_ref;
    count_t      drop;
    count_t      gap;
    logic [31:0] first_path;
    logic [31:0] last_tap;
    logic [31:0] kept_power;
    logic [31:0] profile;
  } metric_t;

  // The sums are shown in units of 2^12, their low bits dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] scale_sum(logic [EVM_SUM_W-1:0] sum);
    return (sum[EVM_SUM_W-1:EVM_SHIFT+32] != '0) ? '1 : sum[EVM_SHIFT+:32];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] mean_word(logic [POWER_SUM_W-1:0] quotient, logic zero);
    if (zero) return '0;
    return (quotient[POWER_SUM_W-1:32] != '0) ? '1 : quotient[31:0];
  endfunction

  metric_t               held_r;
  logic    [FRAME_W-1:0] held_frame_r;
  tstamp_t               held_commit_t_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LATCH) begin
      held_frame_r    <= closed_r.frame;
      held_commit_t_r <= closed_r.stash.commit_t;
      held_r          <= '0;
      held_r.cfo      <= cfo_value;
      held_r.ppow     <= mean_word(ppow_quotient, mean_zero);
      held_r.nvar     <= mean_word(nvar_quotient, mean_zero);
      held_r.evm_err  <= scale_sum(closed_r.error_sum);
      held_r.evm_ref  <= scale_sum(closed_r.ref_sum);
      held_r.drop     <= closed_r.drop_end - closed_r.drop_base;
      held_r.gap      <= closed_r.gap_end - closed_r.gap_base;
    end
  end

  // PROFILE RESULT
  // The last result not yet used. It may come before its frame's close.
  prof_result_t result_r;
  logic         result_match;
  logic         result_take;

  assign result_match = result_r.valid && (result_r.frame == held_frame_r);

  // ARRIVAL
  typedef enum logic [2:0] {
    AR_IDLE  = 3'd0,
    AR_WAIT  = 3'd1,
    AR_LOW   = 3'd2,
    AR_HIGH  = 3'd3,
    AR_LATCH = 3'd4
  } arrival_state_e;

  arrival_state_e arrival_state_r;
  arrival_state_e arrival_state_nxt;
  logic           expire;

  // A held set without its result by the next close or a chain stop goes out without it
  assign expire = (arrival_state_r == AR_WAIT) && !result_match && (close || i_chain_off);
  assign result_take = (arrival_state_r == AR_WAIT) && result_match;

  always_comb begin
    arrival_state_nxt = arrival_state_r;
    case (arrival_state_r)
      AR_IDLE:  if (state_r == ST_LATCH) arrival_state_nxt = AR_WAIT;
      AR_WAIT: begin
        if (result_match) begin
          arrival_state_nxt = AR_LOW;
        end else if (expire) begin
          arrival_state_nxt = AR_IDLE;
        end
      end
      AR_LOW:   arrival_state_nxt = AR_HIGH;
      AR_HIGH:  arrival_state_nxt = AR_LATCH;
      AR_LATCH: arrival_state_nxt = AR_IDLE;
      default:  arrival_state_nxt = AR_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrival_state_r <= AR_IDLE;
      result_r        <= '0;
    end else begin
      arrival_state_r <= arrival_state_nxt;
      if (i_prof.valid && !i_chain_off) begin
        result_r <= i_prof;
      end else if (result_take || i_chain_off) begin
        result_r.valid <= 1'b0;
      end
    end
  end

  // The backoff is already inside the offset
  /* verilator lint_off UNUSEDSIGNAL */
  prof_result_t used_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (result_take) begin
      used_r <= result_r;
    end
  end

  // Commit time plus the Q16.16 offset sign-extended to Q48.16, split in two steps
  logic [32:0] arrival_low_r;
  logic [31:0] arrival_high_r;
  logic [31:0] offset_high;

  assign offset_high = used_r.offset[31] ? '1 : '0;

  always_ff @(posedge i_clk) begin
    if (arrival_state_r == AR_LOW) begin
      arrival_low_r <= {1'b0, held_commit_t_r[31:0]} + {1'b0, used_r.offset};
    end
    if (arrival_state_r == AR_HIGH) begin
      arrival_high_r <= held_commit_t_r[63:32] + offset_high + 32'(arrival_low_r[32]);
    end
  end

  logic [31:0] profile_word;

  always_comb begin
    profile_word = '0;
    profile_word[MET_PROFILE_COUNT_LSB+:MET_PROFILE_COUNT_W] = used_r.count;
    profile_word[MET_PROFILE_ARRIVAL_VALID_LSB] = used_r.found;
    profile_word[MET_PROFILE_OUTSIDE_LSB] = used_r.outside;
  end

  // LIVE SET AND READ BANK
  logic                  live_valid_r;
  logic    [FRAME_W-1:0] live_frame_r;
  metric_t               live_r;
  metric_t               bank_r;
  logic                  ready_r;
  logic                  latch;

  assign latch = expire || (arrival_state_r == AR_LATCH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r <= 1'b0;
      live_frame_r <= '0;
      live_r       <= '0;
      bank_r       <= '0;
      ready_r      <= 1'b0;
    end else begin
      ready_r <= latch;
      if (latch) begin
        live_valid_r <= 1'b1;
        live_frame_r <= held_frame_r;
        live_r       <= held_r;
      end
      if ((arrival_state_r == AR_LATCH) && used_r.found) begin
        live_r.arrival    <= {arrival_high_r, arrival_low_r[31:0]};
        live_r.first_path <= used_r.first_path;
        live_r.last_tap   <= used_r.last_tap;
        live_r.kept_power <= used_r.kept_power;
      end
      if (arrival_state_r == AR_LATCH) begin
        live_r.profile <= profile_word;
      end
      if (i_rd_en && (i_rd_addr == ADDR_MET_FRAME)) begin
        bank_r <= live_r;
      end
    end
  end

  assign o_ready = ready_r;

  // READ
  always_comb begin
    o_rd_data = '0;
    case (i_rd_addr)
      ADDR_MET_FRAME: begin
        o_rd_data[MET_FRAME_FRAME_LSB+:MET_FRAME_FRAME_W] = live_frame_r;
        o_rd_data[MET_FRAME_VALID_LSB] = live_valid_r;
      end
      ADDR_MET_ARRIVAL_LO: o_rd_data = bank_r.arrival[31:0];
      ADDR_MET_ARRIVAL_HI: o_rd_data = bank_r.arrival[63:32];
      ADDR_MET_CFO: o_rd_data = bank_r.cfo;
      ADDR_MET_PPOW: o_rd_data = bank_r.ppow;
      ADDR_MET_NVAR: o_rd_data = bank_r.nvar;
      ADDR_MET_EVM_ERR: o_rd_data = bank_r.evm_err;
      ADDR_MET_EVM_REF: o_rd_data = bank_r.evm_ref;
      ADDR_MET_DROP_COUNT: o_rd_data = bank_r.drop;
      ADDR_MET_GAP_COUNT: o_rd_data = bank_r.gap;
      ADDR_MET_FIRST_PATH: o_rd_data = bank_r.first_path;
      ADDR_MET_LAST_TAP: o_rd_data = bank_r.last_tap;
      ADDR_MET_KEPT_POWER: o_rd_data = bank_r.kept_power;
      ADDR_MET_PROFILE: o_rd_data = bank_r.profile;
      default: ;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_add_not_on_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sums_clear && disc_add_r))
  else $error("discriminator sum added in the cycle of a clear");

  a_close_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close |-> (state_r == ST_IDLE))
  else $error("frame closed while the previous set is being computed");

  a_held_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_LATCH) |-> (arrival_state_r == AR_IDLE))
  else $error("computed set ready while the held set still waits");

  a_take_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (arrival_state_r == AR_LATCH) |-> (used_r.frame == held_frame_r))
  else $error("profile result latched with another frame's set");

  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_rd_en && (i_rd_addr == ADDR_MET_FRAME)) |=> $stable(
      bank_r
  ))
  else $error("metric read bank changed without a MET_FRAME read");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(disc_count_r) < SYMS_PER_FRAME)
  else $error("more data-symbol sets than a frame holds");

  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |=> !o_ready)
  else $error("METRICS_READY longer than one cycle");
`endif

endmodule
