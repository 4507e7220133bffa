// Register window of one receive chain.
module cup_regs_window
  import cup_pkg::*;
  import cup_reg_pkg::*;
#(
    parameter int unsigned CHAIN = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // register access, already decoded to this window
    input  logic                          i_wr_en,
    input  reg_addr_t                     i_wr_addr,
    input  reg_data_t                     i_wr_data,
    input  reg_data_t                     i_wr_mask,
    input  logic                          i_rd_en,
    input  reg_addr_t                     i_rd_addr,
    output reg_data_t                     o_rd_data,
    output logic                          o_pending,
    // chain control
    output logic                          o_enable,
    output logic                          o_dp_reset,
    output logic                          o_acq_bypass,
    output logic                          o_accept,
    output logic                          o_dp_active,
    // common sources
    input  logic                          i_tb_locked,
    input  logic                          i_tb_pps_missing,
    input  logic                          i_tb_holdover,
    input  chain_t                        i_serving,
    input  logic           [EV_CODES-1:0] i_ev_raise,
    input  logic                          i_evq_not_empty,
    input  logic                          i_evq_level,
    input  logic                          i_evq_overflow,
    input  obs_t                          i_obs,
    // ingest
    input  count_t                        i_in_gap_count,
    input  count_t                        i_in_drop_count,
    input  count_t                        i_in_fullscale_count,
    // ephemeris
    output eph_seg_t                      o_eph_seg,
    output logic                          o_eph_arm,
    output logic                          o_eph_cancel,
    input  logic                          i_eph_active_valid,
    input  logic                          i_eph_pending_armed,
    // derotator
    output logic                          o_phase_load,
    output logic           [ PHASE_W-1:0] o_phase_value,
    input  count_t                        i_derot_sat_count,
    // resampler
    output tstamp_t                       o_tx_epoch,
    input  logic                          i_commit,
    input  logic                          i_commit_gen,
    input  tstamp_t                       i_preamble_t,
    input  tstamp_t                       i_commit_t,
    input  count_t                        i_rs_skip_count,
    input  count_t                        i_rs_omit_count,
    input  count_t                        i_rs_anchor_count,
    input  count_t                        i_rs_window_error_count,
    output frame_cfg_tab_t                o_frame_cfg,
    // FFT
    input  count_t                        i_fft_sat_count,
    input  count_t                        i_fft_discard_count,
    // channel estimator
    output logic                          o_coef_we,
    output logic           [         9:0] o_coef_addr,
    output logic           [        15:0] o_coef_wdata,
    input  disc_t                         i_disc,
    input  logic                          i_comb_valid,
    input  count_t                        i_ch_overrun_count,
    // LLR output and output selection
    input  count_t                        i_llr_drop_count,
    input  count_t                        i_llr_symbol_count,
    input  count_t                        i_sel_cut_count,
    input  count_t                        i_sel_refused_count,
    input  count_t                        i_sel_passed_count,
    // receiver mode
    input  mode_e                         i_mode,
    output logic           [        15:0] o_holdover_timeout,
    // acquisition
    output acq_cfg_t                      o_acq_cfg,
    input  acq_status_t                   i_acq_status,
    // delay profile
    input  prof_result_t                  i_prof,
    output logic           [        15:0] o_prof_threshold,
    // tracking loops
    output loop_cfg_t                     o_loop_cfg,
    input  loop_status_t                  i_loop_status,
    // switch apply of this chain
    input  sw_apply_t                     i_sw_apply,
    // metrics
    input  fcw_t                          i_fcw_ephem
);

  reg_data_t core_rd_data;
  reg_data_t stat_rd_data;
  reg_data_t frame_rd_data;
  reg_data_t chain_rd_data;
  reg_data_t met_rd_data;
  logic metrics_ready;
  logic chain_off;
  logic [ERR_W-1:0] err_count_set;
  obs_t obs;

  // Banks of a window never share an address, so their read data are ORed
  assign o_rd_data = core_rd_data | stat_rd_data | frame_rd_data | chain_rd_data | met_rd_data;

  // CONTROL BANK
  cup_regs_core #(
      .CHAIN(CHAIN)
  ) u_core (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_en            (i_wr_en),
      .i_wr_addr          (i_wr_addr),
      .i_wr_data          (i_wr_data),
      .i_wr_mask          (i_wr_mask),
      .i_rd_addr          (i_rd_addr),
      .o_rd_data          (core_rd_data),
      .o_enable           (o_enable),
      .o_dp_reset         (o_dp_reset),
      .o_acq_bypass       (o_acq_bypass),
      .o_dp_active        (o_dp_active),
      .o_chain_off        (chain_off),
      .o_pending          (o_pending),
      .i_mode             (i_mode),
      .i_comb_valid       (i_comb_valid),
      .i_freq_locked      (i_loop_status.freq_locked),
      .i_timing_locked    (i_loop_status.timing_locked),
      .i_serving          (i_serving == chain_t'(CHAIN)),
      .i_tb_locked        (i_tb_locked),
      .i_tb_pps_missing   (i_tb_pps_missing),
      .i_tb_holdover      (i_tb_holdover),
      .o_eph_seg          (o_eph_seg),
      .o_eph_arm          (o_eph_arm),
      .o_eph_cancel       (o_eph_cancel),
      .i_eph_active_valid (i_eph_active_valid),
      .i_eph_pending_armed(i_eph_pending_armed),
      .o_phase_load       (o_phase_load),
      .o_phase_value      (o_phase_value),
      .o_tx_epoch         (o_tx_epoch),
      .i_epoch_apply      (i_sw_apply.apply && i_sw_apply.new_epoch),
      .i_epoch_value      (i_sw_apply.tx_epoch),
      .i_err_count_set    (err_count_set),
      .i_ev_raise         (i_ev_raise),
      .i_evq_overflow     (i_evq_overflow),
      .i_evq_not_empty    (i_evq_not_empty),
      .i_evq_level        (i_evq_level),
      .i_metrics_ready    (metrics_ready)
  );

  assign o_accept = !chain_off;

  // STATUS BANK
  cup_regs_stat u_stat (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_wr_en                (i_wr_en),
      .i_wr_addr              (i_wr_addr),
      .i_wr_data              (i_wr_data[WIENER_DATA_VALUE_W-1:0]),
      .i_wr_mask              (i_wr_mask[WIENER_DATA_VALUE_W-1:0]),
      .i_rd_en                (i_rd_en),
      .i_rd_addr              (i_rd_addr),
      .o_rd_data              (stat_rd_data),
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
      .i_sel_cut_count        (i_sel_cut_count),
      .i_sel_refused_count    (i_sel_refused_count),
      .i_sel_passed_count     (i_sel_passed_count),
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
      .i_wr_en     (i_wr_en),
      .i_wr_addr   (i_wr_addr),
      .i_wr_data   (i_wr_data),
      .i_wr_mask   (i_wr_mask),
      .i_rd_addr   (i_rd_addr),
      .o_rd_data   (frame_rd_data),
      .i_chain_off (chain_off),
      .i_commit    (i_commit),
      .i_commit_gen(i_commit_gen),
      .i_root_apply(i_sw_apply.apply && i_sw_apply.new_root),
      .i_root_value(i_sw_apply.zc_root),
      .o_frame_cfg (o_frame_cfg)
  );

  // ACQUISITION, PROFILE AND LOOPS
  cup_regs_chain u_chain (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (i_wr_en),
      .i_wr_addr         (i_wr_addr),
      .i_wr_data         (i_wr_data),
      .i_wr_mask         (i_wr_mask),
      .i_rd_en           (i_rd_en),
      .i_rd_addr         (i_rd_addr),
      .o_rd_data         (chain_rd_data),
      .o_acq_cfg         (o_acq_cfg),
      .i_acq_status      (i_acq_status),
      .o_prof_threshold  (o_prof_threshold),
      .o_loop_cfg        (o_loop_cfg),
      .i_loop_status     (i_loop_status),
      .o_holdover_timeout(o_holdover_timeout)
  );

  // PER-FRAME METRICS
  // The trace is shared, so only bins of this chain reach the EVM sums
  always_comb begin
    obs       = i_obs;
    obs.valid = i_obs.valid && (i_obs.chain == chain_t'(CHAIN));
  end

  cup_regs_met u_met (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_en         (i_rd_en),
      .i_rd_addr       (i_rd_addr),
      .o_rd_data       (met_rd_data),
      .i_chain_off     (chain_off),
      .i_commit        (i_commit),
      .i_commit_gen    (i_commit_gen),
      .i_commit_t      (i_commit_t),
      .i_fcw_ephem     (i_fcw_ephem),
      .i_freq_corr     (i_loop_status.freq_corr),
      .i_frame_cfg     (o_frame_cfg),
      .i_disc          (i_disc),
      .i_obs           (obs),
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

  a_other_chain_obs_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_obs.chain != chain_t'(CHAIN)) |-> !obs.valid)
  else $error("trace bin of another chain reached the metrics");
`endif

endmodule
