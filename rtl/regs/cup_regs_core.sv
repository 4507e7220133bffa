// Control, status, interrupt, ephemeris, derotator and TX-epoch registers of one chain window.
module cup_regs_core
  import cup_pkg::*;
  import cup_reg_pkg::*;
#(
    parameter int unsigned CHAIN = 0  // window index; window 0 also shows the common sources
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // register access
    input  logic                     i_wr_en,
    input  reg_addr_t                i_wr_addr,
    input  reg_data_t                i_wr_data,
    input  reg_data_t                i_wr_mask,
    input  reg_addr_t                i_rd_addr,
    output reg_data_t                o_rd_data,
    // chain control
    output logic                     o_enable,
    output logic                     o_dp_reset,
    output logic                     o_acq_bypass,
    output logic                     o_dp_active,
    output logic                     o_chain_off,
    output logic                     o_pending,            // an enabled status bit is set
    // receiver mode
    input  mode_e                    i_mode,
    input  logic                     i_comb_valid,
    input  logic                     i_freq_locked,
    input  logic                     i_timing_locked,
    input  logic                     i_serving,
    // time base
    input  logic                     i_tb_locked,
    input  logic                     i_tb_pps_missing,
    input  logic                     i_tb_holdover,
    // ephemeris
    output eph_seg_t                 o_eph_seg,
    output logic                     o_eph_arm,
    output logic                     o_eph_cancel,
    input  logic                     i_eph_active_valid,
    input  logic                     i_eph_pending_armed,
    // derotator and resampler
    output logic                     o_phase_load,
    output logic      [ PHASE_W-1:0] o_phase_value,
    output tstamp_t                  o_tx_epoch,
    // switch apply
    input  logic                     i_epoch_apply,
    input  tstamp_t                  i_epoch_value,
    // counter changes from the status bank
    input  logic      [   ERR_W-1:0] i_err_count_set,
    // events, event FIFO and metrics
    input  logic      [EV_CODES-1:0] i_ev_raise,
    input  logic                     i_evq_overflow,
    input  logic                     i_evq_not_empty,
    input  logic                     i_evq_level,
    input  logic                     i_metrics_ready
);

  localparam int unsigned EPH_WORDS = 18;
  localparam int unsigned EPH_IDX_W = 5;
  localparam int unsigned PHASE_HI_W = PHASE_W - DATA_W;

  // Masked write of the fields in field_bits
  function automatic reg_data_t rw_merge(reg_data_t old_value, reg_data_t data, reg_data_t mask,
                                         reg_data_t field_bits);
    reg_data_t write_bits;
    write_bits = mask & field_bits;
    return (old_value & ~write_bits) | (data & write_bits);
  endfunction

  // WRITE DECODE
  logic wr_ctrl;
  logic wr_err_status;
  logic wr_err_enable;
  logic wr_evt_status;
  logic wr_evt_enable;
  logic wr_eph_cmd;
  logic wr_derot_cmd;
  logic wr_eph_word;
  logic [EPH_IDX_W-1:0] eph_index;
  reg_data_t wr_bits;

  assign wr_ctrl = i_wr_en && (i_wr_addr == ADDR_CTRL);
  assign wr_err_status = i_wr_en && (i_wr_addr == ADDR_ERR_STATUS);
  assign wr_err_enable = i_wr_en && (i_wr_addr == ADDR_ERR_ENABLE);
  assign wr_evt_status = i_wr_en && (i_wr_addr == ADDR_EVT_STATUS);
  assign wr_evt_enable = i_wr_en && (i_wr_addr == ADDR_EVT_ENABLE);
  assign wr_eph_cmd = i_wr_en && (i_wr_addr == ADDR_EPH_CMD);
  assign wr_derot_cmd = i_wr_en && (i_wr_addr == ADDR_DEROT_CMD);
  assign wr_eph_word   = i_wr_en && (i_wr_addr >= ADDR_EPH_START_LO)
                         && (i_wr_addr <= ADDR_EPH_DELAY3_HI);
  assign eph_index = EPH_IDX_W'((i_wr_addr - ADDR_EPH_START_LO) >> 2);
  assign wr_bits = i_wr_data & i_wr_mask;

  // CONTROL
  logic enable_r;
  logic dp_reset_r;
  logic dp_reset_d_r;
  logic acq_bypass_r;
  reg_data_t ctrl_value;

  assign ctrl_value = rw_merge(
      {
        29'd0, acq_bypass_r, dp_reset_r, enable_r
      },
      i_wr_data,
      i_wr_mask,
      field_mask(
          CTRL_ENABLE_LSB, 3)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      dp_reset_r   <= 1'b0;
      dp_reset_d_r <= 1'b0;
      acq_bypass_r <= 1'b0;
    end else begin
      dp_reset_d_r <= dp_reset_r;
      if (wr_ctrl) begin
        enable_r     <= ctrl_value[CTRL_ENABLE_LSB];
        dp_reset_r   <= ctrl_value[CTRL_DP_RESET_LSB];
        acq_bypass_r <= ctrl_value[CTRL_ACQ_BYPASS_LSB];
      end
    end
  end

  // The top registers the reset bit once more, so it acts one cycle later
  assign o_enable     = enable_r;
  assign o_dp_reset   = dp_reset_r;
  assign o_acq_bypass = acq_bypass_r;
  assign o_dp_active  = dp_reset_r || dp_reset_d_r;
  assign o_chain_off  = !enable_r || o_dp_active;

  // STICKY STATUS AND INTERRUPT
  // Bits of the time base, the switch-table commands and the event FIFO are
  // shown in window 0 only, so the other windows mask them
  localparam bit COMMON_SOURCES = (CHAIN == 0);
  localparam logic [ERR_W-1:0] ERR_COMMON = ERR_W'((1 << ERR_PPS_MISSING_BIT)
      | (1 << ERR_PPS_OUTLIER_BIT) | (1 << ERR_SW_REJECTED_BIT) | (1 << ERR_EVQ_OVERFLOW_BIT));
  localparam logic [EVT_W-1:0] EVT_COMMON = EVT_W'((1 << EVT_EPOCH_LOADED_BIT)
      | (1 << EVT_EVQ_NOT_EMPTY_BIT) | (1 << EVT_EVQ_LEVEL_BIT));
  localparam logic [ERR_W-1:0] ERR_SHOWN = COMMON_SOURCES ? '1 : ~ERR_COMMON;
  localparam logic [EVT_W-1:0] EVT_SHOWN = COMMON_SOURCES ? '1 : ~EVT_COMMON;

  logic [ERR_W-1:0] err_r;
  logic [ERR_W-1:0] err_nxt;
  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_set_r;
  logic [ERR_W-1:0] err_enable_r;
  logic [EVT_W-1:0] evt_r;
  logic [EVT_W-1:0] evt_nxt;
  logic [EVT_W-1:0] evt_set;
  logic [EVT_W-1:0] evt_set_r;
  logic [EVT_W-1:0] evt_enable_r;
  logic [ERR_W-1:0] err_clear;
  logic [EVT_W-1:0] evt_clear;
  logic [EVT_W-1:0] evt_level;
  logic [EVT_W-1:0] evt_view;

  // Event codes count from 1, the raise vector from 0
  function automatic logic raised(logic [EV_CODES-1:0] raise, logic [7:0] code);
    return raise[5'(code-8'd1)];
  endfunction

  assign err_clear = wr_err_status ? wr_bits[ERR_W-1:0] : '0;
  assign evt_clear = wr_evt_status ? wr_bits[EVT_W-1:0] : '0;

  always_comb begin
    err_set                             = '0;
    err_set[ERR_SEG_REJECTED_BIT]       = raised(i_ev_raise, EVCODE_SEG_REJECTED);
    err_set[ERR_PPS_MISSING_BIT]        = raised(i_ev_raise, EVCODE_PPS_MISSING);
    err_set[ERR_PPS_OUTLIER_BIT]        = raised(i_ev_raise, EVCODE_PPS_OUTLIER);
    err_set[ERR_SW_REJECTED_BIT]        = raised(i_ev_raise, EVCODE_SW_REJECTED);
    err_set[ERR_ACQ_FAIL_BIT]           = raised(i_ev_raise, EVCODE_ACQ_FAIL);
    err_set[ERR_LOCK_LOST_BIT]          = raised(i_ev_raise, EVCODE_LOCK_LOST);
    err_set[ERR_HOLDOVER_TIMEOUT_BIT]   = raised(i_ev_raise, EVCODE_HOLDOVER_TIMEOUT);
    err_set[ERR_EVQ_OVERFLOW_BIT]       = i_evq_overflow;
    evt_set                             = '0;
    evt_set[EVT_MODE_CHANGE_BIT]        = raised(i_ev_raise, EVCODE_MODE_CHANGE);
    evt_set[EVT_EPOCH_LOADED_BIT]       = raised(i_ev_raise, EVCODE_EPOCH_LOADED);
    evt_set[EVT_SEG_ACTIVATED_BIT]      = raised(i_ev_raise, EVCODE_SEG_ACTIVATED);
    evt_set[EVT_SEG_EXPIRED_BIT]        = raised(i_ev_raise, EVCODE_SEG_EXPIRED);
    evt_set[EVT_SW_APPLIED_BIT]         = raised(i_ev_raise, EVCODE_SW_APPLIED);
    evt_set[EVT_ACQ_DONE_BIT]           = raised(i_ev_raise, EVCODE_ACQ_DONE);
    evt_set[EVT_METRICS_READY_BIT]      = i_metrics_ready;
    evt_set[EVT_FRAME_CUT_BIT]          = raised(i_ev_raise, EVCODE_FRAME_CUT);
    evt_set[EVT_FRAME_REFUSED_BIT]      = raised(i_ev_raise, EVCODE_FRAME_REFUSED);
    evt_set[EVT_HANDOVER_NOT_READY_BIT] = raised(i_ev_raise, EVCODE_HANDOVER_NOT_READY);
  end

  // A set in the clearing cycle wins
  assign err_nxt = ((err_r & ~err_clear) | err_set_r | i_err_count_set) & ERR_SHOWN;
  assign evt_nxt = ((evt_r & ~evt_clear) | evt_set_r) & EVT_SHOWN;

  // The FIFO level bits follow the FIFO and cannot be cleared
  always_comb begin
    evt_level                        = '0;
    evt_level[EVT_EVQ_NOT_EMPTY_BIT] = i_evq_not_empty;
    evt_level[EVT_EVQ_LEVEL_BIT]     = i_evq_level;
  end

  assign evt_view = evt_r | (evt_level & EVT_SHOWN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_set_r    <= '0;
      evt_set_r    <= '0;
      err_r        <= '0;
      evt_r        <= '0;
      err_enable_r <= '0;
      evt_enable_r <= '0;
    end else begin
      err_set_r <= err_set;
      evt_set_r <= evt_set;
      err_r     <= err_nxt;
      evt_r     <= evt_nxt;
      if (wr_err_enable) begin
        err_enable_r <=
            ERR_W'(rw_merge(DATA_W'(err_enable_r), i_wr_data, i_wr_mask, field_mask(0, ERR_W)));
      end
      if (wr_evt_enable) begin
        evt_enable_r <=
            EVT_W'(rw_merge(DATA_W'(evt_enable_r), i_wr_data, i_wr_mask, field_mask(0, EVT_W)));
      end
    end
  end

  // The windows' levels are ORed and registered into the interrupt
  assign o_pending = |(err_r & err_enable_r) || |(evt_view & evt_enable_r);

  // EPHEMERIS STAGING
  logic [EPH_WORDS-1:0][DATA_W-1:0] eph_words_r;
  logic eph_arm_r;
  logic eph_cancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eph_words_r  <= '0;
      eph_arm_r    <= 1'b0;
      eph_cancel_r <= 1'b0;
    end else begin
      for (int k = 0; k < EPH_WORDS; k++) begin
        if (wr_eph_word && (eph_index == EPH_IDX_W'(k))) begin
          eph_words_r[k] <= rw_merge(eph_words_r[k], i_wr_data, i_wr_mask, '1);
        end
      end
      eph_arm_r    <= wr_eph_cmd && wr_bits[EPH_CMD_ARM_LSB] && !wr_bits[EPH_CMD_CANCEL_LSB];
      eph_cancel_r <= wr_eph_cmd && wr_bits[EPH_CMD_CANCEL_LSB];
    end
  end

  always_comb begin
    o_eph_seg.start = {eph_words_r[1], eph_words_r[0]};
    for (int k = 0; k < 4; k++) begin
      o_eph_seg.doppler[k] = {eph_words_r[3+2*k], eph_words_r[2+2*k]};
      o_eph_seg.delay[k]   = {eph_words_r[11+2*k], eph_words_r[10+2*k]};
    end
  end

  assign o_eph_arm    = eph_arm_r;
  assign o_eph_cancel = eph_cancel_r;

  // DEROTATOR PHASE
  logic [PHASE_W-1:0] phase_r;
  logic phase_load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= '0;
      phase_load_r <= 1'b0;
    end else begin
      phase_load_r <= wr_derot_cmd && wr_bits[DEROT_CMD_LOAD_PHASE_LSB];
      if (i_wr_en && (i_wr_addr == ADDR_DEROT_PHASE_LO)) begin
        phase_r[31:0] <= rw_merge(phase_r[31:0], i_wr_data, i_wr_mask, '1);
      end
      if (i_wr_en && (i_wr_addr == ADDR_DEROT_PHASE_HI)) begin
        phase_r[PHASE_W-1:32] <= PHASE_HI_W'(rw_merge(DATA_W'(phase_r[PHASE_W-1:32]), i_wr_data,
                                                      i_wr_mask, field_mask(0, PHASE_HI_W)));
      end
    end
  end

  assign o_phase_load  = phase_load_r;
  assign o_phase_value = phase_r;

  // TX EPOCH
  // A switch that carries an epoch loads the working copy while the chain runs
  tstamp_t tx_epoch_r;
  tstamp_t tx_epoch_work_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_epoch_r      <= '0;
      tx_epoch_work_r <= '0;
    end else begin
      if (i_wr_en && (i_wr_addr == ADDR_TX_EPOCH_LO)) begin
        tx_epoch_r[31:0] <= rw_merge(tx_epoch_r[31:0], i_wr_data, i_wr_mask, '1);
      end
      if (i_wr_en && (i_wr_addr == ADDR_TX_EPOCH_HI)) begin
        tx_epoch_r[63:32] <= rw_merge(tx_epoch_r[63:32], i_wr_data, i_wr_mask, '1);
      end
      if (o_chain_off) begin
        tx_epoch_work_r <= tx_epoch_r;
      end else if (i_epoch_apply) begin
        tx_epoch_work_r <= i_epoch_value;
      end
    end
  end

  assign o_tx_epoch = tx_epoch_work_r;

  // READ
  logic [EPH_IDX_W-1:0] rd_eph_index;
  assign rd_eph_index = EPH_IDX_W'((i_rd_addr - ADDR_EPH_START_LO) >> 2);

  always_comb begin
    o_rd_data = '0;
    case (i_rd_addr)
      ADDR_CTRL: begin
        o_rd_data[CTRL_ENABLE_LSB]     = enable_r;
        o_rd_data[CTRL_DP_RESET_LSB]   = dp_reset_r;
        o_rd_data[CTRL_ACQ_BYPASS_LSB] = acq_bypass_r;
      end
      ADDR_STATUS: begin
        o_rd_data[STATUS_MODE_LSB+:STATUS_MODE_W] = i_mode;
        o_rd_data[STATUS_COMB_VALID_LSB]          = i_comb_valid;
        o_rd_data[STATUS_TB_LOCKED_LSB]           = i_tb_locked;
        o_rd_data[STATUS_PPS_MISSING_LSB]         = i_tb_pps_missing;
        o_rd_data[STATUS_TB_HOLDOVER_LSB]         = i_tb_holdover;
        o_rd_data[STATUS_EPH_ACTIVE_LSB]          = i_eph_active_valid;
        o_rd_data[STATUS_EPH_PENDING_LSB]         = i_eph_pending_armed;
        o_rd_data[STATUS_DP_RESET_ACTIVE_LSB]     = o_dp_active;
        o_rd_data[STATUS_FREQ_LOCKED_LSB]         = i_freq_locked;
        o_rd_data[STATUS_TIMING_LOCKED_LSB]       = i_timing_locked;
        o_rd_data[STATUS_SERVING_LSB]             = i_serving;
      end
      ADDR_ERR_STATUS: o_rd_data = DATA_W'(err_r);
      ADDR_ERR_ENABLE: o_rd_data = DATA_W'(err_enable_r);
      ADDR_EVT_STATUS: o_rd_data = DATA_W'(evt_view);
      ADDR_EVT_ENABLE: o_rd_data = DATA_W'(evt_enable_r);
      ADDR_EPH_START_LO, ADDR_EPH_START_HI,
      ADDR_EPH_DOPPLER0_LO, ADDR_EPH_DOPPLER0_HI, ADDR_EPH_DOPPLER1_LO, ADDR_EPH_DOPPLER1_HI,
      ADDR_EPH_DOPPLER2_LO, ADDR_EPH_DOPPLER2_HI, ADDR_EPH_DOPPLER3_LO, ADDR_EPH_DOPPLER3_HI,
      ADDR_EPH_DELAY0_LO, ADDR_EPH_DELAY0_HI, ADDR_EPH_DELAY1_LO, ADDR_EPH_DELAY1_HI,
      ADDR_EPH_DELAY2_LO, ADDR_EPH_DELAY2_HI, ADDR_EPH_DELAY3_LO, ADDR_EPH_DELAY3_HI:
      o_rd_data = (rd_eph_index < EPH_IDX_W'(EPH_WORDS)) ? eph_words_r[rd_eph_index] : '0;
      ADDR_EPH_STATUS: begin
        o_rd_data[EPH_STATUS_ACTIVE_VALID_LSB]  = i_eph_active_valid;
        o_rd_data[EPH_STATUS_PENDING_ARMED_LSB] = i_eph_pending_armed;
      end
      ADDR_DEROT_PHASE_LO: o_rd_data = phase_r[31:0];
      ADDR_DEROT_PHASE_HI: o_rd_data = DATA_W'(phase_r[PHASE_W-1:32]);
      ADDR_TX_EPOCH_LO: o_rd_data = tx_epoch_r[31:0];
      ADDR_TX_EPOCH_HI: o_rd_data = tx_epoch_r[63:32];
      default: o_rd_data = '0;
    endcase
  end

  // ASSERTIONS
  a_arm_cancel_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_eph_arm && o_eph_cancel))
  else $error("ephemeris ARM and CANCEL in one cycle");

  a_phase_load_outside_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phase_load |-> !dp_reset_d_r)
  else $error("phase load issued into the datapath reset");

  a_common_bits_in_window_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((err_r & ~ERR_SHOWN) == '0) && ((evt_view & ~EVT_SHOWN) == '0))
  else $error("common status bit set outside window 0");

endmodule
