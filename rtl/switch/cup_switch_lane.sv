// Next switch of one chain: the mark on its commanded sample and the apply strobe.
module cup_switch_lane
  import cup_pkg::*;
#(
    parameter int unsigned ENTRIES = SW_ENTRIES_PER_CHAIN * MAX_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [T_W/2-1:0] i_t_low,  // low half of T
    input logic [ENTRIES-1:0] i_soon,  // soon entries of the chain
    input logic [ENTRIES-1:0] i_armed,
    input logic [ENTRIES-1:0] i_late,  // due flags chosen for the mark
    input logic [ENTRIES-1:0] i_window,
    input sw_cfg_t i_entry_cfg[ENTRIES],
    input coef_t [3:0] i_entry_doppler[ENTRIES],
    input coef_t [3:0] i_entry_delay[ENTRIES],
    input logic i_clear,  // datapath reset of the chain in effect
    output logic o_mark,  // entry applies on this sample
    output logic [$clog2(ENTRIES)-1:0] o_index,
    output logic o_handover_next,  // the next entry is a HANDOVER
    output tstamp_t o_time,  // its switch time
    output logic o_switch,  // BEAM or SATELLITE entry applies
    output logic o_sw_load,
    output eph_seg_t o_sw_seg,
    output sw_apply_t o_apply
);

  localparam int unsigned HALF_W = T_W / 2;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  typedef logic [ENTRIES-1:0] mask_t;
  typedef logic [INDEX_W-1:0] index_t;

  function automatic index_t lowest(mask_t mask);
    index_t index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (mask[e]) index = index_t'(e);
    end
    return index;
  endfunction

  // NEXT SWITCH
  // The conflict rule keeps the times of one chain a frame apart, so at most
  // one of its entries is soon and its fields are copied ahead of the mark.
  logic          next_valid_r;
  index_t        next_index_r;
  // The entry names this lane's chain, so its chain field is not read
  /* verilator lint_off UNUSEDSIGNAL */
  sw_cfg_t       next_cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t   [3:0] next_doppler_r;
  coef_t   [3:0] next_delay_r;
  index_t        soon_index;
  logic          next_handover;
  logic          next_satellite;

  assign soon_index = lowest(i_soon);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_index_r <= '0;
    end else begin
      next_valid_r <= |i_soon;
      next_index_r <= soon_index;
    end
  end

  always_ff @(posedge i_clk) begin
    next_cfg_r     <= i_entry_cfg[soon_index];
    next_doppler_r <= i_entry_doppler[soon_index];
    next_delay_r   <= i_entry_delay[soon_index];
  end

  assign next_handover  = next_cfg_r.kind == SW_HANDOVER;
  assign next_satellite = next_cfg_r.kind == SW_SATELLITE;

  // MARK
  // The pipelined flags place T within a few samples of the switch time, so
  // the low halves alone decide the crossing in the current cycle. The
  // chain's datapath reset takes its BEAM and SATELLITE entries instead.
  logic [HALF_W-1:0] low_now;
  logic              mark;
  logic              switch_mark;

  assign low_now = i_t_low - next_cfg_r.apply_time[HALF_W-1:0];
  assign mark = i_rst_n && next_valid_r && i_armed[next_index_r] &&
      (i_late[next_index_r] || (i_window[next_index_r] && !low_now[HALF_W-1])) &&
      !(i_clear && !next_handover);
  assign switch_mark = mark && !next_handover;

  // APPLY
  sw_apply_t apply_r;
  logic      sw_load_r;
  eph_seg_t  sw_seg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r   <= '0;
      sw_load_r <= 1'b0;
      sw_seg_r  <= '0;
    end else begin
      apply_r <= '0;
      if (switch_mark) begin
        apply_r.apply     <= 1'b1;
        apply_r.new_epoch <= next_cfg_r.new_epoch;
        apply_r.tx_epoch  <= next_cfg_r.tx_epoch;
        apply_r.new_root  <= next_cfg_r.new_root;
        apply_r.zc_root   <= next_cfg_r.zc_root;
        sw_load_r         <= next_satellite;
      end
      if (switch_mark && next_satellite) begin
        sw_seg_r.start   <= next_cfg_r.apply_time;
        sw_seg_r.doppler <= next_doppler_r;
        sw_seg_r.delay   <= next_delay_r;
      end
    end
  end

  // OUTPUTS
  assign o_mark          = mark;
  assign o_index         = next_index_r;
  assign o_handover_next = next_valid_r && next_handover;
  assign o_time          = next_cfg_r.apply_time;
  assign o_switch        = switch_mark;
  assign o_sw_load       = sw_load_r;
  assign o_sw_seg        = sw_seg_r;
  assign o_apply         = apply_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_soon));

  a_mark_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark |-> i_armed[next_index_r]);

  // The mark and the apply strobe of a chain move together
  a_apply_after_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_apply.apply == $past(
      switch_mark
  ));

  a_switch_state_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && ($changed(
      sw_seg_r
  ) || $changed(
      sw_load_r
  )) |-> o_apply.apply);

  // A chain in datapath reset applies no switch of its own
  a_clear_no_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !switch_mark);

  a_handover_no_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark && next_handover |=> !o_apply.apply);
`endif

endmodule
