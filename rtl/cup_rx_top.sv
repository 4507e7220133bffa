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

  // Loops, acquisition and the switch table are not built yet
  localparam fcw_t FCW_LOOP_NONE = '0;
  localparam delay_t DELAY_LOOP_NONE = '0;
  localparam eph_seg_t SW_SEG_NONE = '0;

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
      .i_ev_mode              (mode_event)
  );

  // RECEIVER MODE
  cup_switch u_switch (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_enable    (ctrl_enable),
      .i_acq_bypass(ctrl_acq_bypass),
      .i_comb_init (comb_init),
      .o_mode      (mode),
      .o_anchor    (anchor),
      .o_ev_mode   (mode_event)
  );

  // TIME BASE
  cup_timebase #(
      .PPS_PERIOD(PPS_PERIOD),
      .ACQ_WINDOW(ACQ_WINDOW),
      .KP_SHIFT  (KP_SHIFT),
      .KI_SHIFT  (KI_SHIFT),
      .FREQ_SHIFT(FREQ_SHIFT)
  ) u_timebase (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pps            (i_pps),
      .i_epoch          (tb_epoch),
      .i_epoch_load     (tb_epoch_load),
      .i_kp             (tb_kp),
      .i_ki             (tb_ki),
      .i_pps_window     (tb_pps_window),
      .i_good_edges     (tb_good_edges),
      .o_t              (t_now),
      .o_status         (tb_status),
      .o_ev_pps_missing (tb_ev_pps_missing),
      .o_ev_pps_outlier (tb_ev_pps_outlier),
      .o_ev_epoch_loaded(tb_ev_epoch_loaded)
  );

  // INGEST
  cup_ingest u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rx_tvalid      (i_rx_tvalid),
      .i_rx_tdata       (i_rx_tdata),
      .i_t              (t_now),
      .i_accept         (ctrl_accept),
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
      .i_sw_apply     (1'b0),
      .i_sw_load      (1'b0),
      .i_sw_seg       (SW_SEG_NONE),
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
      .i_fcw_loop   (FCW_LOOP_NONE),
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
      .i_delay_loop        (DELAY_LOOP_NONE),
      .i_anchor            (anchor),
      .i_frame_cfg         (frame_cfg),
      .o_txs               (txs),
      .o_commit            (commit),
      .o_commit_gen        (commit_gen),
      .o_preamble_t        (preamble_t),
      .o_skip_count        (rs_skip_count),
      .o_omit_count        (rs_omit_count),
      .o_anchor_count      (rs_anchor_count),
      .o_window_error_count(rs_window_error_count)
  );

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
      .o_overrun_count(ch_overrun_count)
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
      .o_symbol_count(llr_symbol_count)
  );

  // TRACE PORT
  assign o_obs_valid = obs.valid;
  assign o_obs_data  = obs.data;
  assign o_obs_bin   = obs.bin;
  assign o_obs_tag   = obs.tag;

endmodule
