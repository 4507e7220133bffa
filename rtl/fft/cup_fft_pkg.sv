// Internal formats of the FFT pipeline.
package cup_fft_pkg;

  import cup_pkg::*;

  // DATAPATH
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned DATA_W = SAMPLE_W + 1 + FRAC_W;  // 17 integer bits hold sqrt(2) * full scale
  localparam int unsigned TW_W = 16;
  localparam int unsigned TW_FRAC_W = 14;
  localparam int unsigned TW_INDEX_W = 12;
  localparam int unsigned TW_QUARTER_W = 10;
  localparam int unsigned SPLIT_W = DATA_W - TW_W;  // low bits of the split multiply
  localparam int unsigned POS_W = FFT_LOG2;
  localparam int unsigned STAGES = FFT_LOG2;
  localparam int unsigned PAIRS = FFT_LOG2 / 2;
  localparam int unsigned RAM_DELAY_MIN = 128;

  // BLOCK FLOATING POINT
  localparam int unsigned MAG_W = SAMPLE_W + 2;
  localparam int unsigned L1_W = MAG_W + FFT_LOG2;
  localparam int unsigned EXP_MAX = 12;

  // INPUT RING
  localparam int unsigned RING_WORDS = FFT_N / 2;
  localparam int unsigned RING_ADDR_W = FFT_LOG2 - 1;
  localparam int unsigned WRITE_DELAY = 4;
  localparam int unsigned IDLE_LIMIT = SYM_LEN;
  localparam int unsigned IDLE_W = $clog2(IDLE_LIMIT + 1);

  typedef logic signed [DATA_W-1:0] fdata_t;
  typedef logic [POS_W:0] index_limit_t;  // window index bound, up to FFT_N

  typedef struct packed {
    fdata_t im;
    fdata_t re;
  } fcplx_t;

  // One sample between pipeline stages
  typedef struct packed {
    logic                 valid;
    fcplx_t               data;
    logic [FFT_EXP_W-1:0] exponent;
  } fbeat_t;

  // One run of 4,096 pushes, a block or a flush
  typedef struct packed {
    logic                 transform;  // low for a flush
    logic                 inverse;
    logic                 disc;
    logic                 partial;    // window head before the block start is zero
    sym_tag_t             tag;
    logic [FFT_EXP_W-1:0] exponent;
  } fblock_t;

  // One accepted input sample on its way into the ring
  typedef struct packed {
    logic             valid;
    logic             first;    // first write of a block
    logic [POS_W-1:0] index;
    logic [POS_W-1:0] head;     // index of the block's first write
    cplx16_t          data;
    logic             inverse;
    sym_tag_t         tag;
    logic             disc;
  } fwrite_t;

endpackage
