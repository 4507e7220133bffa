// Switch controller: switch table and receiver-mode machine.
module cup_switch
  import cup_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_enable,
    input  logic               i_acq_bypass,
    input  logic               i_comb_init,
    input  tstamp_t            i_t,
    input  logic               i_load_ahead,
    input  tstamp_t            i_load_t,
    input  sw_cfg_t            i_cfg,
    input  eph_seg_t           i_eph_seg,
    input  sw_cmd_t            i_cmd,
    // The loops report a result through i_acq_applied, so the raw result is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_result_t        i_acq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_acq_applied,
    input  logic               i_lol,
    input  logic               i_frame_start,
    input  logic        [15:0] i_holdover_timeout,
    output mode_e              o_mode,
    output logic               o_anchor,
    output logic               o_ev_mode,
    output logic               o_mark,
    output logic        [ 1:0] o_mark_index,
    output logic               o_sw_load,
    output eph_seg_t           o_sw_seg,
    output sw_apply_t          o_apply,
    output sw_status_t         o_status,
    output sw_ev_t             o_ev
);

  sw_apply_t apply;
  sw_ev_t    table_ev;
  logic      lock_lost;
  logic      holdover_timeout;

  // TABLE
  cup_switch_table u_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_t         (i_t),
      .i_load_ahead(i_load_ahead),
      .i_load_t    (i_load_t),
      .i_cfg       (i_cfg),
      .i_eph_seg   (i_eph_seg),
      .i_cmd       (i_cmd),
      .o_mark      (o_mark),
      .o_mark_index(o_mark_index),
      .o_sw_load   (o_sw_load),
      .o_sw_seg    (o_sw_seg),
      .o_apply     (apply),
      .o_status    (o_status),
      .o_ev        (table_ev)
  );

  // MODE
  cup_switch_mode u_mode (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_enable             (i_enable),
      .i_acq_bypass         (i_acq_bypass),
      .i_comb_init          (i_comb_init),
      .i_acq_applied        (i_acq_applied),
      .i_lol                (i_lol),
      .i_frame_start        (i_frame_start),
      .i_holdover_timeout   (i_holdover_timeout),
      .i_apply              (apply.apply),
      .o_mode               (o_mode),
      .o_anchor             (o_anchor),
      .o_ev_mode            (o_ev_mode),
      .o_ev_lock_lost       (lock_lost),
      .o_ev_holdover_timeout(holdover_timeout)
  );

  assign o_apply = apply;

  always_comb begin
    o_ev                  = table_ev;
    o_ev.lock_lost        = lock_lost;
    o_ev.holdover_timeout = holdover_timeout;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // One switch moves the sample flag, the apply strobe, the ephemeris load
  // and the mode together, or none of them
  a_switch_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark |=> o_apply.apply && o_ev.applied ##1
      (o_mode == ($past(
      i_enable
  ) ? MODE_ACQUIRE : MODE_DISABLED)));

  // The entry announced with the mark is the one that applies
  a_mark_index_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mark |=> o_ev.applied_index == $past(
      o_mark_index
  ));

  a_apply_needs_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_apply.apply |-> $past(
      o_mark
  ));
`endif

endmodule
