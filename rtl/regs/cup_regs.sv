// APB4 register file of the receiver.
module cup_regs
  import cup_pkg::*;
  import cup_reg_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic           [15:0] i_apb_paddr,
    input  logic           [31:0] i_apb_pwdata,
    input  logic           [ 3:0] i_apb_pstrb,
    input  logic           [ 2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic           [31:0] o_apb_prdata,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,
    // chain control
    output logic                  o_enable,
    output logic                  o_dp_reset,
    output logic                  o_acq_bypass,
    output logic                  o_accept,
    // time base
    input  tstamp_t               i_t,
    input  tb_status_t            i_tb_status,
    input  logic                  i_tb_ev_pps_missing,
    input  logic                  i_tb_ev_pps_outlier,
    input  logic                  i_tb_ev_epoch_loaded,
    output tstamp_t               o_tb_epoch,
    output logic                  o_tb_epoch_load,
    output logic           [15:0] o_tb_kp,
    output logic           [15:0] o_tb_ki,
    output logic           [15:0] o_tb_pps_window,
    output logic           [ 3:0] o_tb_good_edges,
    // ingest
    input  count_t                i_in_gap_count,
    input  count_t                i_in_drop_count,
    input  count_t                i_in_fullscale_count,
    // ephemeris
    output eph_seg_t              o_eph_seg,
    output logic                  o_eph_arm,
    output logic                  o_eph_cancel,
    input  logic                  i_eph_active_valid,
    input  logic                  i_eph_pending_armed,
    input  logic                  i_eph_ev_rejected,
    input  logic                  i_eph_ev_activated,
    input  logic                  i_eph_ev_expired,
    // derotator
    output logic                  o_phase_load,
    output logic           [47:0] o_phase_value,
    input  count_t                i_derot_sat_count,
    // resampler
    output tstamp_t               o_tx_epoch,
    input  logic                  i_commit,
    input  logic                  i_commit_gen,
    input  tstamp_t               i_preamble_t,
    input  tstamp_t               i_commit_t,
    input  count_t                i_rs_skip_count,
    input  count_t                i_rs_omit_count,
    input  count_t                i_rs_anchor_count,
    input  count_t                i_rs_window_error_count,
    output frame_cfg_tab_t        o_frame_cfg,
    // FFT
    input  count_t                i_fft_sat_count,
    input  count_t                i_fft_discard_count,
    // channel estimator
    output logic                  o_coef_we,
    output logic           [ 9:0] o_coef_addr,
    output logic           [15:0] o_coef_wdata,
    input  disc_t                 i_disc,
    input  logic                  i_comb_valid,
    input  count_t                i_ch_overrun_count,
    // LLR output
    input  count_t                i_llr_drop_count,
    input  count_t                i_llr_symbol_count,
    // receiver mode
    input  mode_e                 i_mode,
    input  logic                  i_ev_mode,
    // acquisition
    output acq_cfg_t              o_acq_cfg,
    input  acq_status_t           i_acq_status,
    // delay profile
    input  prof_result_t          i_prof,
    output logic           [15:0] o_prof_threshold,
    // tracking loops
    output loop_cfg_t             o_loop_cfg,
    input  loop_status_t          i_loop_status,
    // switch controller
    output logic           [15:0] o_holdover_timeout,
    output sw_cfg_t               o_sw_cfg,
    output sw_cmd_t               o_sw_cmd,
    input  sw_status_t            i_sw_status,
    input  sw_apply_t             i_sw_apply,
    // events and metrics
    input  ev_vec_t               i_events,
    input  obs_t                  i_obs,
    input  fcw_t                  i_fcw_ephem
);

  logic wr_en;
  reg_addr_t wr_addr;
  reg_data_t wr_data;
  reg_data_t wr_mask;
  logic rd_en;
  reg_addr_t rd_addr;
  reg_data_t rd_data;
  reg_data_t core_rd_data;
  reg_data_t stat_rd_data;
  reg_data_t frame_rd_data;
  reg_data_t chain_rd_data;
  reg_data_t evq_rd_data;
  reg_data_t met_rd_data;
  logic evq_not_empty;
  logic evq_level;
  logic evq_overflow;
  logic metrics_ready;
  logic dp_active;
  logic chain_off;
  logic [ERR_W-1:0] err_count_set;

  // APB FRONT END
  // PPROT carries no meaning here: every access is allowed
  cup_regs_apb u_apb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (i_apb_psel),
      .i_penable  (i_apb_penable),
      .i_pwrite   (i_apb_pwrite),
      .i_paddr    (i_apb_paddr),
      .i_pwdata   (i_apb_pwdata),
      .i_pstrb    (i_apb_pstrb),
      .o_pready   (o_apb_pready),
      .o_prdata   (o_apb_prdata),
      .o_pslverr  (o_apb_pslverr),
      .i_dp_active(dp_active),
      .o_wr_en    (wr_en),
      .o_wr_addr  (wr_addr),
      .o_wr_data  (wr_data),
      .o_wr_mask  (wr_mask),
      .o_rd_en    (rd_en),
      .o_rd_addr  (rd_addr),
      .i_rd_data  (rd_data)
  );

  assign rd_data = core_rd_data | stat_rd_data | frame_rd_data | chain_rd_data | evq_rd_data
      | met_rd_data;

  // CONTROL BANK
  cup_regs_core u_core (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_wr_en             (wr_en),
      .i_wr_addr           (wr_addr),
      .i_wr_data           (wr_data),
      .i_wr_mask           (wr_mask),
      .i_rd_addr           (rd_addr),
      .o_rd_data           (core_rd_data),
      .o_enable            (o_enable),
      .o_dp_reset          (o_dp_reset),
      .o_acq_bypass        (o_acq_bypass),
      .o_dp_active         (dp_active),
      .o_chain_off         (chain_off),
      .o_irq               (o_irq),
      .i_mode              (i_mode),
      .i_ev_mode           (i_ev_mode),
      .i_comb_valid        (i_comb_valid),
      .i_freq_locked       (i_loop_status.freq_locked),
      .i_timing_locked     (i_loop_status.timing_locked),
      .i_tb_locked         (i_tb_status.locked),
      .i_tb_pps_missing    (i_tb_status.pps_missing),
      .i_tb_holdover       (i_tb_status.holdover),
      .i_tb_ev_pps_missing (i_tb_ev_pps_missing),
      .i_tb_ev_pps_outlier (i_tb_ev_pps_outlier),
      .i_tb_ev_epoch_loaded(i_tb_ev_epoch_loaded),
      .o_tb_epoch          (o_tb_epoch),
      .o_tb_epoch_load     (o_tb_epoch_load),
      .o_tb_kp             (o_tb_kp),
      .o_tb_ki             (o_tb_ki),
      .o_tb_pps_window     (o_tb_pps_window),
      .o_tb_good_edges     (o_tb_good_edges),
      .o_eph_seg           (o_eph_seg),
      .o_eph_arm           (o_eph_arm),
      .o_eph_cancel        (o_eph_cancel),
      .i_eph_active_valid  (i_eph_active_valid),
      .i_eph_pending_armed (i_eph_pending_armed),
      .i_eph_ev_rejected   (i_eph_ev_rejected),
      .i_eph_ev_activated  (i_eph_ev_activated),
      .i_eph_ev_expired    (i_eph_ev_expired),
      .o_phase_load        (o_phase_load),
      .o_phase_value       (o_phase_value),
      .o_tx_epoch          (o_tx_epoch),
      .i_epoch_apply       (i_sw_apply.apply && i_sw_apply.new_epoch),
      .i_epoch_value       (i_sw_apply.tx_epoch),
      .i_err_count_set     (err_count_set),
      .i_ev_raise          (i_events.raise),
      .i_evq_overflow      (evq_overflow),
      .i_evq_not_empty     (evq_not_empty),
      .i_evq_level         (evq_level),
      .i_metrics_ready     (metrics_ready)
  );

  assign o_accept = !chain_off;

  // STATUS BANK
  cup_regs_stat u_stat (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_wr_en                (wr_en),
      .i_wr_addr              (wr_addr),
      .i_wr_data              (wr_data[WIENER_DATA_VALUE_W-1:0]),
      .i_wr_mask              (wr_mask[WIENER_DATA_VALUE_W-1:0]),
      .i_rd_en                (rd_en),
      .i_rd_addr              (rd_addr),
      .o_rd_data              (stat_rd_data),
      .i_t                    (i_t),
      .i_tb_status            (i_tb_status),
      .i_in_gap_count         (i_in_gap_count),
      .i_in_drop_count        (i_in_drop_count),
      .i_in_fullscale_count   (i_in_fullscale_count),
      .i_derot_sat_count      (i_derot_sat_count),
      .i_rs_skip_count        (i_rs_skip_count),
      .i_rs_omit_count        (i_rs_omit_count),
      .i_rs_anchor_count      (i_rs_anchor_count),
      .i_rs_window_error_count(i_rs_window_error_count),
      .i_preamble_t           (i_preamble_t),
      .i_fft_sat_count        (i_fft_sat_count),
      .i_fft_discard_count    (i_fft_discard_count),
      .i_ch_overrun_count     (i_ch_overrun_count),
      .i_llr_drop_count       (i_llr_drop_count),
      .i_llr_symbol_count     (i_llr_symbol_count),
      .i_disc                 (i_disc),
      .o_coef_we              (o_coef_we),
      .o_coef_addr            (o_coef_addr),
      .o_coef_wdata           (o_coef_wdata),
      .o_err_count_set        (err_count_set)
  );

  // FRAME CONFIGURATION
  cup_regs_frame u_frame (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_en     (wr_en),
      .i_wr_addr   (wr_addr),
      .i_wr_data   (wr_data),
      .i_wr_mask   (wr_mask),
      .i_rd_addr   (rd_addr),
      .o_rd_data   (frame_rd_data),
      .i_chain_off (chain_off),
      .i_commit    (i_commit),
      .i_commit_gen(i_commit_gen),
      .i_root_apply(i_sw_apply.apply && i_sw_apply.new_root),
      .i_root_value(i_sw_apply.zc_root),
      .o_frame_cfg (o_frame_cfg)
  );

  // ACQUISITION, LOOPS AND SWITCH TABLE
  cup_regs_chain u_chain (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (wr_en),
      .i_wr_addr         (wr_addr),
      .i_wr_data         (wr_data),
      .i_wr_mask         (wr_mask),
      .i_rd_en           (rd_en),
      .i_rd_addr         (rd_addr),
      .o_rd_data         (chain_rd_data),
      .o_acq_cfg         (o_acq_cfg),
      .i_acq_status      (i_acq_status),
      .o_prof_threshold  (o_prof_threshold),
      .o_loop_cfg        (o_loop_cfg),
      .i_loop_status     (i_loop_status),
      .o_holdover_timeout(o_holdover_timeout),
      .o_sw_cfg          (o_sw_cfg),
      .o_sw_cmd          (o_sw_cmd),
      .i_sw_status       (i_sw_status)
  );

  // EVENT FIFO
  cup_regs_evq u_evq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (wr_en),
      .i_wr_addr      (wr_addr),
      .i_wr_data      (wr_data),
      .i_wr_mask      (wr_mask),
      .i_rd_addr      (rd_addr),
      .o_rd_data      (evq_rd_data),
      .i_t            (i_t),
      .i_events       (i_events),
      .o_not_empty    (evq_not_empty),
      .o_level_reached(evq_level),
      .o_overflow     (evq_overflow)
  );

  // PER-FRAME METRICS
  cup_regs_met u_met (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_en         (rd_en),
      .i_rd_addr       (rd_addr),
      .o_rd_data       (met_rd_data),
      .i_chain_off     (chain_off),
      .i_commit        (i_commit),
      .i_commit_gen    (i_commit_gen),
      .i_commit_t      (i_commit_t),
      .i_fcw_ephem     (i_fcw_ephem),
      .i_freq_corr     (i_loop_status.freq_corr),
      .i_frame_cfg     (o_frame_cfg),
      .i_disc          (i_disc),
      .i_obs           (i_obs),
      .i_llr_drop_count(i_llr_drop_count),
      .i_in_gap_count  (i_in_gap_count),
      .i_prof          (i_prof),
      .o_ready         (metrics_ready)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_accept_in_dp_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dp_reset |-> !o_accept)
  else $error("ingest accepting during the datapath reset");

  a_pprot_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 || |i_apb_pprot);

  a_sw_cmd_outside_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sw_cmd.arm || o_sw_cmd.cancel || o_sw_cmd.clear_all) |-> !$past(
      o_dp_reset
  ))
  else $error("switch command issued into the datapath reset");
`endif

endmodule
