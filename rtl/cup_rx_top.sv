// OFDM downlink receiver from raw samples to per-subcarrier LLRs.
module cup_rx_top
  import cup_pkg::*;
#(
    // Time-base scaling; simulations of the PPS loop use a shortened second
    parameter int unsigned PPS_PERIOD = 400_000_000,
    parameter int unsigned ACQ_WINDOW = 50_000,
    parameter int unsigned KP_SHIFT   = 24,
    parameter int unsigned KI_SHIFT   = 30,
    parameter int unsigned FREQ_SHIFT = 20
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_pps,
    // SAMPLE INPUT
    input  logic        i_rx_tvalid,
    input  logic [31:0] i_rx_tdata,
    // LLR OUTPUT
    output logic        o_llr_tvalid,
    input  logic        i_llr_tready,
    output logic [47:0] o_llr_tdata,
    output logic        o_llr_tlast,
    output logic [31:0] o_llr_tuser,
    // APB
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [15:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic        o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pslverr,
    output logic        o_irq,
    // EQUALIZED-SYMBOL TRACE
    output logic        o_obs_valid,
    output logic [31:0] o_obs_data,
    output logic [11:0] o_obs_bin,
    output logic [23:0] o_obs_tag
);

  // CONTROL
  logic                  ctrl_enable;
  logic                  ctrl_dp_reset;
  logic                  ctrl_acq_bypass;
  logic                  ctrl_accept;
  logic                  dp_rst_n_r;
  logic                  dp_rst_n;
  logic                  switch_rst_n;
  mode_e                 mode;
  logic                  mode_event;
  logic                  anchor;
  frame_cfg_tab_t        frame_cfg;

  // TIME BASE
  tstamp_t               t_now;
  tb_status_t            tb_status;
  logic                  tb_ev_pps_missing;
  logic                  tb_ev_pps_outlier;
  logic                  tb_ev_epoch_loaded;
  logic                  tb_load_ahead;
  tstamp_t               tb_load_t;
  tstamp_t               tb_epoch;
  logic                  tb_epoch_load;
  logic           [15:0] tb_kp;
  logic           [15:0] tb_ki;
  logic           [15:0] tb_pps_window;
  logic           [ 3:0] tb_good_edges;

  // FRONT END
  slot_t                 slot;
  count_t                in_gap_count;
  count_t                in_drop_count;
  count_t                in_fullscale_count;
  eph_seg_t              eph_seg;
  logic                  eph_arm;
  logic                  eph_cancel;
  eslot_t                eph_eslot;
  logic                  eph_active_valid;
  logic                  eph_pending_armed;
  logic                  eph_ev_rejected;
  logic                  eph_ev_activated;
  logic                  eph_ev_expired;
  logic                  phase_load;
  logic           [47:0] phase_value;
  eslot_t                derot_eslot;
  count_t                derot_sat_count;
  tstamp_t               tx_epoch;
  txs_t                  txs;
  logic                  commit;
  logic                  commit_gen;
  tstamp_t               commit_t;
  tstamp_t               preamble_t;
  count_t                rs_skip_count;
  count_t                rs_omit_count;
  count_t                rs_anchor_count;
  count_t                rs_window_error_count;

  // BACK END
  finv_t                 finv;
  fbin_t                 fft_bin;
  count_t                fft_sat_count;
  count_t                fft_discard_count;
  logic                  coef_we;
  logic           [ 9:0] coef_addr;
  logic           [15:0] coef_wdata;
  eqin_t                 eq_in;
  disc_t                 disc;
  logic                  comb_init;
  logic                  comb_valid;
  count_t                ch_overrun_count;
  llrbin_t               llr_bin;
  obs_t                  obs;
  count_t                llr_drop_count;
  count_t                llr_symbol_count;

  // ACQUISITION, LOOPS AND SWITCHES
  acq_cfg_t              acq_cfg;
  acq_result_t           acq_result;
  acq_status_t           acq_status;
  loop_cfg_t             loop_cfg;
  loop_corr_t            loop_corr;
  loop_status_t          loop_status;
  logic                  loop_acq_applied;
  logic                  loop_lol;
  logic           [15:0] holdover_timeout;
  sw_cfg_t               sw_cfg;
  sw_cmd_t               sw_cmd;
  sw_status_t            sw_status;
  sw_apply_t             sw_apply;
  // SW_APPLIED is raised from the mark, a cycle ahead of the switch's own pulse
  /* verilator lint_off UNUSEDSIGNAL */
  sw_ev_t                sw_ev;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  sw_mark;
  logic           [ 1:0] sw_mark_index;
  logic signed    [31:0] tb_outlier_error;
  logic                  sw_load;
  eph_seg_t              sw_seg;

  // DELAY PROFILE
  prof_in_t              prof_in;
  prof_result_t          prof_result;
  tl_state_t             tl_state;
  logic           [15:0] prof_threshold;
  // The event data words carry frame and symbol only
  /* verilator lint_off UNUSEDSIGNAL */
  sym_tag_t              llr_drop_tag;
  sym_tag_t              ch_overrun_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  ev_vec_t               events;
  count_t                llr_drop_count_r;
  count_t                ch_overrun_count_r;
  logic                  ev_llr_drop;
  logic                  ev_ch_overrun;

  // DATAPATH RESET
  // The chain leaves reset one cycle after the block does. The block reset
  // also acts on it directly, so that the chain is reset from the first edge
  // of a block reset, whatever the register holds at power-up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= !ctrl_dp_reset;
    end
  end

  assign dp_rst_n = dp_rst_n_r && i_rst_n;

  // The mode machine enters the reset one cycle ahead of the chain, so that
  // ENABLE written together with DP_RESET never moves the mode and the reset
  // raises no mode event. It leaves the reset with the chain.
  assign switch_rst_n = dp_rst_n && !ctrl_dp_reset;

  // REGISTER FILE
  cup_regs u_regs (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_apb_psel             (i_apb_psel),
      .i_apb_penable          (i_apb_penable),
      .i_apb_pwrite           (i_apb_pwrite),
      .i_apb_paddr            (i_apb_paddr),
      .i_apb_pwdata           (i_apb_pwdata),
      .i_apb_pstrb            (i_apb_pstrb),
      .i_apb_pprot            (i_apb_pprot),
      .o_apb_pready           (o_apb_pready),
      .o_apb_prdata           (o_apb_prdata),
      .o_apb_pslverr          (o_apb_pslverr),
      .o_irq                  (o_irq),
      .o_enable               (ctrl_enable),
      .o_dp_reset             (ctrl_dp_reset),
      .o_acq_bypass           (ctrl_acq_bypass),
      .o_accept               (ctrl_accept),
      .i_t                    (t_now),
      .i_tb_status            (tb_status),
      .i_tb_ev_pps_missing    (tb_ev_pps_missing),
      .i_tb_ev_pps_outlier    (tb_ev_pps_outlier),
      .i_tb_ev_epoch_loaded   (tb_ev_epoch_loaded),
      .o_tb_epoch             (tb_epoch),
      .o_tb_epoch_load        (tb_epoch_load),
      .o_tb_kp                (tb_kp),
      .o_tb_ki                (tb_ki),
      .o_tb_pps_window        (tb_pps_window),
      .o_tb_good_edges        (tb_good_edges),
      .i_in_gap_count         (in_gap_count),
      .i_in_drop_count        (in_drop_count),
      .i_in_fullscale_count   (in_fullscale_count),
      .o_eph_seg              (eph_seg),
      .o_eph_arm              (eph_arm),
      .o_eph_cancel           (eph_cancel),
      .i_eph_active_valid     (eph_active_valid),
      .i_eph_pending_armed    (eph_pending_armed),
      .i_eph_ev_rejected      (eph_ev_rejected),
      .i_eph_ev_activated     (eph_ev_activated),
      .i_eph_ev_expired       (eph_ev_expired),
      .o_phase_load           (phase_load),
      .o_phase_value          (phase_value),
      .i_derot_sat_count      (derot_sat_count),
      .o_tx_epoch             (tx_epoch),
      .i_commit               (commit),
      .i_commit_gen           (commit_gen),
      .i_commit_t             (commit_t),
      .i_preamble_t           (preamble_t),
      .i_rs_skip_count        (rs_skip_count),
      .i_rs_omit_count        (rs_omit_count),
      .i_rs_anchor_count      (rs_anchor_count),
      .i_rs_window_error_count(rs_window_error_count),
      .o_frame_cfg            (frame_cfg),
      .i_fft_sat_count        (fft_sat_count),
      .i_fft_discard_count    (fft_discard_count),
      .o_coef_we              (coef_we),
      .o_coef_addr            (coef_addr),
      .o_coef_wdata           (coef_wdata),
      .i_disc                 (disc),
      .i_comb_valid           (comb_valid),
      .i_ch_overrun_count     (ch_overrun_count),
      .i_llr_drop_count       (llr_drop_count),
      .i_llr_symbol_count     (llr_symbol_count),
      .i_mode                 (mode),
      .i_ev_mode              (mode_event),
      .o_acq_cfg              (acq_cfg),
      .i_acq_status           (acq_status),
      .i_prof                 (prof_result),
      .o_prof_threshold       (prof_threshold),
      .o_loop_cfg             (loop_cfg),
      .i_loop_status          (loop_status),
      .o_holdover_timeout     (holdover_timeout),
      .o_sw_cfg               (sw_cfg),
      .o_sw_cmd               (sw_cmd),
      .i_sw_status            (sw_status),
      .i_sw_apply             (sw_apply),
      .i_events               (events),
      .i_obs                  (obs),
      .i_fcw_ephem            (derot_eslot.fcw)
  );

  // SWITCH CONTROLLER AND RECEIVER MODE
  cup_switch u_switch (
      .i_clk             (i_clk),
      .i_rst_n           (switch_rst_n),
      .i_enable          (ctrl_enable),
      .i_acq_bypass      (ctrl_acq_bypass),
      .i_comb_init       (comb_init),
      .i_t               (t_now),
      .i_load_ahead      (tb_load_ahead),
      .i_load_t          (tb_load_t),
      .i_cfg             (sw_cfg),
      .i_eph_seg         (eph_seg),
      .i_cmd             (sw_cmd),
      .i_acq             (acq_result),
      .i_acq_applied     (loop_acq_applied),
      .i_lol             (loop_lol),
      .i_frame_start     (commit),
      .i_holdover_timeout(holdover_timeout),
      .o_mode            (mode),
      .o_anchor          (anchor),
      .o_ev_mode         (mode_event),
      .o_mark            (sw_mark),
      .o_mark_index      (sw_mark_index),
      .o_sw_load         (sw_load),
      .o_sw_seg          (sw_seg),
      .o_apply           (sw_apply),
      .o_status          (sw_status),
      .o_ev              (sw_ev)
  );

  // TIME BASE
  cup_timebase #(
      .PPS_PERIOD(PPS_PERIOD),
      .ACQ_WINDOW(ACQ_WINDOW),
      .KP_SHIFT  (KP_SHIFT),
      .KI_SHIFT  (KI_SHIFT),
      .FREQ_SHIFT(FREQ_SHIFT)
  ) u_timebase (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pps             (i_pps),
      .i_epoch           (tb_epoch),
      .i_epoch_load      (tb_epoch_load),
      .i_kp              (tb_kp),
      .i_ki              (tb_ki),
      .i_pps_window      (tb_pps_window),
      .i_good_edges      (tb_good_edges),
      .o_t               (t_now),
      .o_status          (tb_status),
      .o_ev_pps_missing  (tb_ev_pps_missing),
      .o_ev_pps_outlier  (tb_ev_pps_outlier),
      .o_ev_outlier_error(tb_outlier_error),
      .o_ev_epoch_loaded (tb_ev_epoch_loaded),
      .o_load_ahead      (tb_load_ahead),
      .o_load_t          (tb_load_t)
  );

  // INGEST
  cup_ingest u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rx_tvalid      (i_rx_tvalid),
      .i_rx_tdata       (i_rx_tdata),
      .i_t              (t_now),
      .i_accept         (ctrl_accept),
      .i_sw_mark        (sw_mark),
      .o_slot           (slot),
      .o_gap_count      (in_gap_count),
      .o_drop_count     (in_drop_count),
      .o_fullscale_count(in_fullscale_count)
  );

  // EPHEMERIS PREDICTOR
  cup_ephem u_ephem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot         (slot),
      .i_seg          (eph_seg),
      .i_arm          (eph_arm),
      .i_cancel       (eph_cancel),
      .i_sw_apply     (slot.sw),
      .i_sw_load      (sw_load),
      .i_sw_seg       (sw_seg),
      .o_eslot        (eph_eslot),
      .o_active_valid (eph_active_valid),
      .o_pending_armed(eph_pending_armed),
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
      .i_phase_load (phase_load),
      .i_phase_value(phase_value),
      .o_eslot      (derot_eslot),
      .o_sat_count  (derot_sat_count)
  );

  // RESAMPLER
  cup_resamp u_resamp (
      .i_clk               (i_clk),
      .i_rst_n             (dp_rst_n),
      .i_eslot             (derot_eslot),
      .i_tx_epoch          (tx_epoch),
      .i_loop              (loop_corr),
      .i_sw_apply          (sw_apply.apply),
      .i_anchor            (anchor),
      .i_frame_cfg         (frame_cfg),
      .o_txs               (txs),
      .o_commit            (commit),
      .o_commit_gen        (commit_gen),
      .o_commit_t          (commit_t),
      .o_preamble_t        (preamble_t),
      .o_skip_count        (rs_skip_count),
      .o_omit_count        (rs_omit_count),
      .o_anchor_count      (rs_anchor_count),
      .o_window_error_count(rs_window_error_count)
  );

  // FRAME COMMIT
  // A re-anchor inside the open frame also pulses the commit. The profile and
  // the loops take only a commit whose sample lies in a newer frame (modulo
  // 2^16, half range), because a re-anchor must neither close the open frame
  // nor move its delay reference. Outside TRACK every commit counts, because
  // acquisition, a switch or an epoch load while disabled may restart the
  // numbering, and no profile or first step is taken there.
  logic frame_commit;
  logic open_frame_valid_r;
  logic [FRAME_W-1:0] open_frame_r;
  logic [FRAME_W-1:0] frame_ahead;

  assign frame_ahead = txs.tag.frame - open_frame_r;
  assign frame_commit = commit &&
      (!open_frame_valid_r || (frame_ahead != '0 && !frame_ahead[FRAME_W-1]));

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n || sw_apply.apply || (mode != MODE_TRACK)) begin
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
      .i_frame_cfg    (frame_cfg),
      .o_bin          (fft_bin),
      .o_sat_count    (fft_sat_count),
      .o_discard_count(fft_discard_count)
  );

  // CHANNEL ESTIMATION
  cup_chest u_chest (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_coef_rst_n   (i_rst_n),
      .i_bin          (fft_bin),
      .i_frame_cfg    (frame_cfg),
      .i_mode         (mode),
      .i_coef_we      (coef_we),
      .i_coef_addr    (coef_addr),
      .i_coef_wdata   (coef_wdata),
      .o_eq           (eq_in),
      .o_finv         (finv),
      .o_disc         (disc),
      .o_comb_init    (comb_init),
      .o_comb_valid   (comb_valid),
      .o_overrun_count(ch_overrun_count),
      .o_overrun_tag  (ch_overrun_tag),
      .o_prof         (prof_in)
  );

  // ACQUISITION
  cup_acq u_acq (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_eslot     (derot_eslot),
      .i_preamble_t(preamble_t),
      .i_bin       (fft_bin),
      .i_finv      (finv),
      .i_frame_cfg (frame_cfg),
      .i_mode      (mode),
      .i_abort     (sw_apply.apply),
      .i_cfg       (acq_cfg),
      .o_result    (acq_result),
      .o_status    (acq_status)
  );

  // TRACKING LOOPS
  cup_loops u_loops (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_disc       (disc),
      .i_mode       (mode),
      .i_acq        (acq_result),
      .i_sw_reset   (sw_apply.apply),
      .i_commit     (frame_commit),
      .i_cfg        (loop_cfg),
      .i_prof       (prof_result),
      .o_corr       (loop_corr),
      .o_acq_applied(loop_acq_applied),
      .o_lol        (loop_lol),
      .o_status     (loop_status),
      .o_tl         (tl_state)
  );

  // DELAY PROFILE
  cup_profile u_profile (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_prof      (prof_in),
      .i_frame_cfg (frame_cfg),
      .i_comb_valid(comb_valid),
      .i_threshold (prof_threshold),
      .i_txs       (txs),
      .i_commit    (frame_commit),
      .i_loop      (loop_corr),
      .i_tl        (tl_state),
      .o_result    (prof_result)
  );

  // EQUALIZER AND DEMAPPER
  cup_eq u_eq (
      .i_clk      (i_clk),
      .i_rst_n    (dp_rst_n),
      .i_eq       (eq_in),
      .i_frame_cfg(frame_cfg),
      .o_llr      (llr_bin),
      .o_obs      (obs)
  );

  // LLR OUTPUT
  cup_llr_out u_llr_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dp_rst_n    (dp_rst_n),
      .i_llr         (llr_bin),
      .o_tvalid      (o_llr_tvalid),
      .i_tready      (i_llr_tready),
      .o_tdata       (o_llr_tdata),
      .o_tlast       (o_llr_tlast),
      .o_tuser       (o_llr_tuser),
      .o_drop_count  (llr_drop_count),
      .o_drop_tag    (llr_drop_tag),
      .o_symbol_count(llr_symbol_count)
  );

  // EVENT SOURCES
  // Counter-driven events fire on a change to a non-zero value, so a counter
  // cleared by the datapath reset raises nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_drop_count_r   <= '0;
      ch_overrun_count_r <= '0;
    end else begin
      llr_drop_count_r   <= llr_drop_count;
      ch_overrun_count_r <= ch_overrun_count;
    end
  end

  assign ev_llr_drop   = (llr_drop_count != llr_drop_count_r) && (llr_drop_count != '0);
  assign ev_ch_overrun = (ch_overrun_count != ch_overrun_count_r) && (ch_overrun_count != '0);

  always_comb begin
    events = '0;
    events.raise[EV_MODE_CHANGE] = mode_event;
    events.data[EV_MODE_CHANGE] = 32'(mode);
    events.raise[EV_PPS_MISSING] = tb_ev_pps_missing;
    events.data[EV_PPS_MISSING] = tb_status.missing_count;
    events.raise[EV_PPS_OUTLIER] = tb_ev_pps_outlier;
    events.data[EV_PPS_OUTLIER] = tb_outlier_error;
    events.raise[EV_EPOCH_LOADED] = tb_ev_epoch_loaded;
    events.raise[EV_SEG_ACTIVATED] = eph_ev_activated;
    events.raise[EV_SEG_REJECTED] = eph_ev_rejected;
    events.raise[EV_SEG_EXPIRED] = eph_ev_expired;
    events.raise[EV_SEG_DISCARDED] = sw_ev.discarded;
    events.data[EV_SEG_DISCARDED] = 32'(sw_ev.discard_mask);
    // Raised with the mark, so the event carries T of the applied sample itself
    events.raise[EV_SW_APPLIED] = sw_mark;
    events.data[EV_SW_APPLIED] = 32'(sw_mark_index);
    events.raise[EV_SW_REJECTED] = sw_ev.rejected;
    events.data[EV_SW_REJECTED] = 32'({sw_ev.reject_mask, 1'b0, sw_ev.reject_reason});
    events.raise[EV_SW_CANCELLED] = sw_ev.cancelled;
    events.data[EV_SW_CANCELLED] = 32'(sw_ev.cancel_mask);
    events.raise[EV_ACQ_DONE] = acq_result.valid && acq_result.ok;
    events.data[EV_ACQ_DONE] = 32'(acq_result.timing >>> (DELAY_FRAC_W - T_FRAC_W));
    events.raise[EV_ACQ_FAIL] = acq_result.valid && !acq_result.ok;
    events.data[EV_ACQ_FAIL] = 32'(acq_result.frame);
    events.raise[EV_LOCK_LOST] = sw_ev.lock_lost;
    events.data[EV_LOCK_LOST] = 32'(txs.tag.frame);
    events.raise[EV_HOLDOVER_TIMEOUT] = sw_ev.holdover_timeout;
    events.data[EV_HOLDOVER_TIMEOUT] = 32'(txs.tag.frame);
    events.raise[EV_LLR_DROP] = ev_llr_drop;
    events.data[EV_LLR_DROP] = 32'({llr_drop_tag.frame, llr_drop_tag.symbol});
    events.raise[EV_CHEST_OVERRUN] = ev_ch_overrun;
    events.data[EV_CHEST_OVERRUN] = 32'({ch_overrun_tag.frame, ch_overrun_tag.symbol});
  end

  // TRACE PORT
  assign o_obs_valid = obs.valid;
  assign o_obs_data  = obs.data;
  assign o_obs_bin   = obs.bin;
  assign o_obs_tag   = obs.tag;

  // ASSERTIONS
