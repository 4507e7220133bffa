// Shared constants, sample formats and the streams between the receiver units.
package cup_pkg;

  // WAVEFORM
  localparam int unsigned FFT_N = 4096;
  localparam int unsigned FFT_LOG2 = 12;
  localparam int unsigned CP_LEN = 512;
  localparam int unsigned SYM_LEN = 4608;
  localparam int unsigned SYMS_PER_FRAME = 128;
  localparam int unsigned FRAME_LEN = 589824;
  localparam int unsigned ACTIVE_HALF = 1600;
  localparam int unsigned ACTIVE_BINS = 3200;
  localparam int unsigned PILOT_SPACING = 12;
  localparam int unsigned PILOT_SHIFT = 3;
  localparam int unsigned PILOT_PHASES = 4;
  localparam int unsigned COMB_ENTRIES = 1067;
  localparam int unsigned ZC_LEN = 1601;
  localparam int unsigned MAX_DATA_BINS = 2934;
  localparam int unsigned MAX_SYM_BEATS = 2934;
  localparam int unsigned LLRS_PER_BEAT = 8;
  localparam int unsigned BACKOFF_DEFAULT = 32;
  localparam int unsigned ACQ_WINDOW_MAX = 1000;  // widest acquisition gate, samples

  // WIDTHS
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned T_W = 64;
  localparam int unsigned T_FRAC_W = 16;
  localparam int unsigned PHASE_W = 48;
  localparam int unsigned DELAY_W = 64;
  localparam int unsigned DELAY_FRAC_W = 40;
  localparam int unsigned COEF_W = 64;
  localparam int unsigned BIN_W = 12;
  localparam int unsigned SAMPLE_IDX_W = 13;
  localparam int unsigned SYMBOL_W = 7;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned FFT_EXP_W = 4;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned LLR_SCALE_W = 12;
  localparam int unsigned BACKOFF_W = 9;
  localparam int unsigned ROOT_W = 11;
  localparam int unsigned NVAR_W = 32;
  localparam int unsigned TIMING_WRAPPED_W = 17;  // Q9.8 samples
  localparam int unsigned CNT_W = 32;

  // Minimum lead of an armed segment start or switch time ahead of T, in samples
  localparam int unsigned MIN_LEAD = 65536;

  // RECEIVE CHAINS
  localparam int unsigned MAX_CHAINS = 2;
  localparam int unsigned CHAIN_W = 1;

  typedef logic [CHAIN_W-1:0] chain_t;

  // SCALAR TYPES
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [T_W-1:0] tstamp_t;  // Q48.16 nominal sample periods
  typedef logic signed [PHASE_W-1:0] fcw_t;  // cycles per sample, 2^-48 units
  typedef logic signed [DELAY_W-1:0] delay_t;  // samples, Q24.40
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic [CNT_W-1:0] count_t;

  // I in the low half, as in the input word
  typedef struct packed {
    sample_t q;
    sample_t i;
  } cplx16_t;

  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_16QAM  = 2'd1,
    MOD_64QAM  = 2'd2,
    MOD_256QAM = 2'd3
  } mod_e;

  typedef enum logic [2:0] {
    MODE_DISABLED = 3'd0,
    MODE_ACQUIRE  = 3'd1,
    MODE_SYNC     = 3'd2,
    MODE_TRACK    = 3'd3,
    MODE_HOLDOVER = 3'd4
  } mode_e;

  // PER-FRAME CONFIGURATION
  // Committed by the resampler on a frame's first TX-grid sample into entry
  // frame_gen of a two-entry table; later units index the table with the tag.
  typedef struct packed {
    mod_e                   modulation;
    logic [ROOT_W-1:0]      zc_root;
    logic                   wiener_set;
    logic [LLR_SCALE_W-1:0] llr_scale;   // unsigned Q6.6
    logic [BACKOFF_W-1:0]   backoff;
  } frame_cfg_t;

  typedef frame_cfg_t [1:0] frame_cfg_tab_t;

  // SYMBOL TAG
  typedef struct packed {
    logic                frame_gen;
    logic [FRAME_W-1:0]  frame;
    logic [SYMBOL_W-1:0] symbol;
  } sym_tag_t;

  // EPHEMERIS SEGMENT
  // Doppler in FCW units with 16 extra fraction bits, delay in Q24.40 samples,
  // both cubic in tau = (T - start) / 2^24 samples.
  typedef struct packed {
    tstamp_t     start;
    coef_t [3:0] doppler;
    coef_t [3:0] delay;
  } eph_seg_t;

  // STREAMS
  // Input slot, one per cycle from ingest
  typedef struct packed {
    logic    valid;
    logic    gap;
    logic    sw;     // first slot of an applied switch
    cplx16_t data;
    tstamp_t t;
  } slot_t;

  // Slot with the ephemeris prediction for its T
  typedef struct packed {
    slot_t  slot;
    fcw_t   fcw;
    delay_t delay;
  } eslot_t;

  // TX-grid sample from the resampler
  typedef struct packed {
    logic                            valid;
    logic                            disc;   // first sample after a re-anchor
    cplx16_t                         data;
    sym_tag_t                        tag;
    logic [SAMPLE_IDX_W-1:0] sample;
  } txs_t;

  // Natural-order block from the channel estimator for an inverse transform
  typedef struct packed {
    logic    valid;
    logic    first;
    logic    last;
    cplx16_t data;
  } finv_t;

  // FFT output bin, bit-reversed order, DFT sum = data * 2^exponent
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic                 inverse;
    logic                 disc;      // first forward block after a re-anchor
    logic                 partial;   // preamble window whose head before the re-anchor is zero
    cplx16_t              data;
    logic [BIN_W-1:0]     bin;
    sym_tag_t             tag;
    logic [FFT_EXP_W-1:0] exponent;
  } fbin_t;

  // Equalizer input, natural order, active bins only
  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic              pilot;
    logic              demap;  // symbol produces LLRs
    cplx16_t           y;
    cplx16_t           h;      // includes the symbol's CPE rotation
    logic [NVAR_W-1:0] nvar;   // unsigned Q24.8 in LSB^2 of y
    logic [BIN_W-1:0]  bin;
    sym_tag_t          tag;
  } eqin_t;

  // Loop discriminators and per-symbol measurements
  typedef struct packed {
    logic               valid;
    logic               preamble;
    sym_tag_t           tag;
    logic signed [15:0] cpe;          // 2^-16 cycles
    logic signed [15:0] timing;       // samples, Q8.8, saturated
    logic [NVAR_W-1:0]  nvar;
    logic [NVAR_W-1:0]  pilot_power;
  } disc_t;

  // Equalizer input after the output selector. A cut ends the symbol in
  // progress without its last bin.
  typedef struct packed {
    eqin_t  eq;
    chain_t chain;
    logic   cut;
  } seleq_t;

  // Demapped data bin
  typedef struct packed {
    logic                                valid;
    logic                                first;
    logic                                last;
    logic                                cut;         // symbol in progress ends without its last bin
    logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr;         // bit b_i of the bin in llr[i]
    mod_e                                modulation;
    sym_tag_t                            tag;
    chain_t                              chain;
  } llrbin_t;

  // Equalized data symbol, 1.0 = 4096
  typedef struct packed {
    logic             valid;
    cplx16_t          data;
    logic [BIN_W-1:0] bin;
    sym_tag_t         tag;
    chain_t           chain;
  } obs_t;

  // OUTPUT SELECTION
  // Frame events of one chain, as the selector sees them
  typedef struct packed {
    logic               commit;    // first sample of a frame, or the first after a re-anchor
    logic               reanchor;  // the commit follows a re-anchor
    logic [FRAME_W-1:0] frame;
    tstamp_t            t;         // commit time C
    logic               cut;       // switch applied or datapath reset in effect
  } sel_frame_t;

  // HANDOVER entry applied on its sample
  typedef struct packed {
    logic    apply;
    chain_t  chain;
    tstamp_t apply_time;  // SW_TIME of the entry, T_h
  } handover_t;

  typedef struct packed {
    chain_t  serving;
    logic    passing;
    chain_t  passing_chain;
    tstamp_t handover_time;
    count_t  handover_count;
  } sel_status_t;

  // Selector events of one chain, each a one-cycle pulse
  typedef struct packed {
    logic               cut;
    logic               refused;
    logic [FRAME_W-1:0] frame;      // frame of the cut or refused frame
    logic               not_ready;
    mode_e              mode;       // mode of the chain at a HANDOVER that found it not ready
  } sel_ev_t;

  // TIME-BASE STATUS
  typedef struct packed {
    logic               locked;
    logic               pps_missing;
    logic               holdover;
    count_t             pps_count;
    count_t             outlier_count;
    count_t             missing_count;
    logic signed [31:0] last_error;     // T at the last PPS minus its target, Q16.16
    logic signed [31:0] rate_offset;    // rate word minus 1.0, 2^-40 units
  } tb_status_t;

  // ACQUISITION
  typedef struct packed {
    logic [9:0]  window;          // W in samples, above 1000 acts as 1000
    logic [15:0] ac_threshold;    // unsigned Q1.15
    logic [15:0] peak_threshold;  // unsigned Q8.8
    logic [9:0]  agree_tol;       // samples
    logic [15:0] fp_threshold;    // first-path fraction of the CIR peak, unsigned Q0.16
  } acq_cfg_t;

  // One pulse per attempt. The corrections are relative to the loop state
  // that produced the measured stream and are added to it, never loaded.
  typedef struct packed {
    logic               valid;
    logic               ok;
    fcw_t               cfo;     // frequency correction, 2^-48 cycles per sample
    delay_t             timing;  // delay correction, Q24.40 samples
    delay_t             offset;  // timing-loop offset b, Q24.40 samples
    logic [FRAME_W-1:0] frame;   // frame of the measured preamble
  } acq_result_t;

  typedef struct packed {
    logic               busy;
    logic               last_ok;
    logic signed [31:0] cfo;            // 2^-40 cycles per sample
    logic signed [31:0] timing;         // Q16.16 samples
    count_t             fail_count;
    count_t             success_count;
  } acq_status_t;

  // TRACKING LOOPS
  typedef struct packed {
    logic [4:0] k3;
    logic [4:0] k2;
    logic [4:0] k1;
  } fl_gear_t;

  typedef struct packed {
    logic [4:0] k2;
    logic [4:0] k1;
  } tl_gear_t;

  typedef struct packed {
    logic             freq_hold;
    logic             timing_hold;
    fl_gear_t [3:0]   fl_gear;
    tl_gear_t [3:0]   tl_gear;
    logic [2:0][15:0] gear_len;        // symbols in gears 0, 1 and 2
    logic [15:0]      lock_threshold;  // pilot SNR, unsigned Q8.8
    logic [7:0]       lock_count;
    logic [15:0]      lol_threshold;   // pilot SNR, unsigned Q8.8
    logic [7:0]       lol_count;
    logic [15:0]      fl_lock_threshold;  // CPE residual, 2^-16 cycles
    logic [7:0]       fl_lock_count;
    logic [15:0]      fl_lol_threshold;
    logic [7:0]       fl_lol_count;
    logic [15:0]      tl_lock_threshold;  // timing error, Q8.8 samples
    logic [7:0]       tl_lock_count;
    logic [15:0]      tl_lol_threshold;
    logic [7:0]       tl_lol_count;
  } loop_cfg_t;

  // Corrections held by the derotator and the resampler. They take fcw and
  // delay in a cycle with update high; a switch slot clears their copies.
  typedef struct packed {
    logic update;
    fcw_t fcw;  // added to the ephemeris FCW
    delay_t delay;  // added to the predicted delay
  } loop_corr_t;

  typedef struct packed {
    logic       freq_locked;
    logic       timing_locked;
    logic [1:0] freq_gear;
    logic [1:0] timing_gear;
    fcw_t       freq_corr;
    delay_t     delay_corr;
    delay_t     timing_offset;  // b, Q24.40 samples
    count_t     lock_lost_count;
  } loop_status_t;

  // Timing-loop state that the delay profile reads for the arrival correction
  typedef struct packed {
    logic   update;  // one timing-loop update applied in this cycle
    delay_t rate;    // rate state, Q24.40 samples per update
  } tl_state_t;

  // DELAY PROFILE
  // Wiener estimate of one bin of a natural-order pass, in increasing k
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             last;
    logic             refresh;  // pass of a profile symbol: pilot phase 3, comb valid, TRACK
    cplx16_t          h;
    logic [BIN_W-1:0] bin;
    sym_tag_t         tag;
  } prof_in_t;

  // One pulse per closed frame
  typedef struct packed {
    logic                 valid;
    logic [FRAME_W-1:0]   frame;
    logic                 found;       // a kept tap exists, the arrival is valid
    logic                 outside;     // a kept tap outside the window's span
    logic [7:0]           count;       // profiles accumulated
    logic [BACKOFF_W-1:0] backoff;     // B of the frame's profiles
    logic signed [31:0]   first_path;  // o, Q16.16 samples from the window start at the frame's first sample
    logic signed [31:0]   mean_path;   // d_m, the groups' weighted first path, Q16.16
    logic signed [31:0]   last_tap;    // Q16.16 samples from the window start
    logic [31:0]          kept_power;
    logic signed [31:0]   offset;      // o - B, Q16.16 samples, added to the commit time
  } prof_result_t;

  // SWITCH TABLE
  // Four entries per chain; the types are sized for the largest build
  localparam int unsigned SW_ENTRIES_PER_CHAIN = 4;
  localparam int unsigned SW_ENTRIES = SW_ENTRIES_PER_CHAIN * MAX_CHAINS;
  localparam int unsigned SW_INDEX_W = 3;

  typedef enum logic [1:0] {
    SW_BEAM      = 2'd0,
    SW_SATELLITE = 2'd1,
    SW_HANDOVER  = 2'd2
  } sw_kind_e;

  typedef struct packed {
    tstamp_t           apply_time;
    tstamp_t           tx_epoch;
    sw_kind_e          kind;
    chain_t            chain;
    logic              new_epoch;
    logic              new_root;
    logic [ROOT_W-1:0] zc_root;
  } sw_cfg_t;

  typedef struct packed {
    logic                  arm;
    logic                  cancel;
    logic [SW_INDEX_W-1:0] cancel_index;
    logic                  clear_all;
  } sw_cmd_t;

  // Fields that the register file takes on a switch, valid with apply
  typedef struct packed {
    logic              apply;
    logic              new_epoch;
    tstamp_t           tx_epoch;
    logic              new_root;
    logic [ROOT_W-1:0] zc_root;
  } sw_apply_t;

  typedef struct packed {
    logic [SW_ENTRIES-1:0] armed;
    logic [SW_INDEX_W-1:0] last_index;
    logic                  last_rejected;
    logic                  last_late;
    logic                  last_conflict;
    logic                  last_absent;
    count_t                applied_count;
    count_t                rejected_count;
  } sw_status_t;

  // Switch-table events, each a one-cycle pulse; an applied entry is
  // reported per chain by the table's apply outputs
  typedef struct packed {
    logic                  rejected;
    logic [3:0]            reject_reason;     // [0] late, [1] conflict, [2] table full, [3] absent
    logic [SW_ENTRIES-1:0] reject_mask;       // entries rejected at an epoch load
    logic                  cancelled;
    logic [SW_ENTRIES-1:0] cancel_mask;
    logic                  discarded;         // switch-owned segments discarded
    logic [SW_ENTRIES-1:0] discard_mask;
  } sw_ev_t;

  // EVENTS
  // One raise bit and one data word per event code; bit c - 1 raises code c.
  localparam int unsigned EV_CODES = 20;

  // Raise-bit index of each event code (code minus one)
  localparam int unsigned EV_MODE_CHANGE = 0;
  localparam int unsigned EV_PPS_MISSING = 1;
  localparam int unsigned EV_PPS_OUTLIER = 2;
  localparam int unsigned EV_EPOCH_LOADED = 3;
  localparam int unsigned EV_SEG_ACTIVATED = 4;
  localparam int unsigned EV_SEG_REJECTED = 5;
  localparam int unsigned EV_SEG_EXPIRED = 6;
  localparam int unsigned EV_SEG_DISCARDED = 7;
  localparam int unsigned EV_SW_APPLIED = 8;
  localparam int unsigned EV_SW_REJECTED = 9;
  localparam int unsigned EV_SW_CANCELLED = 10;
  localparam int unsigned EV_ACQ_DONE = 11;
  localparam int unsigned EV_ACQ_FAIL = 12;
  localparam int unsigned EV_LOCK_LOST = 13;
  localparam int unsigned EV_HOLDOVER_TIMEOUT = 14;
  localparam int unsigned EV_LLR_DROP = 15;
  localparam int unsigned EV_CHEST_OVERRUN = 16;
  localparam int unsigned EV_FRAME_CUT = 17;
  localparam int unsigned EV_FRAME_REFUSED = 18;
  localparam int unsigned EV_HANDOVER_NOT_READY = 19;

  typedef struct packed {
    logic [EV_CODES-1:0]       raise;
    logic [EV_CODES-1:0][31:0] data;
  } ev_vec_t;

  // HELPERS
  function automatic int unsigned bits_per_bin(mod_e modulation);
    return 2 * (int'(modulation) + 1);
  endfunction

  // Pilot phase of data symbol s (1..127)
  function automatic logic [1:0] pilot_phase(logic [SYMBOL_W-1:0] symbol);
    return 2'(symbol - 7'd1);
  endfunction

endpackage
