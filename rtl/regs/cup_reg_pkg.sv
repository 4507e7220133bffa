// Register offsets, field positions and reset values of the register map.
package cup_reg_pkg;

  // The map also serves software and the header check, so many entries have no user in the RTL
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned ADDR_W = 16;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = 4;

  typedef logic [ADDR_W-1:0] reg_addr_t;
  typedef logic [DATA_W-1:0] reg_data_t;

  typedef enum logic [2:0] {
    ACC_NONE = 3'd0,
    ACC_RW   = 3'd1,
    ACC_RO   = 3'd2,
    ACC_WO   = 3'd3,
    ACC_W1C  = 3'd4
  } access_e;

  // GLOBAL
  localparam reg_addr_t ADDR_ID = 16'h0000;
  localparam reg_addr_t ADDR_CTRL = 16'h0004;
  localparam reg_addr_t ADDR_STATUS = 16'h0008;
  localparam reg_addr_t ADDR_ERR_STATUS = 16'h000C;
  localparam reg_addr_t ADDR_ERR_ENABLE = 16'h0010;
  localparam reg_addr_t ADDR_EVT_STATUS = 16'h0014;
  localparam reg_addr_t ADDR_EVT_ENABLE = 16'h0018;

  localparam reg_data_t RST_ID = 32'h4355_0001;
  localparam reg_data_t RST_CTRL = 32'h0000_0000;
  // Chain 0 serves after the block reset, so its window's STATUS shows SERVING
  localparam reg_data_t RST_STATUS = 32'h0000_1000;

  localparam int unsigned CTRL_ENABLE_LSB = 0;
  localparam int unsigned CTRL_ENABLE_W = 1;
  localparam int unsigned CTRL_DP_RESET_LSB = 1;
  localparam int unsigned CTRL_DP_RESET_W = 1;
  localparam int unsigned CTRL_ACQ_BYPASS_LSB = 2;
  localparam int unsigned CTRL_ACQ_BYPASS_W = 1;

  localparam int unsigned STATUS_MODE_LSB = 0;
  localparam int unsigned STATUS_MODE_W = 3;
  localparam int unsigned STATUS_COMB_VALID_LSB = 3;
  localparam int unsigned STATUS_COMB_VALID_W = 1;
  localparam int unsigned STATUS_TB_LOCKED_LSB = 4;
  localparam int unsigned STATUS_TB_LOCKED_W = 1;
  localparam int unsigned STATUS_PPS_MISSING_LSB = 5;
  localparam int unsigned STATUS_PPS_MISSING_W = 1;
  localparam int unsigned STATUS_TB_HOLDOVER_LSB = 6;
  localparam int unsigned STATUS_TB_HOLDOVER_W = 1;
  localparam int unsigned STATUS_EPH_ACTIVE_LSB = 7;
  localparam int unsigned STATUS_EPH_ACTIVE_W = 1;
  localparam int unsigned STATUS_EPH_PENDING_LSB = 8;
  localparam int unsigned STATUS_EPH_PENDING_W = 1;
  localparam int unsigned STATUS_DP_RESET_ACTIVE_LSB = 9;
  localparam int unsigned STATUS_DP_RESET_ACTIVE_W = 1;
  // STATUS.MODE codes, equal to cup_pkg::mode_e
  localparam int unsigned MODECODE_DISABLED = 0;
  localparam int unsigned MODECODE_ACQUIRE = 1;
  localparam int unsigned MODECODE_SYNC = 2;
  localparam int unsigned MODECODE_TRACK = 3;
  localparam int unsigned MODECODE_HOLDOVER = 4;

  localparam int unsigned STATUS_FREQ_LOCKED_LSB = 10;
  localparam int unsigned STATUS_FREQ_LOCKED_W = 1;
  localparam int unsigned STATUS_TIMING_LOCKED_LSB = 11;
  localparam int unsigned STATUS_TIMING_LOCKED_W = 1;
  localparam int unsigned STATUS_SERVING_LSB = 12;
  localparam int unsigned STATUS_SERVING_W = 1;

  // ERR_STATUS and ERR_ENABLE bits
  localparam int unsigned ERR_W = 16;
  localparam int unsigned ERR_SEG_REJECTED_BIT = 0;
  localparam int unsigned ERR_PPS_MISSING_BIT = 1;
  localparam int unsigned ERR_PPS_OUTLIER_BIT = 2;
  localparam int unsigned ERR_GAP_BIT = 3;
  localparam int unsigned ERR_DROP_BIT = 4;
  localparam int unsigned ERR_DEROT_SAT_BIT = 5;
  localparam int unsigned ERR_FFT_SAT_BIT = 6;
  localparam int unsigned ERR_FFT_DISCARD_BIT = 7;
  localparam int unsigned ERR_RESAMP_WINDOW_BIT = 8;
  localparam int unsigned ERR_CHEST_OVERRUN_BIT = 9;
  localparam int unsigned ERR_LLR_DROP_BIT = 10;
  localparam int unsigned ERR_SW_REJECTED_BIT = 11;
  localparam int unsigned ERR_ACQ_FAIL_BIT = 12;
  localparam int unsigned ERR_LOCK_LOST_BIT = 13;
  localparam int unsigned ERR_HOLDOVER_TIMEOUT_BIT = 14;
  localparam int unsigned ERR_EVQ_OVERFLOW_BIT = 15;

  // EVT_STATUS and EVT_ENABLE bits
  localparam int unsigned EVT_W = 12;
  localparam int unsigned EVT_MODE_CHANGE_BIT = 0;
  localparam int unsigned EVT_EPOCH_LOADED_BIT = 1;
  localparam int unsigned EVT_SEG_ACTIVATED_BIT = 2;
  localparam int unsigned EVT_SEG_EXPIRED_BIT = 3;
  localparam int unsigned EVT_SW_APPLIED_BIT = 4;
  localparam int unsigned EVT_ACQ_DONE_BIT = 5;
  localparam int unsigned EVT_METRICS_READY_BIT = 6;
  localparam int unsigned EVT_EVQ_NOT_EMPTY_BIT = 7;
  localparam int unsigned EVT_EVQ_LEVEL_BIT = 8;
  localparam int unsigned EVT_FRAME_CUT_BIT = 9;
  localparam int unsigned EVT_FRAME_REFUSED_BIT = 10;
  localparam int unsigned EVT_HANDOVER_NOT_READY_BIT = 11;

  // TIME BASE
  localparam reg_addr_t ADDR_TB_EPOCH_LO = 16'h0100;
  localparam reg_addr_t ADDR_TB_EPOCH_HI = 16'h0104;
  localparam reg_addr_t ADDR_TB_CMD = 16'h0108;
  localparam reg_addr_t ADDR_TB_KP = 16'h010C;
  localparam reg_addr_t ADDR_TB_KI = 16'h0110;
  localparam reg_addr_t ADDR_TB_PPS_WINDOW = 16'h0114;
  localparam reg_addr_t ADDR_TB_GOOD_EDGES = 16'h0118;
  localparam reg_addr_t ADDR_TB_T_LO = 16'h0120;
  localparam reg_addr_t ADDR_TB_T_HI = 16'h0124;
  localparam reg_addr_t ADDR_TB_STATUS = 16'h0128;
  localparam reg_addr_t ADDR_TB_PPS_COUNT = 16'h012C;
  localparam reg_addr_t ADDR_TB_OUTLIER_COUNT = 16'h0130;
  localparam reg_addr_t ADDR_TB_MISSING_COUNT = 16'h0134;
  localparam reg_addr_t ADDR_TB_LAST_ERROR = 16'h0138;
  localparam reg_addr_t ADDR_TB_RATE_OFFSET = 16'h013C;

  localparam int unsigned TB_CMD_LOAD_EPOCH_LSB = 0;
  localparam int unsigned TB_CMD_LOAD_EPOCH_W = 1;
  localparam int unsigned TB_KP_VALUE_LSB = 0;
  localparam int unsigned TB_KP_VALUE_W = 16;
  localparam int unsigned TB_KI_VALUE_LSB = 0;
  localparam int unsigned TB_KI_VALUE_W = 16;
  localparam int unsigned TB_PPS_WINDOW_VALUE_LSB = 0;
  localparam int unsigned TB_PPS_WINDOW_VALUE_W = 16;
  localparam int unsigned TB_GOOD_EDGES_VALUE_LSB = 0;
  localparam int unsigned TB_GOOD_EDGES_VALUE_W = 4;
  localparam int unsigned TB_STATUS_LOCKED_LSB = 0;
  localparam int unsigned TB_STATUS_LOCKED_W = 1;
  localparam int unsigned TB_STATUS_PPS_MISSING_LSB = 1;
  localparam int unsigned TB_STATUS_PPS_MISSING_W = 1;
  localparam int unsigned TB_STATUS_HOLDOVER_LSB = 2;
  localparam int unsigned TB_STATUS_HOLDOVER_W = 1;

  localparam reg_data_t RST_TB_KP = 32'h0000_ABCC;
  localparam reg_data_t RST_TB_KI = 32'h0000_ABCC;
  localparam reg_data_t RST_TB_PPS_WINDOW = 32'h0000_0040;
  localparam reg_data_t RST_TB_GOOD_EDGES = 32'h0000_0003;

  // INGEST
  localparam reg_addr_t ADDR_IN_GAP_COUNT = 16'h0180;
  localparam reg_addr_t ADDR_IN_DROP_COUNT = 16'h0184;
  localparam reg_addr_t ADDR_IN_FULLSCALE_COUNT = 16'h0188;

  // EPHEMERIS
  localparam reg_addr_t ADDR_EPH_START_LO = 16'h0200;
  localparam reg_addr_t ADDR_EPH_START_HI = 16'h0204;
  localparam reg_addr_t ADDR_EPH_DOPPLER0_LO = 16'h0208;
  localparam reg_addr_t ADDR_EPH_DOPPLER0_HI = 16'h020C;
  localparam reg_addr_t ADDR_EPH_DOPPLER1_LO = 16'h0210;
  localparam reg_addr_t ADDR_EPH_DOPPLER1_HI = 16'h0214;
  localparam reg_addr_t ADDR_EPH_DOPPLER2_LO = 16'h0218;
  localparam reg_addr_t ADDR_EPH_DOPPLER2_HI = 16'h021C;
  localparam reg_addr_t ADDR_EPH_DOPPLER3_LO = 16'h0220;
  localparam reg_addr_t ADDR_EPH_DOPPLER3_HI = 16'h0224;
  localparam reg_addr_t ADDR_EPH_DELAY0_LO = 16'h0228;
  localparam reg_addr_t ADDR_EPH_DELAY0_HI = 16'h022C;
  localparam reg_addr_t ADDR_EPH_DELAY1_LO = 16'h0230;
  localparam reg_addr_t ADDR_EPH_DELAY1_HI = 16'h0234;
  localparam reg_addr_t ADDR_EPH_DELAY2_LO = 16'h0238;
  localparam reg_addr_t ADDR_EPH_DELAY2_HI = 16'h023C;
  localparam reg_addr_t ADDR_EPH_DELAY3_LO = 16'h0240;
  localparam reg_addr_t ADDR_EPH_DELAY3_HI = 16'h0244;
  localparam reg_addr_t ADDR_EPH_CMD = 16'h0248;
  localparam reg_addr_t ADDR_EPH_STATUS = 16'h024C;

  localparam int unsigned EPH_CMD_ARM_LSB = 0;
  localparam int unsigned EPH_CMD_ARM_W = 1;
  localparam int unsigned EPH_CMD_CANCEL_LSB = 1;
  localparam int unsigned EPH_CMD_CANCEL_W = 1;
  localparam int unsigned EPH_STATUS_ACTIVE_VALID_LSB = 0;
  localparam int unsigned EPH_STATUS_ACTIVE_VALID_W = 1;
  localparam int unsigned EPH_STATUS_PENDING_ARMED_LSB = 1;
  localparam int unsigned EPH_STATUS_PENDING_ARMED_W = 1;

  // DEROTATOR
  localparam reg_addr_t ADDR_DEROT_PHASE_LO = 16'h0280;
  localparam reg_addr_t ADDR_DEROT_PHASE_HI = 16'h0284;
  localparam reg_addr_t ADDR_DEROT_CMD = 16'h0288;
  localparam reg_addr_t ADDR_DEROT_SAT_COUNT = 16'h028C;

  localparam int unsigned DEROT_PHASE_HI_VALUE_LSB = 0;
  localparam int unsigned DEROT_PHASE_HI_VALUE_W = 16;
  localparam int unsigned DEROT_CMD_LOAD_PHASE_LSB = 0;
  localparam int unsigned DEROT_CMD_LOAD_PHASE_W = 1;

  // RESAMPLER
  localparam reg_addr_t ADDR_TX_EPOCH_LO = 16'h02C0;
  localparam reg_addr_t ADDR_TX_EPOCH_HI = 16'h02C4;
  localparam reg_addr_t ADDR_RS_SKIP_COUNT = 16'h02C8;
  localparam reg_addr_t ADDR_RS_OMIT_COUNT = 16'h02CC;
  localparam reg_addr_t ADDR_RS_ANCHOR_COUNT = 16'h02D0;
  localparam reg_addr_t ADDR_RS_WINDOW_ERROR_COUNT = 16'h02D4;
  localparam reg_addr_t ADDR_RS_PREAMBLE_T_LO = 16'h02D8;
  localparam reg_addr_t ADDR_RS_PREAMBLE_T_HI = 16'h02DC;

  // PER-FRAME CONFIGURATION
  localparam reg_addr_t ADDR_FRAME_CFG0 = 16'h0300;
  localparam reg_addr_t ADDR_FRAME_CFG1 = 16'h0304;
  localparam reg_addr_t ADDR_FRAME_TAB0_CFG0 = 16'h0308;
  localparam reg_addr_t ADDR_FRAME_TAB0_CFG1 = 16'h030C;
  localparam reg_addr_t ADDR_FRAME_TAB1_CFG0 = 16'h0310;
  localparam reg_addr_t ADDR_FRAME_TAB1_CFG1 = 16'h0314;

  localparam int unsigned FRAME_CFG0_MODULATION_LSB = 0;
  localparam int unsigned FRAME_CFG0_MODULATION_W = 2;
  localparam int unsigned FRAME_CFG0_WIENER_SET_LSB = 4;
  localparam int unsigned FRAME_CFG0_WIENER_SET_W = 1;
  localparam int unsigned FRAME_CFG0_ZC_ROOT_LSB = 16;
  localparam int unsigned FRAME_CFG0_ZC_ROOT_W = 11;
  localparam int unsigned FRAME_CFG1_LLR_SCALE_LSB = 0;
  localparam int unsigned FRAME_CFG1_LLR_SCALE_W = 12;
  localparam int unsigned FRAME_CFG1_BACKOFF_LSB = 16;
  localparam int unsigned FRAME_CFG1_BACKOFF_W = 9;

  localparam reg_data_t RST_FRAME_CFG0 = 32'h0001_0000;
  localparam reg_data_t RST_FRAME_CFG1 = 32'h0020_0040;
  // The table entries reset to the shadow's value
  localparam reg_data_t RST_FRAME_TAB0_CFG0 = 32'h0001_0000;
  localparam reg_data_t RST_FRAME_TAB0_CFG1 = 32'h0020_0040;
  localparam reg_data_t RST_FRAME_TAB1_CFG0 = 32'h0001_0000;
  localparam reg_data_t RST_FRAME_TAB1_CFG1 = 32'h0020_0040;

  // CHANNEL ESTIMATOR
  localparam reg_addr_t ADDR_WIENER_ADDR = 16'h0400;
  localparam reg_addr_t ADDR_WIENER_DATA = 16'h0404;
  localparam reg_addr_t ADDR_CH_DISC_TAG = 16'h0408;
  localparam reg_addr_t ADDR_CH_CPE = 16'h040C;
  localparam reg_addr_t ADDR_CH_TIMING = 16'h0410;
  localparam reg_addr_t ADDR_CH_NVAR = 16'h0414;
  localparam reg_addr_t ADDR_CH_PILOT_POWER = 16'h0418;
  localparam reg_addr_t ADDR_CH_OVERRUN_COUNT = 16'h041C;

  localparam int unsigned WIENER_ADDR_VALUE_LSB = 0;
  localparam int unsigned WIENER_ADDR_VALUE_W = 10;
  localparam int unsigned WIENER_DATA_VALUE_LSB = 0;
  localparam int unsigned WIENER_DATA_VALUE_W = 16;
  localparam int unsigned CH_DISC_TAG_SYMBOL_LSB = 0;
  localparam int unsigned CH_DISC_TAG_SYMBOL_W = 7;
  localparam int unsigned CH_DISC_TAG_FRAME_LSB = 7;
  localparam int unsigned CH_DISC_TAG_FRAME_W = 16;
  localparam int unsigned CH_DISC_TAG_FRAME_GEN_LSB = 23;
  localparam int unsigned CH_DISC_TAG_FRAME_GEN_W = 1;
  localparam int unsigned CH_DISC_TAG_PREAMBLE_LSB = 24;
  localparam int unsigned CH_DISC_TAG_PREAMBLE_W = 1;
  localparam int unsigned CH_DISC_TAG_VALID_LSB = 31;
  localparam int unsigned CH_DISC_TAG_VALID_W = 1;

  // FFT AND LLR OUTPUT
  localparam reg_addr_t ADDR_FFT_SAT_COUNT = 16'h0440;
  localparam reg_addr_t ADDR_FFT_DISCARD_COUNT = 16'h0444;
  localparam reg_addr_t ADDR_LLR_DROP_COUNT = 16'h0480;
  localparam reg_addr_t ADDR_LLR_SYMBOL_COUNT = 16'h0484;

  // OUTPUT SELECTION
  localparam reg_addr_t ADDR_SEL_CUT_COUNT = 16'h04C0;
  localparam reg_addr_t ADDR_SEL_REFUSED_COUNT = 16'h04C4;
  localparam reg_addr_t ADDR_SEL_PASSED_COUNT = 16'h04C8;
  localparam reg_addr_t ADDR_SEL_STATUS = 16'h07C0;
  localparam reg_addr_t ADDR_SEL_HANDOVER_T_LO = 16'h07C4;
  localparam reg_addr_t ADDR_SEL_HANDOVER_T_HI = 16'h07C8;
  localparam reg_addr_t ADDR_SEL_HANDOVER_COUNT = 16'h07CC;

  localparam int unsigned SEL_STATUS_SERVING_LSB = 0;
  localparam int unsigned SEL_STATUS_SERVING_W = 1;
  localparam int unsigned SEL_STATUS_PASSING_LSB = 8;
  localparam int unsigned SEL_STATUS_PASSING_W = 1;
  localparam int unsigned SEL_STATUS_PASSING_CHAIN_LSB = 9;
  localparam int unsigned SEL_STATUS_PASSING_CHAIN_W = 1;

  // ACQUISITION
  localparam reg_addr_t ADDR_ACQ_WINDOW = 16'h0500;
  localparam reg_addr_t ADDR_ACQ_AC_THRESHOLD = 16'h0504;
  localparam reg_addr_t ADDR_ACQ_PEAK_THRESHOLD = 16'h0508;
  localparam reg_addr_t ADDR_ACQ_AGREE_TOL = 16'h050C;
  localparam reg_addr_t ADDR_ACQ_STATUS = 16'h0510;
  localparam reg_addr_t ADDR_ACQ_CFO = 16'h0514;
  localparam reg_addr_t ADDR_ACQ_TIMING = 16'h0518;
  localparam reg_addr_t ADDR_ACQ_FAIL_COUNT = 16'h051C;
  localparam reg_addr_t ADDR_ACQ_SUCCESS_COUNT = 16'h0520;
  localparam reg_addr_t ADDR_ACQ_FP_THRESHOLD = 16'h0524;

  localparam int unsigned ACQ_WINDOW_VALUE_LSB = 0;
  localparam int unsigned ACQ_WINDOW_VALUE_W = 10;
  localparam int unsigned ACQ_AC_THRESHOLD_VALUE_LSB = 0;
  localparam int unsigned ACQ_AC_THRESHOLD_VALUE_W = 16;
  localparam int unsigned ACQ_PEAK_THRESHOLD_VALUE_LSB = 0;
  localparam int unsigned ACQ_PEAK_THRESHOLD_VALUE_W = 16;
  localparam int unsigned ACQ_AGREE_TOL_VALUE_LSB = 0;
  localparam int unsigned ACQ_AGREE_TOL_VALUE_W = 10;
  localparam int unsigned ACQ_STATUS_BUSY_LSB = 0;
  localparam int unsigned ACQ_STATUS_BUSY_W = 1;
  localparam int unsigned ACQ_STATUS_LAST_OK_LSB = 1;
  localparam int unsigned ACQ_STATUS_LAST_OK_W = 1;
  localparam int unsigned ACQ_FP_THRESHOLD_VALUE_LSB = 0;
  localparam int unsigned ACQ_FP_THRESHOLD_VALUE_W = 16;

  localparam reg_data_t RST_ACQ_WINDOW = 32'h0000_03E8;
  localparam reg_data_t RST_ACQ_AC_THRESHOLD = 32'h0000_4CCD;
  localparam reg_data_t RST_ACQ_PEAK_THRESHOLD = 32'h0000_4000;
  localparam reg_data_t RST_ACQ_AGREE_TOL = 32'h0000_0010;
  localparam reg_data_t RST_ACQ_FP_THRESHOLD = 32'h0000_1000;

  // DELAY PROFILE
  localparam reg_addr_t ADDR_PROF_THRESHOLD = 16'h0560;

  localparam int unsigned PROF_THRESHOLD_VALUE_LSB = 0;
  localparam int unsigned PROF_THRESHOLD_VALUE_W = 16;

  localparam reg_data_t RST_PROF_THRESHOLD = 32'h0000_1000;

  // TRACKING LOOPS
  localparam reg_addr_t ADDR_LOOP_CTRL = 16'h0600;
  localparam reg_addr_t ADDR_FL_GEAR0 = 16'h0604;
  localparam reg_addr_t ADDR_FL_GEAR1 = 16'h0608;
  localparam reg_addr_t ADDR_FL_GEAR2 = 16'h060C;
  localparam reg_addr_t ADDR_FL_GEAR3 = 16'h0610;
  localparam reg_addr_t ADDR_TL_GEAR0 = 16'h0614;
  localparam reg_addr_t ADDR_TL_GEAR1 = 16'h0618;
  localparam reg_addr_t ADDR_TL_GEAR2 = 16'h061C;
  localparam reg_addr_t ADDR_TL_GEAR3 = 16'h0620;
  localparam reg_addr_t ADDR_GEAR_SCHED0 = 16'h0624;
  localparam reg_addr_t ADDR_GEAR_SCHED1 = 16'h0628;
  localparam reg_addr_t ADDR_LOCK_CFG = 16'h062C;
  localparam reg_addr_t ADDR_LOL_CFG = 16'h0630;
  localparam reg_addr_t ADDR_HOLDOVER_TIMEOUT = 16'h0634;
  localparam reg_addr_t ADDR_LOOP_STATUS = 16'h0638;
  localparam reg_addr_t ADDR_FL_CORR_LO = 16'h063C;
  localparam reg_addr_t ADDR_FL_CORR_HI = 16'h0640;
  localparam reg_addr_t ADDR_TL_CORR_LO = 16'h0644;
  localparam reg_addr_t ADDR_TL_CORR_HI = 16'h0648;
  localparam reg_addr_t ADDR_LOCK_LOST_COUNT = 16'h064C;
  localparam reg_addr_t ADDR_FL_LOCK_CFG = 16'h0650;
  localparam reg_addr_t ADDR_FL_LOL_CFG = 16'h0654;
  localparam reg_addr_t ADDR_TL_LOCK_CFG = 16'h0658;
  localparam reg_addr_t ADDR_TL_LOL_CFG = 16'h065C;
  localparam reg_addr_t ADDR_TL_OFFSET = 16'h0660;

  localparam int unsigned LOOP_CTRL_FREQ_HOLD_LSB = 0;
  localparam int unsigned LOOP_CTRL_FREQ_HOLD_W = 1;
  localparam int unsigned LOOP_CTRL_TIMING_HOLD_LSB = 1;
  localparam int unsigned LOOP_CTRL_TIMING_HOLD_W = 1;
  localparam int unsigned FL_GEAR_K1_LSB = 0;
  localparam int unsigned FL_GEAR_K1_W = 5;
  localparam int unsigned FL_GEAR_K2_LSB = 8;
  localparam int unsigned FL_GEAR_K2_W = 5;
  localparam int unsigned FL_GEAR_K3_LSB = 16;
  localparam int unsigned FL_GEAR_K3_W = 5;
  localparam int unsigned TL_GEAR_K1_LSB = 0;
  localparam int unsigned TL_GEAR_K1_W = 5;
  localparam int unsigned TL_GEAR_K2_LSB = 8;
  localparam int unsigned TL_GEAR_K2_W = 5;
  localparam int unsigned GEAR_SCHED0_GEAR0_LSB = 0;
  localparam int unsigned GEAR_SCHED0_GEAR0_W = 16;
  localparam int unsigned GEAR_SCHED0_GEAR1_LSB = 16;
  localparam int unsigned GEAR_SCHED0_GEAR1_W = 16;
  localparam int unsigned GEAR_SCHED1_GEAR2_LSB = 0;
  localparam int unsigned GEAR_SCHED1_GEAR2_W = 16;
  localparam int unsigned LOCK_CFG_THRESHOLD_LSB = 0;
  localparam int unsigned LOCK_CFG_THRESHOLD_W = 16;
  localparam int unsigned LOCK_CFG_COUNT_LSB = 16;
  localparam int unsigned LOCK_CFG_COUNT_W = 8;
  localparam int unsigned LOL_CFG_THRESHOLD_LSB = 0;
  localparam int unsigned LOL_CFG_THRESHOLD_W = 16;
  localparam int unsigned LOL_CFG_COUNT_LSB = 16;
  localparam int unsigned LOL_CFG_COUNT_W = 8;
  localparam int unsigned HOLDOVER_TIMEOUT_VALUE_LSB = 0;
  localparam int unsigned HOLDOVER_TIMEOUT_VALUE_W = 16;
  localparam int unsigned LOOP_STATUS_FREQ_LOCKED_LSB = 0;
  localparam int unsigned LOOP_STATUS_FREQ_LOCKED_W = 1;
  localparam int unsigned LOOP_STATUS_TIMING_LOCKED_LSB = 1;
  localparam int unsigned LOOP_STATUS_TIMING_LOCKED_W = 1;
  localparam int unsigned LOOP_STATUS_FREQ_GEAR_LSB = 2;
  localparam int unsigned LOOP_STATUS_FREQ_GEAR_W = 2;
  localparam int unsigned LOOP_STATUS_TIMING_GEAR_LSB = 4;
  localparam int unsigned LOOP_STATUS_TIMING_GEAR_W = 2;
  localparam int unsigned FL_LOCK_CFG_THRESHOLD_LSB = 0;
  localparam int unsigned FL_LOCK_CFG_THRESHOLD_W = 16;
  localparam int unsigned FL_LOCK_CFG_COUNT_LSB = 16;
  localparam int unsigned FL_LOCK_CFG_COUNT_W = 8;
  localparam int unsigned FL_LOL_CFG_THRESHOLD_LSB = 0;
  localparam int unsigned FL_LOL_CFG_THRESHOLD_W = 16;
  localparam int unsigned FL_LOL_CFG_COUNT_LSB = 16;
  localparam int unsigned FL_LOL_CFG_COUNT_W = 8;
  localparam int unsigned TL_LOCK_CFG_THRESHOLD_LSB = 0;
  localparam int unsigned TL_LOCK_CFG_THRESHOLD_W = 16;
  localparam int unsigned TL_LOCK_CFG_COUNT_LSB = 16;
  localparam int unsigned TL_LOCK_CFG_COUNT_W = 8;
  localparam int unsigned TL_LOL_CFG_THRESHOLD_LSB = 0;
  localparam int unsigned TL_LOL_CFG_THRESHOLD_W = 16;
  localparam int unsigned TL_LOL_CFG_COUNT_LSB = 16;
  localparam int unsigned TL_LOL_CFG_COUNT_W = 8;

  localparam reg_data_t RST_FL_GEAR0 = 32'h000E_0804;
  localparam reg_data_t RST_FL_GEAR1 = 32'h0010_0A05;
  localparam reg_data_t RST_FL_GEAR2 = 32'h0012_0C06;
  localparam reg_data_t RST_FL_GEAR3 = 32'h0014_0E07;
  localparam reg_data_t RST_TL_GEAR0 = 32'h0000_0804;
  localparam reg_data_t RST_TL_GEAR1 = 32'h0000_0A05;
  localparam reg_data_t RST_TL_GEAR2 = 32'h0000_0C06;
  localparam reg_data_t RST_TL_GEAR3 = 32'h0000_1008;
  localparam reg_data_t RST_GEAR_SCHED0 = 32'h0040_0010;
  localparam reg_data_t RST_GEAR_SCHED1 = 32'h0000_0100;
  localparam reg_data_t RST_LOCK_CFG = 32'h0008_0400;
  localparam reg_data_t RST_LOL_CFG = 32'h0010_0100;
  localparam reg_data_t RST_HOLDOVER_TIMEOUT = 32'h0000_0044;
  localparam reg_data_t RST_FL_LOCK_CFG = 32'h0008_0100;
  localparam reg_data_t RST_FL_LOL_CFG = 32'h0008_2000;
  localparam reg_data_t RST_TL_LOCK_CFG = 32'h0008_0200;
  localparam reg_data_t RST_TL_LOL_CFG = 32'h0010_0800;

  // SWITCH TABLE
  localparam reg_addr_t ADDR_SW_TIME_LO = 16'h0700;
  localparam reg_addr_t ADDR_SW_TIME_HI = 16'h0704;
  localparam reg_addr_t ADDR_SW_TX_EPOCH_LO = 16'h0708;
  localparam reg_addr_t ADDR_SW_TX_EPOCH_HI = 16'h070C;
  localparam reg_addr_t ADDR_SW_CFG = 16'h0710;
  localparam reg_addr_t ADDR_SW_CMD = 16'h0714;
  localparam reg_addr_t ADDR_SW_STATUS = 16'h0718;
  localparam reg_addr_t ADDR_SW_APPLIED_COUNT = 16'h071C;
  localparam reg_addr_t ADDR_SW_REJECTED_COUNT = 16'h0720;

  localparam int unsigned SW_CFG_SATELLITE_LSB = 0;
  localparam int unsigned SW_CFG_SATELLITE_W = 1;
  localparam int unsigned SW_CFG_NEW_EPOCH_LSB = 1;
  localparam int unsigned SW_CFG_NEW_EPOCH_W = 1;
  localparam int unsigned SW_CFG_NEW_ROOT_LSB = 2;
  localparam int unsigned SW_CFG_NEW_ROOT_W = 1;
  localparam int unsigned SW_CFG_HANDOVER_LSB = 3;
  localparam int unsigned SW_CFG_HANDOVER_W = 1;
  localparam int unsigned SW_CFG_CHAIN_LSB = 12;
  localparam int unsigned SW_CFG_CHAIN_W = 1;
  localparam int unsigned SW_CFG_ZC_ROOT_LSB = 16;
  localparam int unsigned SW_CFG_ZC_ROOT_W = 11;
  localparam int unsigned SW_CMD_ARM_LSB = 0;
  localparam int unsigned SW_CMD_ARM_W = 1;
  localparam int unsigned SW_CMD_CANCEL_LSB = 1;
  localparam int unsigned SW_CMD_CANCEL_W = 1;
  localparam int unsigned SW_CMD_CANCEL_INDEX_LSB = 4;
  localparam int unsigned SW_CMD_CANCEL_INDEX_W = 3;
  localparam int unsigned SW_CMD_CLEAR_ALL_LSB = 8;
  localparam int unsigned SW_CMD_CLEAR_ALL_W = 1;
  localparam int unsigned SW_STATUS_ARMED_LSB = 0;
  localparam int unsigned SW_STATUS_ARMED_W = 4;
  localparam int unsigned SW_STATUS_LAST_INDEX_LSB = 4;
  localparam int unsigned SW_STATUS_LAST_INDEX_W = 3;
  localparam int unsigned SW_STATUS_LAST_REJECTED_LSB = 8;
  localparam int unsigned SW_STATUS_LAST_REJECTED_W = 1;
  localparam int unsigned SW_STATUS_LAST_LATE_LSB = 9;
  localparam int unsigned SW_STATUS_LAST_LATE_W = 1;
  localparam int unsigned SW_STATUS_LAST_CONFLICT_LSB = 10;
  localparam int unsigned SW_STATUS_LAST_CONFLICT_W = 1;
  localparam int unsigned SW_STATUS_LAST_ABSENT_LSB = 11;
  localparam int unsigned SW_STATUS_LAST_ABSENT_W = 1;
  // Entries 7:4, above the release-1.0 fields
  localparam int unsigned SW_STATUS_ARMED_HI_LSB = 12;
  localparam int unsigned SW_STATUS_ARMED_HI_W = 4;

  localparam reg_data_t RST_SW_CFG = 32'h0001_0000;

  // EVENT FIFO
  localparam reg_addr_t ADDR_EVQ_STATUS = 16'h0780;
  localparam reg_addr_t ADDR_EVQ_CODE = 16'h0784;
  localparam reg_addr_t ADDR_EVQ_T_LO = 16'h0788;
  localparam reg_addr_t ADDR_EVQ_T_HI = 16'h078C;
  localparam reg_addr_t ADDR_EVQ_DATA = 16'h0790;
  localparam reg_addr_t ADDR_EVQ_POP = 16'h0794;
  localparam reg_addr_t ADDR_EVQ_DROP_COUNT = 16'h0798;
  localparam reg_addr_t ADDR_EVQ_LEVEL = 16'h079C;

  localparam int unsigned EVQ_STATUS_COUNT_LSB = 0;
  localparam int unsigned EVQ_STATUS_COUNT_W = 6;
  localparam int unsigned EVQ_STATUS_EMPTY_LSB = 8;
  localparam int unsigned EVQ_STATUS_EMPTY_W = 1;
  localparam int unsigned EVQ_STATUS_FULL_LSB = 9;
  localparam int unsigned EVQ_STATUS_FULL_W = 1;
  localparam int unsigned EVQ_CODE_CODE_LSB = 0;
  localparam int unsigned EVQ_CODE_CODE_W = 8;
  localparam int unsigned EVQ_CODE_CHAIN_LSB = 8;
  localparam int unsigned EVQ_CODE_CHAIN_W = 2;
  localparam int unsigned EVQ_CODE_VALID_LSB = 31;
  localparam int unsigned EVQ_CODE_VALID_W = 1;
  localparam int unsigned EVQ_POP_POP_LSB = 0;
  localparam int unsigned EVQ_POP_POP_W = 1;
  localparam int unsigned EVQ_LEVEL_LEVEL_LSB = 0;
  localparam int unsigned EVQ_LEVEL_LEVEL_W = 6;
  localparam int unsigned EVQ_DEPTH = 32;

  localparam reg_data_t RST_EVQ_STATUS = 32'h0000_0100;

  // Event codes
  localparam logic [7:0] EVCODE_MODE_CHANGE = 8'h01;
  localparam logic [7:0] EVCODE_PPS_MISSING = 8'h02;
  localparam logic [7:0] EVCODE_PPS_OUTLIER = 8'h03;
  localparam logic [7:0] EVCODE_EPOCH_LOADED = 8'h04;
  localparam logic [7:0] EVCODE_SEG_ACTIVATED = 8'h05;
  localparam logic [7:0] EVCODE_SEG_REJECTED = 8'h06;
  localparam logic [7:0] EVCODE_SEG_EXPIRED = 8'h07;
  localparam logic [7:0] EVCODE_SEG_DISCARDED = 8'h08;
  localparam logic [7:0] EVCODE_SW_APPLIED = 8'h09;
  localparam logic [7:0] EVCODE_SW_REJECTED = 8'h0A;
  localparam logic [7:0] EVCODE_SW_CANCELLED = 8'h0B;
  localparam logic [7:0] EVCODE_ACQ_DONE = 8'h0C;
  localparam logic [7:0] EVCODE_ACQ_FAIL = 8'h0D;
  localparam logic [7:0] EVCODE_LOCK_LOST = 8'h0E;
  localparam logic [7:0] EVCODE_HOLDOVER_TIMEOUT = 8'h0F;
  localparam logic [7:0] EVCODE_LLR_DROP = 8'h10;
  localparam logic [7:0] EVCODE_CHEST_OVERRUN = 8'h11;
  localparam logic [7:0] EVCODE_FRAME_CUT = 8'h12;
  localparam logic [7:0] EVCODE_FRAME_REFUSED = 8'h13;
  localparam logic [7:0] EVCODE_HANDOVER_NOT_READY = 8'h14;

  // PER-FRAME METRICS
  localparam reg_addr_t ADDR_MET_FRAME = 16'h0800;
  localparam reg_addr_t ADDR_MET_ARRIVAL_LO = 16'h0804;
  localparam reg_addr_t ADDR_MET_ARRIVAL_HI = 16'h0808;
  localparam reg_addr_t ADDR_MET_CFO = 16'h080C;
  localparam reg_addr_t ADDR_MET_PPOW = 16'h0810;
  localparam reg_addr_t ADDR_MET_NVAR = 16'h0814;
  localparam reg_addr_t ADDR_MET_EVM_ERR = 16'h0818;
  localparam reg_addr_t ADDR_MET_EVM_REF = 16'h081C;
  localparam reg_addr_t ADDR_MET_DROP_COUNT = 16'h0820;
  localparam reg_addr_t ADDR_MET_GAP_COUNT = 16'h0824;
  localparam reg_addr_t ADDR_MET_FIRST_PATH = 16'h0828;
  localparam reg_addr_t ADDR_MET_LAST_TAP = 16'h082C;
  localparam reg_addr_t ADDR_MET_KEPT_POWER = 16'h0830;
  localparam reg_addr_t ADDR_MET_PROFILE = 16'h0834;

  localparam int unsigned MET_FRAME_FRAME_LSB = 0;
  localparam int unsigned MET_FRAME_FRAME_W = 16;
  localparam int unsigned MET_FRAME_VALID_LSB = 31;
  localparam int unsigned MET_FRAME_VALID_W = 1;
  localparam int unsigned MET_PROFILE_COUNT_LSB = 0;
  localparam int unsigned MET_PROFILE_COUNT_W = 8;
  localparam int unsigned MET_PROFILE_ARRIVAL_VALID_LSB = 8;
  localparam int unsigned MET_PROFILE_ARRIVAL_VALID_W = 1;
  localparam int unsigned MET_PROFILE_OUTSIDE_LSB = 9;
  localparam int unsigned MET_PROFILE_OUTSIDE_W = 1;
  // SW_REJECTED event data, entries rejected at an epoch load
  localparam int unsigned SW_REJECTED_EPOCH_MASK_LSB = 4;
  localparam int unsigned SW_REJECTED_EPOCH_MASK_W = 8;

  // REGISTER WINDOWS
  // Chain c's window starts at c * CHAIN_STRIDE. The common block lies in
  // the first page only, at offsets that the window layout leaves free.
  localparam int unsigned WINDOW_LSB = 12;
  localparam int unsigned WINDOW_W = 4;
  localparam reg_addr_t CHAIN_STRIDE = 16'h1000;

  typedef logic [WINDOW_W-1:0] window_t;

  // ADDRESS DECODE
  // PADDR[1:0] is ignored, so the low address bits are unused on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic access_e reg_access(reg_addr_t addr);
    reg_addr_t word;
    word = {addr[ADDR_W-1:2], 2'b00};
    case (word)
      ADDR_CTRL, ADDR_ERR_ENABLE, ADDR_EVT_ENABLE,
      ADDR_TB_EPOCH_LO, ADDR_TB_EPOCH_HI, ADDR_TB_KP, ADDR_TB_KI,
      ADDR_TB_PPS_WINDOW, ADDR_TB_GOOD_EDGES,
      ADDR_EPH_START_LO, ADDR_EPH_START_HI,
      ADDR_EPH_DOPPLER0_LO, ADDR_EPH_DOPPLER0_HI, ADDR_EPH_DOPPLER1_LO, ADDR_EPH_DOPPLER1_HI,
      ADDR_EPH_DOPPLER2_LO, ADDR_EPH_DOPPLER2_HI, ADDR_EPH_DOPPLER3_LO, ADDR_EPH_DOPPLER3_HI,
      ADDR_EPH_DELAY0_LO, ADDR_EPH_DELAY0_HI, ADDR_EPH_DELAY1_LO, ADDR_EPH_DELAY1_HI,
      ADDR_EPH_DELAY2_LO, ADDR_EPH_DELAY2_HI, ADDR_EPH_DELAY3_LO, ADDR_EPH_DELAY3_HI,
      ADDR_DEROT_PHASE_LO, ADDR_DEROT_PHASE_HI, ADDR_TX_EPOCH_LO, ADDR_TX_EPOCH_HI,
      ADDR_FRAME_CFG0, ADDR_FRAME_CFG1, ADDR_WIENER_ADDR,
      ADDR_ACQ_WINDOW, ADDR_ACQ_AC_THRESHOLD, ADDR_ACQ_PEAK_THRESHOLD, ADDR_ACQ_AGREE_TOL,
      ADDR_ACQ_FP_THRESHOLD, ADDR_PROF_THRESHOLD,
      ADDR_LOOP_CTRL, ADDR_FL_GEAR0, ADDR_FL_GEAR1, ADDR_FL_GEAR2, ADDR_FL_GEAR3,
      ADDR_TL_GEAR0, ADDR_TL_GEAR1, ADDR_TL_GEAR2, ADDR_TL_GEAR3,
      ADDR_GEAR_SCHED0, ADDR_GEAR_SCHED1, ADDR_LOCK_CFG, ADDR_LOL_CFG, ADDR_HOLDOVER_TIMEOUT,
      ADDR_FL_LOCK_CFG, ADDR_FL_LOL_CFG, ADDR_TL_LOCK_CFG, ADDR_TL_LOL_CFG,
      ADDR_SW_TIME_LO, ADDR_SW_TIME_HI, ADDR_SW_TX_EPOCH_LO, ADDR_SW_TX_EPOCH_HI, ADDR_SW_CFG,
      ADDR_EVQ_LEVEL:
      return ACC_RW;
      ADDR_ID, ADDR_STATUS,
      ADDR_TB_T_LO, ADDR_TB_T_HI, ADDR_TB_STATUS, ADDR_TB_PPS_COUNT, ADDR_TB_OUTLIER_COUNT,
      ADDR_TB_MISSING_COUNT, ADDR_TB_LAST_ERROR, ADDR_TB_RATE_OFFSET,
      ADDR_IN_GAP_COUNT, ADDR_IN_DROP_COUNT, ADDR_IN_FULLSCALE_COUNT,
      ADDR_EPH_STATUS, ADDR_DEROT_SAT_COUNT,
      ADDR_RS_SKIP_COUNT, ADDR_RS_OMIT_COUNT, ADDR_RS_ANCHOR_COUNT, ADDR_RS_WINDOW_ERROR_COUNT,
      ADDR_RS_PREAMBLE_T_LO, ADDR_RS_PREAMBLE_T_HI,
      ADDR_FRAME_TAB0_CFG0, ADDR_FRAME_TAB0_CFG1, ADDR_FRAME_TAB1_CFG0, ADDR_FRAME_TAB1_CFG1,
      ADDR_CH_DISC_TAG, ADDR_CH_CPE, ADDR_CH_TIMING, ADDR_CH_NVAR, ADDR_CH_PILOT_POWER,
      ADDR_CH_OVERRUN_COUNT, ADDR_FFT_SAT_COUNT, ADDR_FFT_DISCARD_COUNT,
      ADDR_LLR_DROP_COUNT, ADDR_LLR_SYMBOL_COUNT,
      ADDR_SEL_CUT_COUNT, ADDR_SEL_REFUSED_COUNT, ADDR_SEL_PASSED_COUNT,
      ADDR_ACQ_STATUS, ADDR_ACQ_CFO, ADDR_ACQ_TIMING, ADDR_ACQ_FAIL_COUNT, ADDR_ACQ_SUCCESS_COUNT,
      ADDR_LOOP_STATUS, ADDR_FL_CORR_LO, ADDR_FL_CORR_HI, ADDR_TL_CORR_LO, ADDR_TL_CORR_HI,
      ADDR_LOCK_LOST_COUNT, ADDR_TL_OFFSET, ADDR_SW_STATUS, ADDR_SW_APPLIED_COUNT, ADDR_SW_REJECTED_COUNT,
      ADDR_EVQ_STATUS, ADDR_EVQ_CODE, ADDR_EVQ_T_LO, ADDR_EVQ_T_HI, ADDR_EVQ_DATA,
      ADDR_EVQ_DROP_COUNT,
      ADDR_SEL_STATUS, ADDR_SEL_HANDOVER_T_LO, ADDR_SEL_HANDOVER_T_HI, ADDR_SEL_HANDOVER_COUNT,
      ADDR_MET_FRAME, ADDR_MET_ARRIVAL_LO, ADDR_MET_ARRIVAL_HI, ADDR_MET_CFO, ADDR_MET_PPOW,
      ADDR_MET_NVAR, ADDR_MET_EVM_ERR, ADDR_MET_EVM_REF, ADDR_MET_DROP_COUNT,
      ADDR_MET_GAP_COUNT, ADDR_MET_FIRST_PATH, ADDR_MET_LAST_TAP, ADDR_MET_KEPT_POWER,
      ADDR_MET_PROFILE:
      return ACC_RO;
      ADDR_TB_CMD, ADDR_EPH_CMD, ADDR_DEROT_CMD, ADDR_WIENER_DATA, ADDR_SW_CMD, ADDR_EVQ_POP:
      return ACC_WO;
      ADDR_ERR_STATUS, ADDR_EVT_STATUS: return ACC_W1C;
      default: return ACC_NONE;
    endcase
  endfunction

  // Offsets of the common block: ID, the time base, the switch table, the
  // event FIFO and the output selection. Only mapped offsets are asked.
  function automatic logic reg_common(reg_addr_t addr);
    reg_addr_t word;
    word = {{WINDOW_W{1'b0}}, addr[WINDOW_LSB-1:2], 2'b00};
    return (word == ADDR_ID) || ((word >= ADDR_TB_EPOCH_LO) && (word <= ADDR_TB_RATE_OFFSET))
        || ((word >= ADDR_SW_TIME_LO) && (word <= ADDR_SEL_HANDOVER_COUNT));
  endfunction

  // Access type of a full address in a build of the given chain count
  function automatic access_e reg_window_access(reg_addr_t addr, int unsigned chains);
    window_t   window;
    reg_addr_t offset;
    access_e   access;
    window = addr[WINDOW_LSB+:WINDOW_W];
    offset = {{WINDOW_W{1'b0}}, addr[WINDOW_LSB-1:0]};
    access = reg_access(offset);
    if (32'(window) >= chains) return ACC_NONE;
    if ((window != '0) && reg_common(offset)) return ACC_NONE;
    return access;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Byte strobes to a bit mask
  function automatic reg_data_t reg_strobe_mask(logic [STRB_W-1:0] strobe);
    reg_data_t mask;
    for (int lane = 0; lane < STRB_W; lane++) begin
      mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

  // Field mask from position and width
  function automatic reg_data_t field_mask(int unsigned lsb, int unsigned width);
    return ((reg_data_t'(1) << width) - reg_data_t'(1)) << lsb;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