`ifndef SYNTHESIS
  // No port presents or accepts a transfer once the block reset is seen
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_llr_tvalid && !o_apb_pready && !o_irq)
  else $error("transfer offered while the block is in reset");

  a_llr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_tvalid && !i_llr_tready |=> o_llr_tvalid && $stable(
      o_llr_tdata
  ) && $stable(
      o_llr_tlast
  ) && $stable(
      o_llr_tuser
  ))
  else $error("LLR beat changed before it was taken");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_llr_tvalid, o_apb_pready, o_irq, o_obs_valid}
  ))
  else $error("unknown control output");

  // A packet is open at the LLR port from its first offered beat to its last taken beat
  logic llr_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_open_r <= 1'b0;
    end else if (o_llr_tvalid) begin
      llr_open_r <= !(i_llr_tready && o_llr_tlast);
    end
  end

  // Datapath reset: only an open packet may go on
  a_dp_reset_no_new_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dp_rst_n && o_llr_tvalid |-> llr_open_r)
  else $error("LLR packet started during the datapath reset");

  a_dp_reset_no_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dp_rst_n |-> !slot.valid)
  else $error("input sample taken into the chain during the datapath reset");

  a_dp_reset_sw_cmd_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dp_rst_n && i_apb_psel && i_apb_penable && i_apb_pwrite && o_apb_pready
      && ({i_apb_paddr[15:2], 2'b00} == cup_reg_pkg::ADDR_SW_CMD) |-> o_apb_pslverr)
  else $error("SW_CMD write accepted during the datapath reset");
`endif

endmodule
