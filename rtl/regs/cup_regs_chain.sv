// Acquisition, delay-profile and tracking-loop registers of one chain.
module cup_regs_chain
  import cup_pkg::*;
  import cup_reg_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    // register access
    input  logic                i_wr_en,
    input  reg_addr_t           i_wr_addr,
    input  reg_data_t           i_wr_data,
    input  reg_data_t           i_wr_mask,
    input  logic                i_rd_en,
    input  reg_addr_t           i_rd_addr,
    output reg_data_t           o_rd_data,
    // acquisition
    output acq_cfg_t            o_acq_cfg,
    input  acq_status_t         i_acq_status,
    // delay profile
    output logic         [15:0] o_prof_threshold,
    // tracking loops
    output loop_cfg_t           o_loop_cfg,
    input  loop_status_t        i_loop_status,
    // receiver mode
    output logic         [15:0] o_holdover_timeout
);

  localparam int unsigned WORDS = 24;
  localparam int unsigned TL_OFFSET_LSB = 24;  // Q24.40 to Q16.16

  typedef enum int unsigned {
    W_ACQ_WINDOW,
    W_ACQ_AC_THRESHOLD,
    W_ACQ_PEAK_THRESHOLD,
    W_ACQ_AGREE_TOL,
    W_LOOP_CTRL,
    W_FL_GEAR0,
    W_FL_GEAR1,
    W_FL_GEAR2,
    W_FL_GEAR3,
    W_TL_GEAR0,
    W_TL_GEAR1,
    W_TL_GEAR2,
    W_TL_GEAR3,
    W_GEAR_SCHED0,
    W_GEAR_SCHED1,
    W_LOCK_CFG,
    W_LOL_CFG,
    W_HOLDOVER_TIMEOUT,
    W_ACQ_FP_THRESHOLD,
    W_PROF_THRESHOLD,
    W_FL_LOCK_CFG,
    W_FL_LOL_CFG,
    W_TL_LOCK_CFG,
    W_TL_LOL_CFG
  } word_e;

  localparam reg_data_t FL_GEAR_FIELDS = field_mask(
      FL_GEAR_K1_LSB, FL_GEAR_K1_W
  ) | field_mask(
      FL_GEAR_K2_LSB, FL_GEAR_K2_W
  ) | field_mask(
      FL_GEAR_K3_LSB, FL_GEAR_K3_W
  );
  localparam reg_data_t TL_GEAR_FIELDS = field_mask(
      TL_GEAR_K1_LSB, TL_GEAR_K1_W
  ) | field_mask(
      TL_GEAR_K2_LSB, TL_GEAR_K2_W
  );
  localparam reg_data_t LOCK_FIELDS = field_mask(
      LOCK_CFG_THRESHOLD_LSB, LOCK_CFG_THRESHOLD_W
  ) | field_mask(
      LOCK_CFG_COUNT_LSB, LOCK_CFG_COUNT_W
  );

  localparam reg_addr_t [WORDS-1:0] WORD_ADDR = {
    ADDR_TL_LOL_CFG,
    ADDR_TL_LOCK_CFG,
    ADDR_FL_LOL_CFG,
    ADDR_FL_LOCK_CFG,
    ADDR_PROF_THRESHOLD,
    ADDR_ACQ_FP_THRESHOLD,
    ADDR_HOLDOVER_TIMEOUT,
    ADDR_LOL_CFG,
    ADDR_LOCK_CFG,
    ADDR_GEAR_SCHED1,
    ADDR_GEAR_SCHED0,
    ADDR_TL_GEAR3,
    ADDR_TL_GEAR2,
    ADDR_TL_GEAR1,
    ADDR_TL_GEAR0,
    ADDR_FL_GEAR3,
    ADDR_FL_GEAR2,
    ADDR_FL_GEAR1,
    ADDR_FL_GEAR0,
    ADDR_LOOP_CTRL,
    ADDR_ACQ_AGREE_TOL,
    ADDR_ACQ_PEAK_THRESHOLD,
    ADDR_ACQ_AC_THRESHOLD,
    ADDR_ACQ_WINDOW
  };

  localparam reg_data_t [WORDS-1:0] WORD_RESET = {
    RST_TL_LOL_CFG,
    RST_TL_LOCK_CFG,
    RST_FL_LOL_CFG,
    RST_FL_LOCK_CFG,
    RST_PROF_THRESHOLD,
    RST_ACQ_FP_THRESHOLD,
    RST_HOLDOVER_TIMEOUT,
    RST_LOL_CFG,
    RST_LOCK_CFG,
    RST_GEAR_SCHED1,
    RST_GEAR_SCHED0,
    RST_TL_GEAR3,
    RST_TL_GEAR2,
    RST_TL_GEAR1,
    RST_TL_GEAR0,
    RST_FL_GEAR3,
    RST_FL_GEAR2,
    RST_FL_GEAR1,
    RST_FL_GEAR0,
    32'd0,
    RST_ACQ_AGREE_TOL,
    RST_ACQ_PEAK_THRESHOLD,
    RST_ACQ_AC_THRESHOLD,
    RST_ACQ_WINDOW
  };

  localparam reg_data_t [WORDS-1:0] WORD_FIELDS = {
    LOCK_FIELDS,
    LOCK_FIELDS,
    LOCK_FIELDS,
    LOCK_FIELDS,
    field_mask(PROF_THRESHOLD_VALUE_LSB, PROF_THRESHOLD_VALUE_W),
    field_mask(ACQ_FP_THRESHOLD_VALUE_LSB, ACQ_FP_THRESHOLD_VALUE_W),
    field_mask(HOLDOVER_TIMEOUT_VALUE_LSB, HOLDOVER_TIMEOUT_VALUE_W),
    LOCK_FIELDS,
    LOCK_FIELDS,
    field_mask(GEAR_SCHED1_GEAR2_LSB, GEAR_SCHED1_GEAR2_W),
    32'hFFFF_FFFF,
    TL_GEAR_FIELDS,
    TL_GEAR_FIELDS,
    TL_GEAR_FIELDS,
    TL_GEAR_FIELDS,
    FL_GEAR_FIELDS,
    FL_GEAR_FIELDS,
    FL_GEAR_FIELDS,
    FL_GEAR_FIELDS,
    field_mask(LOOP_CTRL_FREQ_HOLD_LSB, 2),
    field_mask(ACQ_AGREE_TOL_VALUE_LSB, ACQ_AGREE_TOL_VALUE_W),
    field_mask(ACQ_PEAK_THRESHOLD_VALUE_LSB, ACQ_PEAK_THRESHOLD_VALUE_W),
    field_mask(ACQ_AC_THRESHOLD_VALUE_LSB, ACQ_AC_THRESHOLD_VALUE_W),
    field_mask(ACQ_WINDOW_VALUE_LSB, ACQ_WINDOW_VALUE_W)
  };

  // CONFIGURATION WORDS
  // Bits outside a word's fields keep their reset value and drop out in synthesis
  reg_data_t [WORDS-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= WORD_RESET;
    end else if (i_wr_en) begin
      for (int k = 0; k < WORDS; k++) begin
        if (i_wr_addr == WORD_ADDR[k]) begin
          word_r[k] <= (word_r[k] & ~(i_wr_mask & WORD_FIELDS[k]))
              | (i_wr_data & i_wr_mask & WORD_FIELDS[k]);
        end
      end
    end
  end

  // ACQUISITION CONFIGURATION
  assign o_acq_cfg.window = word_r[W_ACQ_WINDOW][ACQ_WINDOW_VALUE_LSB+:ACQ_WINDOW_VALUE_W];
  assign o_acq_cfg.ac_threshold =
      word_r[W_ACQ_AC_THRESHOLD][ACQ_AC_THRESHOLD_VALUE_LSB+:ACQ_AC_THRESHOLD_VALUE_W];
  assign o_acq_cfg.peak_threshold =
      word_r[W_ACQ_PEAK_THRESHOLD][ACQ_PEAK_THRESHOLD_VALUE_LSB+:ACQ_PEAK_THRESHOLD_VALUE_W];
  assign o_acq_cfg.agree_tol =
      word_r[W_ACQ_AGREE_TOL][ACQ_AGREE_TOL_VALUE_LSB+:ACQ_AGREE_TOL_VALUE_W];
  assign o_acq_cfg.fp_threshold =
      word_r[W_ACQ_FP_THRESHOLD][ACQ_FP_THRESHOLD_VALUE_LSB+:ACQ_FP_THRESHOLD_VALUE_W];

  // PROFILE CONFIGURATION
  assign o_prof_threshold =
      word_r[W_PROF_THRESHOLD][PROF_THRESHOLD_VALUE_LSB+:PROF_THRESHOLD_VALUE_W];

  // LOOP CONFIGURATION
  always_comb begin
    o_loop_cfg.freq_hold   = word_r[W_LOOP_CTRL][LOOP_CTRL_FREQ_HOLD_LSB];
    o_loop_cfg.timing_hold = word_r[W_LOOP_CTRL][LOOP_CTRL_TIMING_HOLD_LSB];
    for (int gear = 0; gear < 4; gear++) begin
      o_loop_cfg.fl_gear[gear].k1 = word_r[W_FL_GEAR0+gear][FL_GEAR_K1_LSB+:FL_GEAR_K1_W];
      o_loop_cfg.fl_gear[gear].k2 = word_r[W_FL_GEAR0+gear][FL_GEAR_K2_LSB+:FL_GEAR_K2_W];
      o_loop_cfg.fl_gear[gear].k3 = word_r[W_FL_GEAR0+gear][FL_GEAR_K3_LSB+:FL_GEAR_K3_W];
      o_loop_cfg.tl_gear[gear].k1 = word_r[W_TL_GEAR0+gear][TL_GEAR_K1_LSB+:TL_GEAR_K1_W];
      o_loop_cfg.tl_gear[gear].k2 = word_r[W_TL_GEAR0+gear][TL_GEAR_K2_LSB+:TL_GEAR_K2_W];
    end
    o_loop_cfg.gear_len[0] = word_r[W_GEAR_SCHED0][GEAR_SCHED0_GEAR0_LSB+:GEAR_SCHED0_GEAR0_W];
    o_loop_cfg.gear_len[1] = word_r[W_GEAR_SCHED0][GEAR_SCHED0_GEAR1_LSB+:GEAR_SCHED0_GEAR1_W];
    o_loop_cfg.gear_len[2] = word_r[W_GEAR_SCHED1][GEAR_SCHED1_GEAR2_LSB+:GEAR_SCHED1_GEAR2_W];
    o_loop_cfg.lock_threshold = word_r[W_LOCK_CFG][LOCK_CFG_THRESHOLD_LSB+:LOCK_CFG_THRESHOLD_W];
    o_loop_cfg.lock_count = word_r[W_LOCK_CFG][LOCK_CFG_COUNT_LSB+:LOCK_CFG_COUNT_W];
    o_loop_cfg.lol_threshold = word_r[W_LOL_CFG][LOL_CFG_THRESHOLD_LSB+:LOL_CFG_THRESHOLD_W];
    o_loop_cfg.lol_count = word_r[W_LOL_CFG][LOL_CFG_COUNT_LSB+:LOL_CFG_COUNT_W];
    o_loop_cfg.fl_lock_threshold =
        word_r[W_FL_LOCK_CFG][FL_LOCK_CFG_THRESHOLD_LSB+:FL_LOCK_CFG_THRESHOLD_W];
    o_loop_cfg.fl_lock_count = word_r[W_FL_LOCK_CFG][FL_LOCK_CFG_COUNT_LSB+:FL_LOCK_CFG_COUNT_W];
    o_loop_cfg.fl_lol_threshold =
        word_r[W_FL_LOL_CFG][FL_LOL_CFG_THRESHOLD_LSB+:FL_LOL_CFG_THRESHOLD_W];
    o_loop_cfg.fl_lol_count = word_r[W_FL_LOL_CFG][FL_LOL_CFG_COUNT_LSB+:FL_LOL_CFG_COUNT_W];
    o_loop_cfg.tl_lock_threshold =
        word_r[W_TL_LOCK_CFG][TL_LOCK_CFG_THRESHOLD_LSB+:TL_LOCK_CFG_THRESHOLD_W];
    o_loop_cfg.tl_lock_count = word_r[W_TL_LOCK_CFG][TL_LOCK_CFG_COUNT_LSB+:TL_LOCK_CFG_COUNT_W];
    o_loop_cfg.tl_lol_threshold =
        word_r[W_TL_LOL_CFG][TL_LOL_CFG_THRESHOLD_LSB+:TL_LOL_CFG_THRESHOLD_W];
    o_loop_cfg.tl_lol_count = word_r[W_TL_LOL_CFG][TL_LOL_CFG_COUNT_LSB+:TL_LOL_CFG_COUNT_W];
  end

  assign o_holdover_timeout =
      word_r[W_HOLDOVER_TIMEOUT][HOLDOVER_TIMEOUT_VALUE_LSB+:HOLDOVER_TIMEOUT_VALUE_W];

  // 64-BIT SNAPSHOTS
  logic [31:0] fl_corr_hi_snap_r;
  logic [31:0] tl_corr_hi_snap_r;
  logic [63:0] fl_corr_wide;

  assign fl_corr_wide = 64'(signed'(i_loop_status.freq_corr));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_corr_hi_snap_r <= '0;
      tl_corr_hi_snap_r <= '0;
    end else if (i_rd_en) begin
      if (i_rd_addr == ADDR_FL_CORR_LO) begin
        fl_corr_hi_snap_r <= fl_corr_wide[63:32];
      end
      if (i_rd_addr == ADDR_TL_CORR_LO) begin
        tl_corr_hi_snap_r <= i_loop_status.delay_corr[63:32];
      end
    end
  end

  // READ
  always_comb begin
    o_rd_data = '0;
    for (int k = 0; k < WORDS; k++) begin
      if (i_rd_addr == WORD_ADDR[k]) begin
        o_rd_data = word_r[k];
      end
    end
    case (i_rd_addr)
      ADDR_ACQ_STATUS: begin
        o_rd_data[ACQ_STATUS_BUSY_LSB]    = i_acq_status.busy;
        o_rd_data[ACQ_STATUS_LAST_OK_LSB] = i_acq_status.last_ok;
      end
      ADDR_ACQ_CFO: o_rd_data = i_acq_status.cfo;
      ADDR_ACQ_TIMING: o_rd_data = i_acq_status.timing;
      ADDR_ACQ_FAIL_COUNT: o_rd_data = i_acq_status.fail_count;
      ADDR_ACQ_SUCCESS_COUNT: o_rd_data = i_acq_status.success_count;
      ADDR_LOOP_STATUS: begin
        o_rd_data[LOOP_STATUS_FREQ_LOCKED_LSB] = i_loop_status.freq_locked;
        o_rd_data[LOOP_STATUS_TIMING_LOCKED_LSB] = i_loop_status.timing_locked;
        o_rd_data[LOOP_STATUS_FREQ_GEAR_LSB+:LOOP_STATUS_FREQ_GEAR_W] = i_loop_status.freq_gear;
        o_rd_data[LOOP_STATUS_TIMING_GEAR_LSB+:LOOP_STATUS_TIMING_GEAR_W] =
            i_loop_status.timing_gear;
      end
      ADDR_FL_CORR_LO: o_rd_data = fl_corr_wide[31:0];
      ADDR_FL_CORR_HI: o_rd_data = fl_corr_hi_snap_r;
      ADDR_TL_CORR_LO: o_rd_data = i_loop_status.delay_corr[31:0];
      ADDR_TL_CORR_HI: o_rd_data = tl_corr_hi_snap_r;
      ADDR_LOCK_LOST_COUNT: o_rd_data = i_loop_status.lock_lost_count;
      ADDR_TL_OFFSET: o_rd_data = i_loop_status.timing_offset[TL_OFFSET_LSB+:32];
      default: ;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_words_change_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_en |=> $stable(word_r))
  else $error("configuration word changed without a write");
`endif

endmodule
