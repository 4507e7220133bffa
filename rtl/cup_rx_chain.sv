// One receive chain from its sample input to the channel estimator, with its own receiver mode.
module cup_rx_chain
  import cup_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // SAMPLE INPUT
    input  logic                  i_rx_tvalid,
    input  logic           [31:0] i_rx_tdata,
    input  tstamp_t               i_t,
    input  tstamp_t               i_load_epoch,
    // CONTROL
    input  logic                  i_enable,
    input  logic                  i_dp_reset,
    input  logic                  i_acq_bypass,
    input  logic                  i_accept,
    output logic                  o_dp_reset_active,
    // INGEST
    output count_t                o_in_gap_count,
    output count_t                o_in_drop_count,
    output count_t                o_in_fullscale_count,
    // EPHEMERIS
    input  eph_seg_t              i_eph_seg,
    input  logic                  i_eph_arm,
    input  logic                  i_eph_cancel,
    output logic                  o_eph_active_valid,
    output logic                  o_eph_pending_armed,
    // DEROTATOR
    input  logic                  i_phase_load,
    input  logic           [47:0] i_phase_value,
    output count_t                o_derot_sat_count,
    output fcw_t                  o_fcw_ephem,
    // RESAMPLER
    input  tstamp_t               i_tx_epoch,
    input  frame_cfg_tab_t        i_frame_cfg,
    output logic                  o_commit,
    output logic                  o_commit_gen,
    output tstamp_t               o_commit_t,
    output tstamp_t               o_preamble_t,
    output count_t                o_rs_skip_count,
    output count_t                o_rs_omit_count,
    output count_t                o_rs_anchor_count,
    output count_t                o_rs_window_error_count,
    // FFT
    output count_t                o_fft_sat_count,
    output count_t                o_fft_discard_count,
    // CHANNEL ESTIMATOR
    input  logic                  i_coef_we,
    input  logic           [ 9:0] i_coef_addr,
    input  logic           [15:0] i_coef_wdata,
    output disc_t                 o_disc,
    output logic                  o_comb_valid,
    output count_t                o_ch_overrun_count,
    // ACQUISITION
    input  acq_cfg_t              i_acq_cfg,
    output acq_status_t           o_acq_status,
    // DELAY PROFILE
    input  logic           [15:0] i_prof_threshold,
    output prof_result_t          o_prof,
    // TRACKING LOOPS
    input  loop_cfg_t             i_loop_cfg,
    output loop_status_t          o_loop_status,
    input  logic           [15:0] i_holdover_timeout,
    // RECEIVER MODE
    output mode_e                 o_mode,
    output logic                  o_ev_mode,
    // SWITCH TABLE
    input  logic                  i_sw_mark,
    input  logic                  i_sw_load,
    input  eph_seg_t              i_sw_seg,
    input  logic                  i_sw_apply,
    // TO THE OUTPUT SELECTOR
    output eqin_t                 o_eq,
    output sel_frame_t            o_frame,
    output ev_vec_t               o_events
);

  // CONTROL
  logic         dp_rst_n_r;
  logic         dp_rst_n;
  logic         mode_rst_n;
  mode_e        mode;
  logic         mode_event;
  logic         anchor;
  logic         lock_lost;
  logic         holdover_timeout;

  // FRONT END
  slot_t        slot;
  eslot_t       eph_eslot;
  logic         eph_stale;
  logic         eph_ev_rejected;
  logic         eph_ev_activated;
  logic         eph_ev_expired;
  eslot_t       derot_eslot;
  txs_t         txs;
  logic         commit;
  tstamp_t      commit_t;
  tstamp_t      preamble_t;
  logic         preamble_valid;

  // BACK END
  finv_t        finv;
  fbin_t        fft_bin;
  logic         fft_anchor;
  disc_t        disc;
  logic         comb_init;
  logic         comb_valid;
  count_t       ch_overrun_count;
  // The event data word carries frame and symbol only
  /* verilator lint_off UNUSEDSIGNAL */
  sym_tag_t     ch_overrun_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // ACQUISITION, LOOPS AND PROFILE
  acq_result_t  acq_result;
  cplx16_t      acq_plateau_p;
  loop_corr_t   loop_corr;
  logic         loop_acq_applied;
  logic         loop_lol;
  prof_in_t     prof_in;
  prof_result_t prof_result;
  tl_state_t    tl_state;

  // DATAPATH RESET
  // The chain leaves reset one cycle after the block does. The block reset
  // also acts on it directly, so that the chain is reset from the first edge
  // of a block reset, whatever the register holds at power-up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= !i_dp_reset;
    end
  end

  assign dp_rst_n = dp_rst_n_r && i_rst_n;

  // The mode machine enters the reset one cycle ahead of the chain, so that
  // ENABLE written together with DP_RESET never moves the mode and the reset
  // raises no mode event. It leaves the reset with the chain. The switch
  // table clears the chain's entries over the same cycles.
  assign o_dp_reset_active = i_dp_reset || !dp_rst_n_r;
  assign mode_rst_n = dp_rst_n && !i_dp_reset;

  // INGEST
  cup_ingest u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rx_tvalid      (i_rx_tvalid),
      .i_rx_tdata       (i_rx_tdata),
      .i_t              (i_t),
      .i_accept         (i_accept),
      .i_sw_mark        (i_sw_mark),
      .o_slot           (slot),
      .o_gap_count      (o_in_gap_count),
      .o_drop_count     (o_in_drop_count),
      .o_fullscale_count(o_in_fullscale_count)
  );

  // EPHEMERIS PREDICTOR
  cup_ephem u_ephem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot         (slot),
      .i_load_epoch   (i_load_epoch),
      .i_seg          (i_eph_seg),
      .i_arm          (i_eph_arm),
      .i_cancel       (i_eph_cancel),
      .i_sw_apply     (slot.sw),
      .i_sw_load      (i_sw_load),
      .i_sw_seg       (i_sw_seg),
      .o_eslot        (eph_eslot),
      .o_stale        (eph_stale),
      .o_active_valid (o_eph_active_valid),
      .o_pending_armed(o_eph_pending_armed),
      .o_ev_rejected  (eph_ev_rejected),
      .o_ev_activated (eph_ev_activated),
      .o_ev_expired   (eph_ev_expired)
  );

  // DEROTATOR
  cup_derot u_derot (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_eslot      (eph_eslot),
      .i_loop       (loop_corr),
      .i_phase_load (i_phase_load),
      .i_phase_value(i_phase_value),
      .o_eslot      (derot_eslot),
      .o_sat_count  (o_derot_sat_count)
  );

  assign o_fcw_ephem = derot_eslot.fcw;

  // EPHEMERIS MARK
  // The derotator has no lane for the mark, so it is delayed here by the
  // derotator's latency to stay with its slot.
  localparam int unsigned DEROT_LATENCY = 27;

  logic eph_stale_d_r[DEROT_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < DEROT_LATENCY; stage++) eph_stale_d_r[stage] <= 1'b0;
    end else begin
      eph_stale_d_r[0] <= eph_stale;
      for (int stage = 1; stage < DEROT_LATENCY; stage++) begin
        eph_stale_d_r[stage] <= eph_stale_d_r[stage-1];
      end
    end
  end

  // RESAMPLER
  cup_resamp u_resamp (
      .i_clk               (i_clk),
      .i_rst_n             (dp_rst_n),
      .i_eslot             (derot_eslot),
      .i_stale             (eph_stale_d_r[DEROT_LATENCY-1]),
      .i_tx_epoch          (i_tx_epoch),
      .i_loop              (loop_corr),
      .i_sw_apply          (i_sw_apply),
      .i_anchor            (anchor),
      .i_frame_cfg         (i_frame_cfg),
      .o_txs               (txs),
      .o_commit            (commit),
      .o_commit_gen        (o_commit_gen),
      .o_commit_t          (commit_t),
      .o_preamble_t        (preamble_t),
      .o_preamble_valid    (preamble_valid),
      .o_skip_count        (o_rs_skip_count),
      .o_omit_count        (o_rs_omit_count),
      .o_anchor_count      (o_rs_anchor_count),
      .o_window_error_count(o_rs_window_error_count)
  );

  assign o_commit     = commit;
  assign o_commit_t   = commit_t;
  assign o_preamble_t = preamble_t;

  // FRAME COMMIT
  // A re-anchor inside the open frame also pulses the commit. The profile and
  // the loops take only a commit whose sample lies in a newer frame (modulo
  // 2^16, half range), because a re-anchor must neither close the open frame
  // nor move its delay reference. Outside TRACK every commit counts, because
  // acquisition, a switch or an epoch load while disabled may restart the
  // numbering, and no profile or first step is taken there.
  logic               frame_commit;
  logic               open_frame_valid_r;
  logic [FRAME_W-1:0] open_frame_r;
  logic [FRAME_W-1:0] frame_ahead;

  assign frame_ahead = txs.tag.frame - open_frame_r;
  assign frame_commit = commit &&
      (!open_frame_valid_r || (frame_ahead != '0 && !frame_ahead[FRAME_W-1]));

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n || i_sw_apply || (mode != MODE_TRACK)) begin
      open_frame_valid_r <= 1'b0;
      open_frame_r       <= '0;
    end else if (frame_commit) begin
      open_frame_valid_r <= 1'b1;
      open_frame_r       <= txs.tag.frame;
    end
  end

  // FFT
  cup_fft u_fft (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_txs          (txs),
      .i_finv         (finv),
      .i_frame_cfg    (i_frame_cfg),
      .o_bin          (fft_bin),
      .o_sat_count    (o_fft_sat_count),
      .o_discard_count(o_fft_discard_count),
      .o_anchor       (fft_anchor)
  );

  // CHANNEL ESTIMATION
  logic signed [TIMING_WRAPPED_W-1:0] timing_wrapped;

  cup_chest u_chest (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_coef_rst_n    (i_rst_n),
      .i_bin           (fft_bin),
      .i_fft_anchor    (fft_anchor),
      .i_mode_anchor   (anchor),
      .i_frame_cfg     (i_frame_cfg),
      .i_mode          (mode),
      .i_plateau_p     (acq_plateau_p),
      .i_coef_we       (i_coef_we),
      .i_coef_addr     (i_coef_addr),
      .i_coef_wdata    (i_coef_wdata),
      .o_eq            (o_eq),
      .o_finv          (finv),
      .o_disc          (disc),
      .o_timing_wrapped(timing_wrapped),
      .o_comb_init     (comb_init),
      .o_comb_valid    (comb_valid),
      .o_overrun_count (ch_overrun_count),
      .o_overrun_tag   (ch_overrun_tag),
      .o_prof          (prof_in)
  );

  assign o_disc             = disc;
  assign o_comb_valid       = comb_valid;
  assign o_ch_overrun_count = ch_overrun_count;

  // ACQUISITION
  cup_acq u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_eslot         (derot_eslot),
      .i_preamble_t    (preamble_t),
      .i_preamble_valid(preamble_valid),
      .i_bin           (fft_bin),
      .i_finv          (finv),
      .i_frame_cfg     (i_frame_cfg),
      .i_mode          (mode),
      .i_abort         (i_sw_apply),
      .i_cfg           (i_acq_cfg),
      .o_result        (acq_result),
      .o_status        (o_acq_status),
      .o_plateau_p     (acq_plateau_p)
  );

  // TRACKING LOOPS
  cup_loops u_loops (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_disc          (disc),
      .i_timing_wrapped(timing_wrapped),
      .i_mode          (mode),
      .i_acq           (acq_result),
      .i_sw_reset      (i_sw_apply),
      .i_commit        (frame_commit),
      .i_cfg           (i_loop_cfg),
      .i_prof          (prof_result),
      .o_corr          (loop_corr),
      .o_acq_applied   (loop_acq_applied),
      .o_lol           (loop_lol),
      .o_status        (o_loop_status),
      .o_tl            (tl_state)
  );

  // DELAY PROFILE
  cup_profile u_profile (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_prof      (prof_in),
      .i_frame_cfg (i_frame_cfg),
      .i_comb_valid(comb_valid),
      .i_threshold (i_prof_threshold),
      .i_txs       (txs),
      .i_commit    (frame_commit),
      .i_loop      (loop_corr),
      .i_tl        (tl_state),
      .o_result    (prof_result)
  );

  assign o_prof = prof_result;

  // RECEIVER MODE
  cup_switch_mode u_mode (
      .i_clk                (i_clk),
      .i_rst_n              (mode_rst_n),
      .i_enable             (i_enable),
      .i_acq_bypass         (i_acq_bypass),
      .i_comb_init          (comb_init),
      .i_acq_applied        (loop_acq_applied),
      .i_lol                (loop_lol),
      .i_frame_start        (commit),
      .i_holdover_timeout   (i_holdover_timeout),
      .i_apply              (i_sw_apply),
      .o_mode               (mode),
      .o_anchor             (anchor),
      .o_ev_mode            (mode_event),
      .o_ev_lock_lost       (lock_lost),
      .o_ev_holdover_timeout(holdover_timeout)
  );

  assign o_mode    = mode;
  assign o_ev_mode = mode_event;

  // FRAMES TO THE SELECTOR
  always_comb begin
    o_frame          = '0;
    o_frame.commit   = commit;
    o_frame.reanchor = commit && txs.disc;
    o_frame.frame    = txs.tag.frame;
    o_frame.t        = commit_t;
    o_frame.cut      = i_sw_apply || o_dp_reset_active;
  end

  // EVENTS
  // The overrun event fires on a change to a non-zero count, so a count
  // cleared by the datapath reset raises nothing.
  count_t ch_overrun_count_r;
  logic   ev_ch_overrun;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch_overrun_count_r <= '0;
    end else begin
      ch_overrun_count_r <= ch_overrun_count;
    end
  end

  assign ev_ch_overrun = (ch_overrun_count != ch_overrun_count_r) && (ch_overrun_count != '0);

  always_comb begin
    o_events = '0;
    o_events.raise[EV_MODE_CHANGE] = mode_event;
    o_events.data[EV_MODE_CHANGE] = 32'(mode);
    o_events.raise[EV_SEG_ACTIVATED] = eph_ev_activated;
    o_events.raise[EV_SEG_REJECTED] = eph_ev_rejected;
    o_events.raise[EV_SEG_EXPIRED] = eph_ev_expired;
    o_events.raise[EV_ACQ_DONE] = acq_result.valid && acq_result.ok;
    o_events.data[EV_ACQ_DONE] = 32'(acq_result.timing >>> (DELAY_FRAC_W - T_FRAC_W));
    o_events.raise[EV_ACQ_FAIL] = acq_result.valid && !acq_result.ok;
    o_events.data[EV_ACQ_FAIL] = 32'(acq_result.frame);
    o_events.raise[EV_LOCK_LOST] = lock_lost;
    o_events.data[EV_LOCK_LOST] = 32'(txs.tag.frame);
    o_events.raise[EV_HOLDOVER_TIMEOUT] = holdover_timeout;
    o_events.data[EV_HOLDOVER_TIMEOUT] = 32'(txs.tag.frame);
    o_events.raise[EV_CHEST_OVERRUN] = ev_ch_overrun;
    o_events.data[EV_CHEST_OVERRUN] = 32'({ch_overrun_tag.frame, ch_overrun_tag.symbol});
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dp_reset_no_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dp_rst_n |-> !slot.valid)
  else $error("input sample taken into the chain during the datapath reset");

  // The mode machine is in reset whenever the rest of the chain is
  a_mode_reset_covers_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dp_rst_n |-> !mode_rst_n)
  else $error("mode machine running while the chain is in datapath reset");

  a_reset_mode_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mode_rst_n |=> mode == MODE_DISABLED)
  else $error("receiver mode left DISABLED inside the datapath reset");

  // One switch moves the sample flag, the apply strobe and the mode together
  a_switch_atomic :
  assert property (@(posedge i_clk) disable iff (!mode_rst_n)
      i_sw_mark |=> i_sw_apply ##1 (mode == ($past(
      i_enable
  ) ? MODE_ACQUIRE : MODE_DISABLED)))
  else $error("switch apply or mode change not on the cycles after the mark");

  a_no_lone_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_sw_apply |-> $past(
      i_sw_mark
  ))
  else $error("switch applied without its mark");

  // The delayed mark stays with the slot that the derotator delivers
  tstamp_t     eph_t_d_r    [DEROT_LATENCY];
  int unsigned eph_t_filled;

  always_ff @(posedge i_clk) begin
    eph_t_d_r[0] <= eph_eslot.slot.t;
    for (int stage = 1; stage < DEROT_LATENCY; stage++) eph_t_d_r[stage] <= eph_t_d_r[stage-1];
    if (!i_rst_n) begin
      eph_t_filled <= 0;
    end else if (eph_t_filled < DEROT_LATENCY) begin
      eph_t_filled <= eph_t_filled + 1;
    end
  end

  a_stale_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eph_t_filled == DEROT_LATENCY |-> derot_eslot.slot.t == eph_t_d_r[DEROT_LATENCY-1])
  else $error("ephemeris mark out of step with the derotated slot");

  a_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_frame.commit, o_frame.cut, o_eq.valid}
  ))
  else $error("unknown frame or symbol strobe to the selector");
`endif

endmodule
