// OFDM downlink receiver from raw samples to per-subcarrier LLRs.
module cup_rx_top
  import cup_pkg::*;
#(
    // Time-base scaling; simulations of the PPS loop use a shortened second
    parameter int unsigned PPS_PERIOD = 400_000_000,
    parameter int unsigned ACQ_WINDOW = 50_000,
    parameter int unsigned KP_SHIFT   = 24,
    parameter int unsigned KI_SHIFT   = 30,
    parameter int unsigned FREQ_SHIFT = 20,
    parameter int unsigned RX_CHAINS  = 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_pps,
    // SAMPLE INPUT
    input  logic [RX_CHAINS-1:0]       i_rx_tvalid,
    input  logic [RX_CHAINS-1:0][31:0] i_rx_tdata,
    // LLR OUTPUT
    output logic                       o_llr_tvalid,
    input  logic                       i_llr_tready,
    output logic [         47:0]       o_llr_tdata,
    output logic                       o_llr_tlast,
    output logic [         31:0]       o_llr_tuser,
    // APB
    input  logic                       i_apb_psel,
    input  logic                       i_apb_penable,
    input  logic                       i_apb_pwrite,
    input  logic [         15:0]       i_apb_paddr,
    input  logic [         31:0]       i_apb_pwdata,
    input  logic [          3:0]       i_apb_pstrb,
    input  logic [          2:0]       i_apb_pprot,
    output logic                       o_apb_pready,
    output logic [         31:0]       o_apb_prdata,
    output logic                       o_apb_pslverr,
    output logic                       o_irq,
    // EQUALIZED-SYMBOL TRACE
    output logic                       o_obs_valid,
    output logic [         31:0]       o_obs_data,
    output logic [         11:0]       o_obs_bin,
    output logic [         23:0]       o_obs_tag,
    output logic                       o_obs_chain
);

  // PER-CHAIN CONTROL
  logic           [RX_CHAINS-1:0]                 ctrl_enable;
  logic           [RX_CHAINS-1:0]                 ctrl_dp_reset;
  logic           [RX_CHAINS-1:0]                 ctrl_acq_bypass;
  logic           [RX_CHAINS-1:0]                 ctrl_accept;
  logic           [RX_CHAINS-1:0]                 dp_reset_active;
  eph_seg_t       [RX_CHAINS-1:0]                 eph_seg;
  logic           [RX_CHAINS-1:0]                 eph_arm;
  logic           [RX_CHAINS-1:0]                 eph_cancel;
  logic           [RX_CHAINS-1:0]                 phase_load;
  logic           [RX_CHAINS-1:0][          47:0] phase_value;
  tstamp_t        [RX_CHAINS-1:0]                 tx_epoch;
  frame_cfg_tab_t [RX_CHAINS-1:0]                 frame_cfg;
  logic           [RX_CHAINS-1:0]                 coef_we;
  logic           [RX_CHAINS-1:0][           9:0] coef_addr;
  logic           [RX_CHAINS-1:0][          15:0] coef_wdata;
  acq_cfg_t       [RX_CHAINS-1:0]                 acq_cfg;
  logic           [RX_CHAINS-1:0][          15:0] prof_threshold;
  loop_cfg_t      [RX_CHAINS-1:0]                 loop_cfg;
  logic           [RX_CHAINS-1:0][          15:0] holdover_timeout;

  // PER-CHAIN STATUS
  count_t         [RX_CHAINS-1:0]                 in_gap_count;
  count_t         [RX_CHAINS-1:0]                 in_drop_count;
  count_t         [RX_CHAINS-1:0]                 in_fullscale_count;
  logic           [RX_CHAINS-1:0]                 eph_active_valid;
  logic           [RX_CHAINS-1:0]                 eph_pending_armed;
  count_t         [RX_CHAINS-1:0]                 derot_sat_count;
  fcw_t           [RX_CHAINS-1:0]                 fcw_ephem;
  logic           [RX_CHAINS-1:0]                 commit;
  logic           [RX_CHAINS-1:0]                 commit_gen;
  tstamp_t        [RX_CHAINS-1:0]                 commit_t;
  tstamp_t        [RX_CHAINS-1:0]                 preamble_t;
  count_t         [RX_CHAINS-1:0]                 rs_skip_count;
  count_t         [RX_CHAINS-1:0]                 rs_omit_count;
  count_t         [RX_CHAINS-1:0]                 rs_anchor_count;
  count_t         [RX_CHAINS-1:0]                 rs_window_error_count;
  count_t         [RX_CHAINS-1:0]                 fft_sat_count;
  count_t         [RX_CHAINS-1:0]                 fft_discard_count;
  disc_t          [RX_CHAINS-1:0]                 disc;
  logic           [RX_CHAINS-1:0]                 comb_valid;
  count_t         [RX_CHAINS-1:0]                 ch_overrun_count;
  acq_status_t    [RX_CHAINS-1:0]                 acq_status;
  prof_result_t   [RX_CHAINS-1:0]                 prof_result;
  loop_status_t   [RX_CHAINS-1:0]                 loop_status;
  mode_e          [RX_CHAINS-1:0]                 mode;
  logic           [RX_CHAINS-1:0]                 mode_event;

  // CHAIN OUTPUTS
  eqin_t          [RX_CHAINS-1:0]                 chain_eq;
  sel_frame_t     [RX_CHAINS-1:0]                 chain_frame;
  ev_vec_t        [RX_CHAINS-1:0]                 chain_events;

  // TIME BASE
  tstamp_t                                        t_now;
  tb_status_t                                     tb_status;
  logic                                           tb_ev_pps_missing;
  logic                                           tb_ev_pps_outlier;
  logic                                           tb_ev_epoch_loaded;
  logic signed    [         31:0]                 tb_outlier_error;
  logic                                           tb_load_ahead;
  tstamp_t                                        tb_load_t;
  tstamp_t                                        tb_load_epoch;
  tstamp_t                                        tb_epoch;
  logic                                           tb_epoch_load;
  logic           [         15:0]                 tb_kp;
  logic           [         15:0]                 tb_ki;
  logic           [         15:0]                 tb_pps_window;
  logic           [          3:0]                 tb_good_edges;

  // SWITCH TABLE
  sw_cfg_t                                        sw_cfg;
  sw_cmd_t                                        sw_cmd;
  sw_status_t                                     sw_status;
  sw_ev_t                                         sw_ev;
  eph_seg_t                                       sw_eph_seg;
  logic           [RX_CHAINS-1:0]                 sw_mark;
  // SW_APPLIED takes the table's own applied index, so the mark index is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [RX_CHAINS-1:0][SW_INDEX_W-1:0] sw_mark_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [RX_CHAINS-1:0]                 sw_load;
  eph_seg_t       [RX_CHAINS-1:0]                 sw_seg;
  sw_apply_t      [RX_CHAINS-1:0]                 sw_apply;
  handover_t                                      handover;
  logic           [RX_CHAINS-1:0]                 sw_ev_applied;
  logic           [RX_CHAINS-1:0][SW_INDEX_W-1:0] sw_ev_applied_index;

  // OUTPUT SELECTOR
  seleq_t                                         sel_eq;
  sel_status_t                                    sel_status;
  sel_ev_t        [RX_CHAINS-1:0]                 sel_ev;
  count_t         [RX_CHAINS-1:0]                 sel_cut_count;
  count_t         [RX_CHAINS-1:0]                 sel_refused_count;
  count_t         [RX_CHAINS-1:0]                 sel_passed_count;

  // EQUALIZER AND LLR OUTPUT
  llrbin_t                                        llr_bin;
  obs_t                                           obs;
  logic           [RX_CHAINS-1:0]                 llr_flush_r;
  count_t         [RX_CHAINS-1:0]                 llr_drop_count;
  count_t         [RX_CHAINS-1:0]                 llr_symbol_count;
  // The event data word carries frame and symbol only
  /* verilator lint_off UNUSEDSIGNAL */
  sym_tag_t                                       llr_drop_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  chain_t                                         llr_drop_chain;

  // EVENTS
  ev_vec_t        [RX_CHAINS-1:0]                 events;
  count_t         [RX_CHAINS-1:0]                 llr_drop_count_r;
  logic           [RX_CHAINS-1:0]                 ev_llr_drop;

  // REGISTER FILE
  cup_regs #(
      .RX_CHAINS(RX_CHAINS)
  ) u_regs (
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
      .o_acq_cfg              (acq_cfg),
      .i_acq_status           (acq_status),
      .i_prof                 (prof_result),
      .o_prof_threshold       (prof_threshold),
      .o_loop_cfg             (loop_cfg),
      .i_loop_status          (loop_status),
      .o_holdover_timeout     (holdover_timeout),
      .o_sw_cfg               (sw_cfg),
      .o_sw_eph_seg           (sw_eph_seg),
      .o_sw_cmd               (sw_cmd),
      .i_sw_status            (sw_status),
      .i_sw_apply             (sw_apply),
      .i_events               (events),
      .i_obs                  (obs),
      .i_sel_status           (sel_status),
      .i_sel_cut_count        (sel_cut_count),
      .i_sel_refused_count    (sel_refused_count),
      .i_sel_passed_count     (sel_passed_count),
      .i_fcw_ephem            (fcw_ephem)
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
      .o_load_t          (tb_load_t),
      .o_load_epoch      (tb_load_epoch)
  );

  // SWITCH TABLE
  // A chain's datapath reset clears that chain's BEAM and SATELLITE entries
  // from its first cycle in effect, as the release-1.0 table reset did.
  cup_switch #(
      .RX_CHAINS(RX_CHAINS)
  ) u_switch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_chain_clear     (dp_reset_active),
      .i_t               (t_now),
      .i_load_ahead      (tb_load_ahead),
      .i_load_t          (tb_load_t),
      .i_cfg             (sw_cfg),
      .i_eph_seg         (sw_eph_seg),
      .i_cmd             (sw_cmd),
      .o_mark            (sw_mark),
      .o_mark_index      (sw_mark_index),
      .o_sw_load         (sw_load),
      .o_sw_seg          (sw_seg),
      .o_apply           (sw_apply),
      .o_handover        (handover),
      .o_ev_applied      (sw_ev_applied),
      .o_ev_applied_index(sw_ev_applied_index),
      .o_status          (sw_status),
      .o_ev              (sw_ev)
  );

  // RECEIVE CHAINS
  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_chain
    cup_rx_chain u_chain (
        .i_clk                  (i_clk),
        .i_rst_n                (i_rst_n),
        .i_rx_tvalid            (i_rx_tvalid[c]),
        .i_rx_tdata             (i_rx_tdata[c]),
        .i_t                    (t_now),
        .i_load_epoch           (tb_load_epoch),
        .i_enable               (ctrl_enable[c]),
        .i_dp_reset             (ctrl_dp_reset[c]),
        .i_acq_bypass           (ctrl_acq_bypass[c]),
        .i_accept               (ctrl_accept[c]),
        .o_dp_reset_active      (dp_reset_active[c]),
        .o_in_gap_count         (in_gap_count[c]),
        .o_in_drop_count        (in_drop_count[c]),
        .o_in_fullscale_count   (in_fullscale_count[c]),
        .i_eph_seg              (eph_seg[c]),
        .i_eph_arm              (eph_arm[c]),
        .i_eph_cancel           (eph_cancel[c]),
        .o_eph_active_valid     (eph_active_valid[c]),
        .o_eph_pending_armed    (eph_pending_armed[c]),
        .i_phase_load           (phase_load[c]),
        .i_phase_value          (phase_value[c]),
        .o_derot_sat_count      (derot_sat_count[c]),
        .o_fcw_ephem            (fcw_ephem[c]),
        .i_tx_epoch             (tx_epoch[c]),
        .i_frame_cfg            (frame_cfg[c]),
        .o_commit               (commit[c]),
        .o_commit_gen           (commit_gen[c]),
        .o_commit_t             (commit_t[c]),
        .o_preamble_t           (preamble_t[c]),
        .o_rs_skip_count        (rs_skip_count[c]),
        .o_rs_omit_count        (rs_omit_count[c]),
        .o_rs_anchor_count      (rs_anchor_count[c]),
        .o_rs_window_error_count(rs_window_error_count[c]),
        .o_fft_sat_count        (fft_sat_count[c]),
        .o_fft_discard_count    (fft_discard_count[c]),
        .i_coef_we              (coef_we[c]),
        .i_coef_addr            (coef_addr[c]),
        .i_coef_wdata           (coef_wdata[c]),
        .o_disc                 (disc[c]),
        .o_comb_valid           (comb_valid[c]),
        .o_ch_overrun_count     (ch_overrun_count[c]),
        .i_acq_cfg              (acq_cfg[c]),
        .o_acq_status           (acq_status[c]),
        .i_prof_threshold       (prof_threshold[c]),
        .o_prof                 (prof_result[c]),
        .i_loop_cfg             (loop_cfg[c]),
        .o_loop_status          (loop_status[c]),
        .i_holdover_timeout     (holdover_timeout[c]),
        .o_mode                 (mode[c]),
        .o_ev_mode              (mode_event[c]),
        .i_sw_mark              (sw_mark[c]),
        .i_sw_load              (sw_load[c]),
        .i_sw_seg               (sw_seg[c]),
        .i_sw_apply             (sw_apply[c].apply),
        .o_eq                   (chain_eq[c]),
        .o_frame                (chain_frame[c]),
        .o_events               (chain_events[c])
    );
  end

  // OUTPUT SELECTOR
  cup_select #(
      .RX_CHAINS(RX_CHAINS)
  ) u_select (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eq           (chain_eq),
      .i_frame        (chain_frame),
      .i_mode         (mode),
      .i_handover     (handover),
      .o_eq           (sel_eq),
      .o_status       (sel_status),
      .o_ev           (sel_ev),
      .o_cut_count    (sel_cut_count),
      .o_refused_count(sel_refused_count),
      .o_passed_count (sel_passed_count)
  );

  // EQUALIZER AND DEMAPPER
  cup_eq #(
      .RX_CHAINS(RX_CHAINS)
  ) u_eq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_eq       (sel_eq),
      .i_frame_cfg(frame_cfg),
      .o_llr      (llr_bin),
      .o_obs      (obs)
  );

  // LLR OUTPUT
  // A chain's unstarted symbols are flushed while its datapath reset is in
  // effect and after any change of its mode, a disable included. The flush is
  // registered, so it reaches the FIFO in the cycle in which the chain's units
  // enter the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_flush_r <= '0;
    end else begin
      llr_flush_r <= dp_reset_active | mode_event;
    end
  end

  cup_llr_out #(
      .RX_CHAINS(RX_CHAINS)
  ) u_llr_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (llr_flush_r),
      .i_llr         (llr_bin),
      .o_tvalid      (o_llr_tvalid),
      .i_tready      (i_llr_tready),
      .o_tdata       (o_llr_tdata),
      .o_tlast       (o_llr_tlast),
      .o_tuser       (o_llr_tuser),
      .o_drop_count  (llr_drop_count),
      .o_symbol_count(llr_symbol_count),
      .o_drop_tag    (llr_drop_tag),
      .o_drop_chain  (llr_drop_chain)
  );

  // EVENTS
  // The drop event fires on a change to a non-zero count, so a count
  // cleared by a reset raises nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_drop_count_r <= '0;
    end else begin
      llr_drop_count_r <= llr_drop_count;
    end
  end

  // Chain events, SW_APPLIED, LLR_DROP and the selector's events go to the
  // element of their chain, the time base and table command results to
  // element 0. The sources are registers in their units.
  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      ev_llr_drop[c] = (llr_drop_count[c] != llr_drop_count_r[c]) && (llr_drop_count[c] != '0);
      events[c] = chain_events[c];
      // Raised with the mark, so the event carries T of the applied sample itself
      events[c].raise[EV_SW_APPLIED] = sw_ev_applied[c];
      events[c].data[EV_SW_APPLIED] = 32'(sw_ev_applied_index[c]);
      events[c].raise[EV_LLR_DROP] = ev_llr_drop[c];
      events[c].data[EV_LLR_DROP] = 32'({llr_drop_tag.frame, llr_drop_tag.symbol});
      events[c].raise[EV_FRAME_CUT] = sel_ev[c].cut;
      events[c].data[EV_FRAME_CUT] = 32'(sel_ev[c].frame);
      events[c].raise[EV_FRAME_REFUSED] = sel_ev[c].refused;
      events[c].data[EV_FRAME_REFUSED] = 32'(sel_ev[c].frame);
      events[c].raise[EV_HANDOVER_NOT_READY] = sel_ev[c].not_ready;
      events[c].data[EV_HANDOVER_NOT_READY] = 32'(sel_ev[c].mode);
    end
    events[0].raise[EV_PPS_MISSING] = tb_ev_pps_missing;
    events[0].data[EV_PPS_MISSING] = tb_status.missing_count;
    events[0].raise[EV_PPS_OUTLIER] = tb_ev_pps_outlier;
    events[0].data[EV_PPS_OUTLIER] = tb_outlier_error;
    events[0].raise[EV_EPOCH_LOADED] = tb_ev_epoch_loaded;
    events[0].raise[EV_SEG_DISCARDED] = sw_ev.discarded;
    events[0].data[EV_SEG_DISCARDED] = 32'(sw_ev.discard_mask);
    events[0].raise[EV_SW_REJECTED] = sw_ev.rejected;
    events[0].data[EV_SW_REJECTED] = 32'({sw_ev.reject_mask, sw_ev.reject_reason});
    events[0].raise[EV_SW_CANCELLED] = sw_ev.cancelled;
    events[0].data[EV_SW_CANCELLED] = 32'(sw_ev.cancel_mask);
  end

  // TRACE PORT
  assign o_obs_valid = obs.valid;
  assign o_obs_data  = obs.data;
  assign o_obs_bin   = obs.bin;
  assign o_obs_tag   = obs.tag;
  assign o_obs_chain = obs.chain;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned TUSER_CHAIN = 29;

  initial begin
    assert (RX_CHAINS >= 1 && RX_CHAINS <= MAX_CHAINS)
    else $error("RX_CHAINS is %0d, the block has 1 or 2 receive chains", RX_CHAINS);
  end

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
      {o_llr_tvalid, o_apb_pready, o_irq, o_obs_valid, o_obs_chain}
  ))
  else $error("unknown control output");

  // A packet is open at the LLR port from its first offered beat to its last
  // taken beat, and takes its chain from the first beat
  logic   llr_open_r;
  chain_t llr_open_chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_open_r       <= 1'b0;
      llr_open_chain_r <= '0;
    end else if (o_llr_tvalid) begin
      llr_open_r <= !(i_llr_tready && o_llr_tlast);
      if (!llr_open_r) begin
        llr_open_chain_r <= o_llr_tuser[TUSER_CHAIN];
      end
    end
  end

  a_packet_one_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_tvalid && llr_open_r |-> o_llr_tuser[TUSER_CHAIN] == llr_open_chain_r)
  else $error("LLR packet changed its chain before TLAST");

  // A symbol at the equalizer input is open from its first bin to its last
  // bin or its cut, and every bin in between is of the same chain
  logic   eq_open_r;
  chain_t eq_open_chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_open_r       <= 1'b0;
      eq_open_chain_r <= '0;
    end else if (sel_eq.cut) begin
      eq_open_r <= 1'b0;
    end else if (sel_eq.eq.valid) begin
      eq_open_r <= !sel_eq.eq.last;
      if (sel_eq.eq.first) begin
        eq_open_chain_r <= sel_eq.chain;
      end
    end
  end

  a_eq_chain_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_eq.eq.valid |-> 32'(sel_eq.chain) < RX_CHAINS)
  else $error("symbol of a chain that the build does not have at the equalizer");

  a_eq_one_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_eq.eq.valid && eq_open_r && !sel_eq.cut |->
      !sel_eq.eq.first && (sel_eq.chain == eq_open_chain_r))
  else $error("symbols of two chains interleaved at the equalizer input");

  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_chain_checks
    // Datapath reset: only an open packet of the chain may go on. The window
    // is the chain's registered flush, which starts with its units' reset.
    logic dp_reset_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dp_reset_r <= 1'b0;
      end else begin
        dp_reset_r <= dp_reset_active[c];
      end
    end

    a_dp_reset_no_new_packet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dp_reset_r && o_llr_tvalid && (32'(o_llr_tuser[TUSER_CHAIN]) == c) |-> llr_open_r)
    else $error("LLR packet of chain %0d started during its datapath reset", c);

    a_dp_reset_sw_cmd_refused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dp_reset_active[c] && (32'(sw_cfg.chain) == c)
        && i_apb_psel && i_apb_penable && i_apb_pwrite && o_apb_pready
        && ({i_apb_paddr[15:2], 2'b00} == cup_reg_pkg::ADDR_SW_CMD) |-> o_apb_pslverr)
    else $error("SW_CMD write for chain %0d accepted during its datapath reset", c);

    a_llr_drop_chain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev_llr_drop[c] |-> 32'(llr_drop_chain) == c)
    else $error("LLR drop counted for chain %0d but tagged with another", c);

    // Symbol order within a passed frame at the equalizer input. Only a
    // re-anchor renumbers the frames, and it comes with a reset, a mode change
    // or a cut of the chain, which restart the check.
    logic                order_valid_r;
    logic [ FRAME_W-1:0] order_frame_r;
    logic [SYMBOL_W-1:0] order_symbol_r;
    logic                symbol_start;

    assign symbol_start = sel_eq.eq.valid && sel_eq.eq.first && (32'(sel_eq.chain) == c);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || dp_reset_active[c] || mode_event[c] || sel_ev[c].cut) begin
        order_valid_r  <= 1'b0;
        order_frame_r  <= '0;
        order_symbol_r <= '0;
      end else if (symbol_start) begin
        order_valid_r  <= 1'b1;
        order_frame_r  <= sel_eq.eq.tag.frame;
        order_symbol_r <= sel_eq.eq.tag.symbol;
      end
    end

    a_symbols_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        symbol_start && order_valid_r && (sel_eq.eq.tag.frame == order_frame_r) |->
        sel_eq.eq.tag.symbol > order_symbol_r)
    else $error("symbol of chain %0d out of order within its frame", c);
  end
`endif

endmodule
