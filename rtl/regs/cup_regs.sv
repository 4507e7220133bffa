// APB4 register file of the receiver, a common block and one window per chain.
module cup_regs
  import cup_pkg::*;
  import cup_reg_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // APB4
    input  logic                                 i_apb_psel,
    input  logic                                 i_apb_penable,
    input  logic                                 i_apb_pwrite,
    input  logic           [         15:0]       i_apb_paddr,
    input  logic           [         31:0]       i_apb_pwdata,
    input  logic           [          3:0]       i_apb_pstrb,
    input  logic           [          2:0]       i_apb_pprot,
    output logic                                 o_apb_pready,
    output logic           [         31:0]       o_apb_prdata,
    output logic                                 o_apb_pslverr,
    output logic                                 o_irq,
    // chain control
    output logic           [RX_CHAINS-1:0]       o_enable,
    output logic           [RX_CHAINS-1:0]       o_dp_reset,
    output logic           [RX_CHAINS-1:0]       o_acq_bypass,
    output logic           [RX_CHAINS-1:0]       o_accept,
    // time base
    input  tstamp_t                              i_t,
    input  tb_status_t                           i_tb_status,
    output tstamp_t                              o_tb_epoch,
    output logic                                 o_tb_epoch_load,
    output logic           [         15:0]       o_tb_kp,
    output logic           [         15:0]       o_tb_ki,
    output logic           [         15:0]       o_tb_pps_window,
    output logic           [          3:0]       o_tb_good_edges,
    // ingest
    input  count_t         [RX_CHAINS-1:0]       i_in_gap_count,
    input  count_t         [RX_CHAINS-1:0]       i_in_drop_count,
    input  count_t         [RX_CHAINS-1:0]       i_in_fullscale_count,
    // ephemeris
    output eph_seg_t       [RX_CHAINS-1:0]       o_eph_seg,
    output logic           [RX_CHAINS-1:0]       o_eph_arm,
    output logic           [RX_CHAINS-1:0]       o_eph_cancel,
    input  logic           [RX_CHAINS-1:0]       i_eph_active_valid,
    input  logic           [RX_CHAINS-1:0]       i_eph_pending_armed,
    // derotator
    output logic           [RX_CHAINS-1:0]       o_phase_load,
    output logic           [RX_CHAINS-1:0][47:0] o_phase_value,
    input  count_t         [RX_CHAINS-1:0]       i_derot_sat_count,
    // resampler
    output tstamp_t        [RX_CHAINS-1:0]       o_tx_epoch,
    input  logic           [RX_CHAINS-1:0]       i_commit,
    input  logic           [RX_CHAINS-1:0]       i_commit_gen,
    input  tstamp_t        [RX_CHAINS-1:0]       i_preamble_t,
    input  tstamp_t        [RX_CHAINS-1:0]       i_commit_t,
    input  count_t         [RX_CHAINS-1:0]       i_rs_skip_count,
    input  count_t         [RX_CHAINS-1:0]       i_rs_omit_count,
    input  count_t         [RX_CHAINS-1:0]       i_rs_anchor_count,
    input  count_t         [RX_CHAINS-1:0]       i_rs_window_error_count,
    output frame_cfg_tab_t [RX_CHAINS-1:0]       o_frame_cfg,
    // FFT
    input  count_t         [RX_CHAINS-1:0]       i_fft_sat_count,
    input  count_t         [RX_CHAINS-1:0]       i_fft_discard_count,
    // channel estimator
    output logic           [RX_CHAINS-1:0]       o_coef_we,
    output logic           [RX_CHAINS-1:0][ 9:0] o_coef_addr,
    output logic           [RX_CHAINS-1:0][15:0] o_coef_wdata,
    input  disc_t          [RX_CHAINS-1:0]       i_disc,
    input  logic           [RX_CHAINS-1:0]       i_comb_valid,
    input  count_t         [RX_CHAINS-1:0]       i_ch_overrun_count,
    // LLR output
    input  count_t         [RX_CHAINS-1:0]       i_llr_drop_count,
    input  count_t         [RX_CHAINS-1:0]       i_llr_symbol_count,
    // output selection
    input  sel_status_t                          i_sel_status,
    input  count_t         [RX_CHAINS-1:0]       i_sel_cut_count,
    input  count_t         [RX_CHAINS-1:0]       i_sel_refused_count,
    input  count_t         [RX_CHAINS-1:0]       i_sel_passed_count,
    // receiver mode
    input  mode_e          [RX_CHAINS-1:0]       i_mode,
    // acquisition
    output acq_cfg_t       [RX_CHAINS-1:0]       o_acq_cfg,
    input  acq_status_t    [RX_CHAINS-1:0]       i_acq_status,
    // delay profile
    input  prof_result_t   [RX_CHAINS-1:0]       i_prof,
    output logic           [RX_CHAINS-1:0][15:0] o_prof_threshold,
    // tracking loops
    output loop_cfg_t      [RX_CHAINS-1:0]       o_loop_cfg,
    input  loop_status_t   [RX_CHAINS-1:0]       i_loop_status,
    output logic           [RX_CHAINS-1:0][15:0] o_holdover_timeout,
    // switch table
    output sw_cfg_t                              o_sw_cfg,
    output sw_cmd_t                              o_sw_cmd,
    input  sw_status_t                           i_sw_status,
    output eph_seg_t                             o_sw_eph_seg,
    input  sw_apply_t      [RX_CHAINS-1:0]       i_sw_apply,
    // events and metrics
    input  ev_vec_t        [RX_CHAINS-1:0]       i_events,
    input  obs_t                                 i_obs,
    input  fcw_t           [RX_CHAINS-1:0]       i_fcw_ephem
);

  logic wr_en;
  reg_addr_t wr_addr;
  reg_data_t wr_data;
  reg_data_t wr_mask;
  logic rd_en;
  reg_addr_t rd_addr;
  reg_data_t rd_data;
  logic common_select;
  logic [RX_CHAINS-1:0] window_select;
  reg_data_t common_rd_data;
  reg_data_t [RX_CHAINS-1:0] window_rd_data;
  logic [RX_CHAINS-1:0] dp_active;
  logic [RX_CHAINS-1:0] pending;
  logic evq_not_empty;
  logic evq_level;
  logic evq_overflow;
  logic irq_r;

  // APB FRONT END
  // PPROT carries no meaning here: every access is allowed
  cup_regs_apb #(
      .RX_CHAINS(RX_CHAINS)
  ) u_apb (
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
      .i_sw_chain (o_sw_cfg.chain),
      .o_common   (common_select),
      .o_window   (window_select),
      .o_wr_en    (wr_en),
      .o_wr_addr  (wr_addr),
      .o_wr_data  (wr_data),
      .o_wr_mask  (wr_mask),
      .o_rd_en    (rd_en),
      .o_rd_addr  (rd_addr),
      .i_rd_data  (rd_data)
  );

  // Exactly one block answers a mapped address, so the gated read data are ORed
  always_comb begin
    rd_data = common_select ? common_rd_data : '0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      rd_data = rd_data | (window_select[c] ? window_rd_data[c] : '0);
    end
  end

  // COMMON BLOCK
  cup_regs_common #(
      .RX_CHAINS(RX_CHAINS)
  ) u_common (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (wr_en && common_select),
      .i_wr_addr      (wr_addr),
      .i_wr_data      (wr_data),
      .i_wr_mask      (wr_mask),
      .i_rd_en        (rd_en && common_select),
      .i_rd_addr      (rd_addr),
      .o_rd_data      (common_rd_data),
      .i_t            (i_t),
      .i_tb_status    (i_tb_status),
      .o_tb_epoch     (o_tb_epoch),
      .o_tb_epoch_load(o_tb_epoch_load),
      .o_tb_kp        (o_tb_kp),
      .o_tb_ki        (o_tb_ki),
      .o_tb_pps_window(o_tb_pps_window),
      .o_tb_good_edges(o_tb_good_edges),
      .o_sw_cfg       (o_sw_cfg),
      .o_sw_cmd       (o_sw_cmd),
      .i_sw_status    (i_sw_status),
      .i_eph_seg      (o_eph_seg),
      .o_sw_eph_seg   (o_sw_eph_seg),
      .i_sel_status   (i_sel_status),
      .i_events       (i_events),
      .o_evq_not_empty(evq_not_empty),
      .o_evq_level    (evq_level),
      .o_evq_overflow (evq_overflow)
  );

  // CHAIN WINDOWS
  // The FIFO sources of the sticky bits belong to window 0
  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_window
    cup_regs_window #(
        .CHAIN(c)
    ) u_window (
        .i_clk                  (i_clk),
        .i_rst_n                (i_rst_n),
        .i_wr_en                (wr_en && window_select[c]),
        .i_wr_addr              (wr_addr),
        .i_wr_data              (wr_data),
        .i_wr_mask              (wr_mask),
        .i_rd_en                (rd_en && window_select[c]),
        .i_rd_addr              (rd_addr),
        .o_rd_data              (window_rd_data[c]),
        .o_pending              (pending[c]),
        .o_enable               (o_enable[c]),
        .o_dp_reset             (o_dp_reset[c]),
        .o_acq_bypass           (o_acq_bypass[c]),
        .o_accept               (o_accept[c]),
        .o_dp_active            (dp_active[c]),
        .i_tb_locked            (i_tb_status.locked),
        .i_tb_pps_missing       (i_tb_status.pps_missing),
        .i_tb_holdover          (i_tb_status.holdover),
        .i_serving              (i_sel_status.serving),
        .i_ev_raise             (i_events[c].raise),
        .i_evq_not_empty        ((c == 0) && evq_not_empty),
        .i_evq_level            ((c == 0) && evq_level),
        .i_evq_overflow         ((c == 0) && evq_overflow),
        .i_obs                  (i_obs),
        .i_in_gap_count         (i_in_gap_count[c]),
        .i_in_drop_count        (i_in_drop_count[c]),
        .i_in_fullscale_count   (i_in_fullscale_count[c]),
        .o_eph_seg              (o_eph_seg[c]),
        .o_eph_arm              (o_eph_arm[c]),
        .o_eph_cancel           (o_eph_cancel[c]),
        .i_eph_active_valid     (i_eph_active_valid[c]),
        .i_eph_pending_armed    (i_eph_pending_armed[c]),
        .o_phase_load           (o_phase_load[c]),
        .o_phase_value          (o_phase_value[c]),
        .i_derot_sat_count      (i_derot_sat_count[c]),
        .o_tx_epoch             (o_tx_epoch[c]),
        .i_commit               (i_commit[c]),
        .i_commit_gen           (i_commit_gen[c]),
        .i_preamble_t           (i_preamble_t[c]),
        .i_commit_t             (i_commit_t[c]),
        .i_rs_skip_count        (i_rs_skip_count[c]),
        .i_rs_omit_count        (i_rs_omit_count[c]),
        .i_rs_anchor_count      (i_rs_anchor_count[c]),
        .i_rs_window_error_count(i_rs_window_error_count[c]),
        .o_frame_cfg            (o_frame_cfg[c]),
        .i_fft_sat_count        (i_fft_sat_count[c]),
        .i_fft_discard_count    (i_fft_discard_count[c]),
        .o_coef_we              (o_coef_we[c]),
        .o_coef_addr            (o_coef_addr[c]),
        .o_coef_wdata           (o_coef_wdata[c]),
        .i_disc                 (i_disc[c]),
        .i_comb_valid           (i_comb_valid[c]),
        .i_ch_overrun_count     (i_ch_overrun_count[c]),
        .i_llr_drop_count       (i_llr_drop_count[c]),
        .i_llr_symbol_count     (i_llr_symbol_count[c]),
        .i_sel_cut_count        (i_sel_cut_count[c]),
        .i_sel_refused_count    (i_sel_refused_count[c]),
        .i_sel_passed_count     (i_sel_passed_count[c]),
        .i_mode                 (i_mode[c]),
        .o_holdover_timeout     (o_holdover_timeout[c]),
        .o_acq_cfg              (o_acq_cfg[c]),
        .i_acq_status           (i_acq_status[c]),
        .i_prof                 (i_prof[c]),
        .o_prof_threshold       (o_prof_threshold[c]),
        .o_loop_cfg             (o_loop_cfg[c]),
        .i_loop_status          (i_loop_status[c]),
        .i_sw_apply             (i_sw_apply[c]),
        .i_fcw_ephem            (i_fcw_ephem[c])
    );
  end

  // INTERRUPT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |pending;
    end
  end

  assign o_irq = irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pprot_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 || |i_apb_pprot);

  a_one_block_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_en || wr_en) |-> $onehot0(
      {common_select, window_select}
  ))
  else $error("access selects more than one block");

  a_write_reaches_one_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> $onehot(
      {common_select, window_select}
  ))
  else $error("write reaches no block or more than one");

  a_irq_follows_windows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|pending) |=> o_irq)
  else $error("enabled status bit without interrupt");

  logic sw_chain_active;

  always_comb begin
    sw_chain_active = 1'b0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (o_sw_cfg.chain == chain_t'(c)) sw_chain_active = dp_active[c];
    end
  end

  a_sw_cmd_outside_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sw_cmd.arm || o_sw_cmd.cancel || o_sw_cmd.clear_all) |-> !$past(
      sw_chain_active
  ))
  else $error("switch command issued into the datapath reset of its chain");
`endif

endmodule
