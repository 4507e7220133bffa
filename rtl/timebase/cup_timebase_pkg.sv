// Local types of the time base.
package cup_timebase_pkg;

  typedef enum logic [1:0] {
    TB_FREE = 2'd0,  // no reference edge yet
    TB_ACQ  = 2'd1,  // reference taken, next edge measures the frequency
    TB_LOCK = 2'd2,  // disciplined by the PI loop
    TB_HOLD = 2'd3   // holdover at the last rate
  } tb_state_e;

  typedef enum logic [3:0] {
    STEP_IDLE     = 4'd0,
    STEP_DIFF_LO  = 4'd1,
    STEP_DIFF_HI  = 4'd2,
    STEP_CLASSIFY = 4'd3,
    STEP_MUL_A    = 4'd4,
    STEP_MUL_B    = 4'd5,
    STEP_INT_LO   = 4'd6,
    STEP_INT_HI   = 4'd7,
    STEP_RATE     = 4'd8,
    STEP_APPLY    = 4'd9,
    STEP_SETTLE   = 4'd10
  } tb_step_e;

endpackage
