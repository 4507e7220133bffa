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
  logic           [RX_CHAINS-1:0]       ctrl_enable;
  logic           [RX_CHAINS-1:0]       ctrl_dp_reset;
  logic           [RX_CHAINS-1:0]       ctrl_acq_bypass;
  logic           [RX_CHAINS-1:0]       ctrl_accept;
  logic           [RX_CHAINS-1:0]       dp_reset_active;
  eph_seg_t       [RX_CHAINS-1:0]       eph_seg;
  logic           [RX_CHAINS-1:0]       eph_arm;
  logic           [RX_CHAINS-1:0]       eph_cancel;
  logic           [RX_CHAINS-1:0]       phase_load;
  logic           [RX_CHAINS-1:0][47:0] phase_value;
  tstamp_t        [RX_CHAINS-1:0]       tx_epoch;
  frame_cfg_tab_t [RX_CHAINS-1:0]       frame_cfg;
  logic           [RX_CHAINS-1:0]       coef_we;
  logic           [RX_CHAINS-1:0][ 9:0] coef_addr;
  logic           [RX_CHAINS-1:0][15:0] coef_wdata;
  acq_cfg_t       [RX_CHAINS-1:0]       acq_cfg;
  logic           [RX_CHAINS-1:0][15:0] prof_threshold;
  loop_cfg_t      [RX_CHAINS-1:0]       loop_cfg;
  logic           [RX_CHAINS-1:0][15:0] holdover_timeout;

  // PER-CHAIN STATUS
  count_t         [RX_CHAINS-1:0]       in_gap_count;
  count_t         [RX_CHAINS-1:0]       in_drop_count;
  count_t         [RX_CHAINS-1:0]       in_fullscale_count;
  logic           [RX_CHAINS-1:0]       eph_active_valid;
  logic           [RX_CHAINS-1:0]       eph_pending_armed;
  logic           [RX_CHAINS-1:0]       eph_ev_rejected;
  logic           [RX_CHAINS-1:0]       eph_ev_activated;
  logic           [RX_CHAINS-1:0]       eph_ev_expired;
  count_t         [RX_CHAINS-1:0]       derot_sat_count;
  fcw_t           [RX_CHAINS-1:0]       fcw_ephem;
  logic           [RX_CHAINS-1:0]       commit;
  logic           [RX_CHAINS-1:0]       commit_gen;
  tstamp_t        [RX_CHAINS-1:0]       commit_t;
  tstamp_t        [RX_CHAINS-1:0]       preamble_t;
  count_t         [RX_CHAINS-1:0]       rs_skip_count;
  count_t         [RX_CHAINS-1:0]       rs_omit_count;
  count_t         [RX_CHAINS-1:0]       rs_anchor_count;
  count_t         [RX_CHAINS-1:0]       rs_window_error_count;
  count_t         [RX_CHAINS-1:0]       fft_sat_count;
  count_t         [RX_CHAINS-1:0]       fft_discard_count;
  disc_t          [RX_CHAINS-1:0]       disc;
  logic           [RX_CHAINS-1:0]       comb_valid;
  count_t         [RX_CHAINS-1:0]       ch_overrun_count;
  acq_status_t    [RX_CHAINS-1:0]       acq_status;
  prof_result_t   [RX_CHAINS-1:0]       prof_result;
  loop_status_t   [RX_CHAINS-1:0]       loop_status;
  mode_e          [RX_CHAINS-1:0]       mode;
  logic           [RX_CHAINS-1:0]       mode_event;

  // CHAIN OUTPUTS
  eqin_t          [RX_CHAINS-1:0]       chain_eq;
  sel_frame_t     [RX_CHAINS-1:0]       chain_frame;
  ev_vec_t        [RX_CHAINS-1:0]       chain_events;

  // TIME BASE
  tstamp_t                              t_now;
  tb_status_t                           tb_status;
  logic                                 tb_ev_pps_missing;
  logic                                 tb_ev_pps_outlier;
  logic                                 tb_ev_epoch_loaded;
  logic signed    [         31:0]       tb_outlier_error;
  logic                                 tb_load_ahead;
  tstamp_t                              tb_load_t;
  tstamp_t                              tb_epoch;
  logic                                 tb_epoch_load;
  logic           [         15:0]       tb_kp;
  logic           [         15:0]       tb_ki;
  logic           [         15:0]       tb_pps_window;
  logic           [          3:0]       tb_good_edges;

  // SWITCH TABLE
  sw_cfg_t                              sw_cfg;
  sw_cmd_t                              sw_cmd;
  sw_status_t                           sw_status;
  sw_ev_t                               sw_ev;
  logic           [RX_CHAINS-1:0]       sw_mark;
  logic           [RX_CHAINS-1:0][ 1:0] sw_mark_index;
  logic           [RX_CHAINS-1:0]       sw_load;
  eph_seg_t       [RX_CHAINS-1:0]       sw_seg;
  sw_apply_t      [RX_CHAINS-1:0]       sw_apply;
  logic                                 switch_rst_n;

  // EQUALIZER AND LLR OUTPUT
  logic                                 dp_rst_n_r;
  logic                                 dp_rst_n;
  llrbin_t                              llr_bin;
  obs_t                                 obs;
  count_t                               llr_drop_count;
  count_t                               llr_symbol_count;
  // The event data word carries frame and symbol only
  /* verilator lint_off UNUSEDSIGNAL */
  sym_tag_t                             llr_drop_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  ev_vec_t                              events;
  count_t                               llr_drop_count_r;
  logic                                 ev_llr_drop;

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
      .o_enable               (ctrl_enable[0]),
      .o_dp_reset             (ctrl_dp_reset[0]),
      .o_acq_bypass           (ctrl_acq_bypass[0]),
      .o_accept               (ctrl_accept[0]),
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
      .i_in_gap_count         (in_gap_count[0]),
      .i_in_drop_count        (in_drop_count[0]),
      .i_in_fullscale_count   (in_fullscale_count[0]),
      .o_eph_seg              (eph_seg[0]),
      .o_eph_arm              (eph_arm[0]),
      .o_eph_cancel           (eph_cancel[0]),
      .i_eph_active_valid     (eph_active_valid[0]),
      .i_eph_pending_armed    (eph_pending_armed[0]),
      .i_eph_ev_rejected      (eph_ev_rejected[0]),
      .i_eph_ev_activated     (eph_ev_activated[0]),
      .i_eph_ev_expired       (eph_ev_expired[0]),
      .o_phase_load           (phase_load[0]),
      .o_phase_value          (phase_value[0]),
      .i_derot_sat_count      (derot_sat_count[0]),
      .o_tx_epoch             (tx_epoch[0]),
      .i_commit               (commit[0]),
      .i_commit_gen           (commit_gen[0]),
      .i_commit_t             (commit_t[0]),
      .i_preamble_t           (preamble_t[0]),
      .i_rs_skip_count        (rs_skip_count[0]),
      .i_rs_omit_count        (rs_omit_count[0]),
      .i_rs_anchor_count      (rs_anchor_count[0]),
      .i_rs_window_error_count(rs_window_error_count[0]),
      .o_frame_cfg            (frame_cfg[0]),
      .i_fft_sat_count        (fft_sat_count[0]),
      .i_fft_discard_count    (fft_discard_count[0]),
      .o_coef_we              (coef_we[0]),
      .o_coef_addr            (coef_addr[0]),
      .o_coef_wdata           (coef_wdata[0]),
      .i_disc                 (disc[0]),
      .i_comb_valid           (comb_valid[0]),
      .i_ch_overrun_count     (ch_overrun_count[0]),
      .i_llr_drop_count       (llr_drop_count),
      .i_llr_symbol_count     (llr_symbol_count),
      .i_mode                 (mode[0]),
      .i_ev_mode              (mode_event[0]),
      .o_acq_cfg              (acq_cfg[0]),
      .i_acq_status           (acq_status[0]),
      .i_prof                 (prof_result[0]),
      .o_prof_threshold       (prof_threshold[0]),
      .o_loop_cfg             (loop_cfg[0]),
      .i_loop_status          (loop_status[0]),
      .o_holdover_timeout     (holdover_timeout[0]),
      .o_sw_cfg               (sw_cfg),
      .o_sw_cmd               (sw_cmd),
      .i_sw_status            (sw_status),
      .i_sw_apply             (sw_apply[0]),
      .i_events               (events),
      .i_obs                  (obs),
      .i_fcw_ephem            (fcw_ephem[0])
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

  // SWITCH TABLE
  assign switch_rst_n = i_rst_n && !dp_reset_active[0];

  cup_switch_table u_switch (
      .i_clk       (i_clk),
      .i_rst_n     (switch_rst_n),
      .i_t         (t_now),
      .i_load_ahead(tb_load_ahead),
      .i_load_t    (tb_load_t),
      .i_cfg       (sw_cfg),
      .i_eph_seg   (eph_seg[0]),
      .i_cmd       (sw_cmd),
      .o_mark      (sw_mark[0]),
      .o_mark_index(sw_mark_index[0]),
      .o_sw_load   (sw_load[0]),
      .o_sw_seg    (sw_seg[0]),
      .o_apply     (sw_apply[0]),
      .o_status    (sw_status),
      .o_ev        (sw_ev)
  );

  // RECEIVE CHAINS
  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_chain
    cup_rx_chain u_chain (
        .i_clk                  (i_clk),
        .i_rst_n                (i_rst_n),
        .i_rx_tvalid            (i_rx_tvalid[c]),
        .i_rx_tdata             (i_rx_tdata[c]),
        .i_t                    (t_now),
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
        .o_eph_ev_rejected      (eph_ev_rejected[c]),
        .o_eph_ev_activated     (eph_ev_activated[c]),
        .o_eph_ev_expired       (eph_ev_expired[c]),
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

  // EQUALIZER AND DEMAPPER
  // The release-1.0 equalizer still takes the datapath reset of chain 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
    end else begin
      dp_rst_n_r <= !ctrl_dp_reset[0];
    end
  end

  assign dp_rst_n = dp_rst_n_r && i_rst_n;

  cup_eq u_eq (
      .i_clk      (i_clk),
      .i_rst_n    (dp_rst_n),
      .i_eq       (chain_eq[0]),
      .i_frame_cfg(frame_cfg[0]),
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

  assign ev_llr_drop = (llr_drop_count != llr_drop_count_r) && (llr_drop_count != '0);

  always_comb begin
    events = chain_events[0];
    events.raise[EV_PPS_MISSING] = tb_ev_pps_missing;
    events.data[EV_PPS_MISSING] = tb_status.missing_count;
    events.raise[EV_PPS_OUTLIER] = tb_ev_pps_outlier;
    events.data[EV_PPS_OUTLIER] = tb_outlier_error;
    events.raise[EV_EPOCH_LOADED] = tb_ev_epoch_loaded;
    events.raise[EV_SEG_DISCARDED] = sw_ev.discarded;
    events.data[EV_SEG_DISCARDED] = 32'(sw_ev.discard_mask);
    // Raised with the mark, so the event carries T of the applied sample itself
    events.raise[EV_SW_APPLIED] = sw_mark[0];
    events.data[EV_SW_APPLIED] = 32'(sw_mark_index[0]);
    events.raise[EV_SW_REJECTED] = sw_ev.rejected;
    events.data[EV_SW_REJECTED] = 32'({sw_ev.reject_mask, 1'b0, sw_ev.reject_reason});
    events.raise[EV_SW_CANCELLED] = sw_ev.cancelled;
    events.data[EV_SW_CANCELLED] = 32'(sw_ev.cancel_mask);
    events.raise[EV_LLR_DROP] = ev_llr_drop;
    events.data[EV_LLR_DROP] = 32'({llr_drop_tag.frame, llr_drop_tag.symbol});
  end

  // TRACE PORT
  assign o_obs_valid = obs.valid;
  assign o_obs_data  = obs.data;
  assign o_obs_bin   = obs.bin;
  assign o_obs_tag   = obs.tag;
  assign o_obs_chain = obs.chain;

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

  a_dp_reset_sw_cmd_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dp_rst_n && i_apb_psel && i_apb_penable && i_apb_pwrite && o_apb_pready
      && ({i_apb_paddr[15:2], 2'b00} == cup_reg_pkg::ADDR_SW_CMD) |-> o_apb_pslverr)
  else $error("SW_CMD write accepted during the datapath reset");
`endif

endmodule
