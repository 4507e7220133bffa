// Common block of the register file: identification, time base, switch table, event FIFO and output selection.
module cup_regs_common
  import cup_pkg::*;
  import cup_reg_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // register access
    input  logic                        i_wr_en,
    input  reg_addr_t                   i_wr_addr,
    input  reg_data_t                   i_wr_data,
    input  reg_data_t                   i_wr_mask,
    input  logic                        i_rd_en,
    input  reg_addr_t                   i_rd_addr,
    output reg_data_t                   o_rd_data,
    // time base
    input  tstamp_t                     i_t,
    input  tb_status_t                  i_tb_status,
    output tstamp_t                     o_tb_epoch,
    output logic                        o_tb_epoch_load,
    output logic        [         15:0] o_tb_kp,
    output logic        [         15:0] o_tb_ki,
    output logic        [         15:0] o_tb_pps_window,
    output logic        [          3:0] o_tb_good_edges,
    // switch table
    output sw_cfg_t                     o_sw_cfg,
    output sw_cmd_t                     o_sw_cmd,
    input  sw_status_t                  i_sw_status,
    input  eph_seg_t    [RX_CHAINS-1:0] i_eph_seg,
    output eph_seg_t                    o_sw_eph_seg,
    // output selection
    input  sel_status_t                 i_sel_status,
    // event FIFO
    input  ev_vec_t     [RX_CHAINS-1:0] i_events,
    output logic                        o_evq_not_empty,
    output logic                        o_evq_level,
    output logic                        o_evq_overflow
);

  // Masked write of the fields in field_bits
  function automatic reg_data_t rw_merge(reg_data_t old_value, reg_data_t data, reg_data_t mask,
                                         reg_data_t field_bits);
    reg_data_t write_bits;
    write_bits = mask & field_bits;
    return (old_value & ~write_bits) | (data & write_bits);
  endfunction

  localparam reg_data_t SW_CFG_FIELDS = field_mask(
      SW_CFG_SATELLITE_LSB, SW_CFG_SATELLITE_W
  ) | field_mask(
      SW_CFG_NEW_EPOCH_LSB, SW_CFG_NEW_EPOCH_W
  ) | field_mask(
      SW_CFG_NEW_ROOT_LSB, SW_CFG_NEW_ROOT_W
  ) | field_mask(
      SW_CFG_HANDOVER_LSB, SW_CFG_HANDOVER_W
  ) | field_mask(
      SW_CFG_CHAIN_LSB, SW_CFG_CHAIN_W
  ) | field_mask(
      SW_CFG_ZC_ROOT_LSB, SW_CFG_ZC_ROOT_W
  );

  reg_data_t wr_bits;

  assign wr_bits = i_wr_data & i_wr_mask;

  // TIME BASE
  tstamp_t tb_epoch_r;
  tstamp_t tb_epoch_load_r;
  logic tb_epoch_load_r_pulse;
  logic [15:0] tb_kp_r;
  logic [15:0] tb_ki_r;
  logic [15:0] tb_pps_window_r;
  logic [3:0] tb_good_edges_r;
  logic tb_load;

  assign tb_load = i_wr_en && (i_wr_addr == ADDR_TB_CMD) && wr_bits[TB_CMD_LOAD_EPOCH_LSB];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_epoch_r            <= '0;
      tb_epoch_load_r       <= '0;
      tb_epoch_load_r_pulse <= 1'b0;
      tb_kp_r               <= RST_TB_KP[15:0];
      tb_ki_r               <= RST_TB_KI[15:0];
      tb_pps_window_r       <= RST_TB_PPS_WINDOW[15:0];
      tb_good_edges_r       <= RST_TB_GOOD_EDGES[3:0];
    end else begin
      tb_epoch_load_r_pulse <= tb_load;
      if (tb_load) begin
        tb_epoch_load_r <= tb_epoch_r;
      end
      if (i_wr_en) begin
        case (i_wr_addr)
          ADDR_TB_EPOCH_LO:
          tb_epoch_r[31:0] <= rw_merge(tb_epoch_r[31:0], i_wr_data, i_wr_mask, '1);
          ADDR_TB_EPOCH_HI:
          tb_epoch_r[63:32] <= rw_merge(tb_epoch_r[63:32], i_wr_data, i_wr_mask, '1);
          ADDR_TB_KP:
          tb_kp_r <= 16'(rw_merge(DATA_W'(tb_kp_r), i_wr_data, i_wr_mask, field_mask(0, 16)));
          ADDR_TB_KI:
          tb_ki_r <= 16'(rw_merge(DATA_W'(tb_ki_r), i_wr_data, i_wr_mask, field_mask(0, 16)));
          ADDR_TB_PPS_WINDOW:
          tb_pps_window_r <= 16'(rw_merge(
              DATA_W'(tb_pps_window_r), i_wr_data, i_wr_mask, field_mask(0, 16)
          ));
          ADDR_TB_GOOD_EDGES:
          tb_good_edges_r <= 4'(rw_merge(
              DATA_W'(tb_good_edges_r), i_wr_data, i_wr_mask, field_mask(0, 4)
          ));
          default: ;
        endcase
      end
    end
  end

  assign o_tb_epoch      = tb_epoch_load_r;
  assign o_tb_epoch_load = tb_epoch_load_r_pulse;
  assign o_tb_kp         = tb_kp_r;
  assign o_tb_ki         = tb_ki_r;
  assign o_tb_pps_window = tb_pps_window_r;
  assign o_tb_good_edges = tb_good_edges_r;

  // SWITCH STAGING
  tstamp_t   sw_time_r;
  tstamp_t   sw_tx_epoch_r;
  reg_data_t sw_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_time_r     <= '0;
      sw_tx_epoch_r <= '0;
      sw_cfg_r      <= RST_SW_CFG;
    end else if (i_wr_en) begin
      case (i_wr_addr)
        ADDR_SW_TIME_LO: sw_time_r[31:0] <= rw_merge(sw_time_r[31:0], i_wr_data, i_wr_mask, '1);
        ADDR_SW_TIME_HI: sw_time_r[63:32] <= rw_merge(sw_time_r[63:32], i_wr_data, i_wr_mask, '1);
        ADDR_SW_TX_EPOCH_LO:
        sw_tx_epoch_r[31:0] <= rw_merge(sw_tx_epoch_r[31:0], i_wr_data, i_wr_mask, '1);
        ADDR_SW_TX_EPOCH_HI:
        sw_tx_epoch_r[63:32] <= rw_merge(sw_tx_epoch_r[63:32], i_wr_data, i_wr_mask, '1);
        ADDR_SW_CFG: sw_cfg_r <= rw_merge(sw_cfg_r, i_wr_data, i_wr_mask, SW_CFG_FIELDS);
        default: ;
      endcase
    end
  end

  // HANDOVER wins over SATELLITE, which the entry then ignores
  always_comb begin
    o_sw_cfg.apply_time = sw_time_r;
    o_sw_cfg.tx_epoch   = sw_tx_epoch_r;
    if (sw_cfg_r[SW_CFG_HANDOVER_LSB]) o_sw_cfg.kind = SW_HANDOVER;
    else if (sw_cfg_r[SW_CFG_SATELLITE_LSB]) o_sw_cfg.kind = SW_SATELLITE;
    else o_sw_cfg.kind = SW_BEAM;
    o_sw_cfg.chain = sw_cfg_r[SW_CFG_CHAIN_LSB+:SW_CFG_CHAIN_W];
    o_sw_cfg.new_epoch = sw_cfg_r[SW_CFG_NEW_EPOCH_LSB];
    o_sw_cfg.new_root = sw_cfg_r[SW_CFG_NEW_ROOT_LSB];
    o_sw_cfg.zc_root = sw_cfg_r[SW_CFG_ZC_ROOT_LSB+:SW_CFG_ZC_ROOT_W];
  end

  // Ephemeris staging of the chain that SW_CFG names; an absent chain is
  // rejected by the table, which then ignores the segment
  always_comb begin
    o_sw_eph_seg = i_eph_seg[0];
    for (int c = 1; c < RX_CHAINS; c++) begin
      if (o_sw_cfg.chain == chain_t'(c)) o_sw_eph_seg = i_eph_seg[c];
    end
  end

  // SWITCH COMMANDS
  // Every bit written 1 becomes a pulse. The switch table ranks bits written together.
  sw_cmd_t   sw_cmd_r;
  reg_data_t cmd_bits;

  assign cmd_bits = (i_wr_en && (i_wr_addr == ADDR_SW_CMD)) ? wr_bits : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_cmd_r <= '0;
    end else begin
      sw_cmd_r.arm          <= cmd_bits[SW_CMD_ARM_LSB];
      sw_cmd_r.cancel       <= cmd_bits[SW_CMD_CANCEL_LSB];
      sw_cmd_r.cancel_index <= cmd_bits[SW_CMD_CANCEL_INDEX_LSB+:SW_CMD_CANCEL_INDEX_W];
      sw_cmd_r.clear_all    <= cmd_bits[SW_CMD_CLEAR_ALL_LSB];
    end
  end

  assign o_sw_cmd = sw_cmd_r;

  // 64-BIT SNAPSHOTS
  logic [31:0] t_hi_snap_r;
  logic [31:0] handover_hi_snap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_hi_snap_r        <= '0;
      handover_hi_snap_r <= '0;
    end else if (i_rd_en) begin
      if (i_rd_addr == ADDR_TB_T_LO) begin
        t_hi_snap_r <= i_t[63:32];
      end
      if (i_rd_addr == ADDR_SEL_HANDOVER_T_LO) begin
        handover_hi_snap_r <= i_sel_status.handover_time[63:32];
      end
    end
  end

  // EVENT FIFO
  reg_data_t evq_rd_data;

  cup_regs_evq #(
      .RX_CHAINS(RX_CHAINS)
  ) u_evq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (i_wr_en),
      .i_wr_addr      (i_wr_addr),
      .i_wr_data      (i_wr_data),
      .i_wr_mask      (i_wr_mask),
      .i_rd_addr      (i_rd_addr),
      .o_rd_data      (evq_rd_data),
      .i_t            (i_t),
      .i_events       (i_events),
      .o_not_empty    (o_evq_not_empty),
      .o_level_reached(o_evq_level),
      .o_overflow     (o_evq_overflow)
  );

  // READ
  always_comb begin
    o_rd_data = evq_rd_data;
    case (i_rd_addr)
      ADDR_ID:                 o_rd_data = RST_ID;
      ADDR_TB_EPOCH_LO:        o_rd_data = tb_epoch_r[31:0];
      ADDR_TB_EPOCH_HI:        o_rd_data = tb_epoch_r[63:32];
      ADDR_TB_KP:              o_rd_data = DATA_W'(tb_kp_r);
      ADDR_TB_KI:              o_rd_data = DATA_W'(tb_ki_r);
      ADDR_TB_PPS_WINDOW:      o_rd_data = DATA_W'(tb_pps_window_r);
      ADDR_TB_GOOD_EDGES:      o_rd_data = DATA_W'(tb_good_edges_r);
      ADDR_TB_T_LO:            o_rd_data = i_t[31:0];
      ADDR_TB_T_HI:            o_rd_data = t_hi_snap_r;
      ADDR_TB_STATUS: begin
        o_rd_data[TB_STATUS_LOCKED_LSB]      = i_tb_status.locked;
        o_rd_data[TB_STATUS_PPS_MISSING_LSB] = i_tb_status.pps_missing;
        o_rd_data[TB_STATUS_HOLDOVER_LSB]    = i_tb_status.holdover;
      end
      ADDR_TB_PPS_COUNT:       o_rd_data = i_tb_status.pps_count;
      ADDR_TB_OUTLIER_COUNT:   o_rd_data = i_tb_status.outlier_count;
      ADDR_TB_MISSING_COUNT:   o_rd_data = i_tb_status.missing_count;
      ADDR_TB_LAST_ERROR:      o_rd_data = i_tb_status.last_error;
      ADDR_TB_RATE_OFFSET:     o_rd_data = i_tb_status.rate_offset;
      ADDR_SW_TIME_LO:         o_rd_data = sw_time_r[31:0];
      ADDR_SW_TIME_HI:         o_rd_data = sw_time_r[63:32];
      ADDR_SW_TX_EPOCH_LO:     o_rd_data = sw_tx_epoch_r[31:0];
      ADDR_SW_TX_EPOCH_HI:     o_rd_data = sw_tx_epoch_r[63:32];
      ADDR_SW_CFG:             o_rd_data = sw_cfg_r;
      ADDR_SW_STATUS: begin
        o_rd_data[SW_STATUS_ARMED_LSB+:SW_STATUS_ARMED_W] = i_sw_status.armed[SW_STATUS_ARMED_W-1:0];
        o_rd_data[SW_STATUS_LAST_INDEX_LSB+:SW_STATUS_LAST_INDEX_W] = i_sw_status.last_index;
        o_rd_data[SW_STATUS_LAST_REJECTED_LSB] = i_sw_status.last_rejected;
        o_rd_data[SW_STATUS_LAST_LATE_LSB] = i_sw_status.last_late;
        o_rd_data[SW_STATUS_LAST_CONFLICT_LSB] = i_sw_status.last_conflict;
        o_rd_data[SW_STATUS_LAST_ABSENT_LSB] = i_sw_status.last_absent;
        o_rd_data[SW_STATUS_ARMED_HI_LSB+:SW_STATUS_ARMED_HI_W] =
            i_sw_status.armed[SW_STATUS_ARMED_W+:SW_STATUS_ARMED_HI_W];
      end
      ADDR_SW_APPLIED_COUNT:   o_rd_data = i_sw_status.applied_count;
      ADDR_SW_REJECTED_COUNT:  o_rd_data = i_sw_status.rejected_count;
      ADDR_SEL_STATUS: begin
        o_rd_data[SEL_STATUS_SERVING_LSB]       = i_sel_status.serving;
        o_rd_data[SEL_STATUS_PASSING_LSB]       = i_sel_status.passing;
        o_rd_data[SEL_STATUS_PASSING_CHAIN_LSB] = i_sel_status.passing_chain;
      end
      ADDR_SEL_HANDOVER_T_LO:  o_rd_data = i_sel_status.handover_time[31:0];
      ADDR_SEL_HANDOVER_T_HI:  o_rd_data = handover_hi_snap_r;
      ADDR_SEL_HANDOVER_COUNT: o_rd_data = i_sel_status.handover_count;
      default:                 ;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_command_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sw_cmd.arm || o_sw_cmd.cancel || o_sw_cmd.clear_all) |=> !(o_sw_cmd.arm || o_sw_cmd.cancel
      || o_sw_cmd.clear_all))
  else $error("switch command longer than one cycle");

  a_epoch_load_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_epoch_load |=> !o_tb_epoch_load)
  else $error("epoch load longer than one cycle");

  a_handover_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sw_cfg_r[SW_CFG_HANDOVER_LSB] |-> (o_sw_cfg.kind == SW_HANDOVER))
  else $error("switch staging with HANDOVER set is not a HANDOVER entry");
`endif

endmodule
