// Switch table with one receiver-mode machine per chain, wired as a receive chain wires its own.
module tb_switch_unit
  import cup_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 1
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic       [RX_CHAINS-1:0]                 i_chain_clear,
    input  logic       [RX_CHAINS-1:0]                 i_enable,
    input  logic       [RX_CHAINS-1:0]                 i_acq_bypass,
    input  logic       [RX_CHAINS-1:0]                 i_comb_init,
    input  logic       [RX_CHAINS-1:0]                 i_acq_applied,
    input  logic       [RX_CHAINS-1:0]                 i_lol,
    input  logic       [RX_CHAINS-1:0]                 i_frame_start,
    input  logic       [RX_CHAINS-1:0][          15:0] i_holdover_timeout,
    input  tstamp_t                                    i_t,
    input  logic                                       i_load_ahead,
    input  tstamp_t                                    i_load_t,
    input  sw_cfg_t                                    i_cfg,
    input  eph_seg_t                                   i_eph_seg,
    input  sw_cmd_t                                    i_cmd,
    output mode_e      [RX_CHAINS-1:0]                 o_mode,
    output logic       [RX_CHAINS-1:0]                 o_anchor,
    output logic       [RX_CHAINS-1:0]                 o_ev_mode,
    output logic       [RX_CHAINS-1:0]                 o_ev_lock_lost,
    output logic       [RX_CHAINS-1:0]                 o_ev_holdover_timeout,
    output logic       [RX_CHAINS-1:0]                 o_mark,
    output logic       [RX_CHAINS-1:0][SW_INDEX_W-1:0] o_mark_index,
    output logic       [RX_CHAINS-1:0]                 o_sw_load,
    output eph_seg_t   [RX_CHAINS-1:0]                 o_sw_seg,
    output sw_apply_t  [RX_CHAINS-1:0]                 o_apply,
    output handover_t                                  o_handover,
    output logic       [RX_CHAINS-1:0]                 o_ev_applied,
    output logic       [RX_CHAINS-1:0][SW_INDEX_W-1:0] o_ev_applied_index,
    output sw_status_t                                 o_status,
    output sw_ev_t                                     o_ev
);

  cup_switch #(
      .RX_CHAINS(RX_CHAINS)
  ) u_switch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_chain_clear     (i_chain_clear),
      .i_t               (i_t),
      .i_load_ahead      (i_load_ahead),
      .i_load_t          (i_load_t),
      .i_cfg             (i_cfg),
      .i_eph_seg         (i_eph_seg),
      .i_cmd             (i_cmd),
      .o_mark            (o_mark),
      .o_mark_index      (o_mark_index),
      .o_sw_load         (o_sw_load),
      .o_sw_seg          (o_sw_seg),
      .o_apply           (o_apply),
      .o_handover        (o_handover),
      .o_ev_applied      (o_ev_applied),
      .o_ev_applied_index(o_ev_applied_index),
      .o_status          (o_status),
      .o_ev              (o_ev)
  );

  // The mode machine is in reset while its chain's datapath reset is in
  // effect, one cycle ahead of the rest of the chain
  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_mode
    cup_switch_mode u_mode (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n && !i_chain_clear[c]),
        .i_enable             (i_enable[c]),
        .i_acq_bypass         (i_acq_bypass[c]),
        .i_comb_init          (i_comb_init[c]),
        .i_acq_applied        (i_acq_applied[c]),
        .i_lol                (i_lol[c]),
        .i_frame_start        (i_frame_start[c]),
        .i_holdover_timeout   (i_holdover_timeout[c]),
        .i_apply              (o_apply[c].apply),
        .o_mode               (o_mode[c]),
        .o_anchor             (o_anchor[c]),
        .o_ev_mode            (o_ev_mode[c]),
        .o_ev_lock_lost       (o_ev_lock_lost[c]),
        .o_ev_holdover_timeout(o_ev_holdover_timeout[c])
    );
  end

  // ASSERTIONS
  // One switch moves the mark, the apply strobe and the mode of its chain
  // together, and a HANDOVER moves none of them
  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_checks
    a_switch_atomic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_chain_clear[c])
        o_mark[c] |=> o_apply[c].apply ##1
        (o_mode[c] == ($past(
        i_enable[c]
    ) ? MODE_ACQUIRE : MODE_DISABLED)));

    a_apply_needs_mark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && o_apply[c].apply |-> $past(
        o_mark[c]
    ));
  end

endmodule
