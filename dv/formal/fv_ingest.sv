// Formal and simulation checks of the sample ingest against a sample scoreboard.
module fv_ingest
  import cup_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_rx_tvalid,
    input logic    [31:0] i_rx_tdata,
    input tstamp_t        i_t,
    input logic           i_accept
);

  slot_t  slot;
  count_t gap_count;
  count_t drop_count;
  count_t fullscale_count;

  cup_ingest u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rx_tvalid      (i_rx_tvalid),
      .i_rx_tdata       (i_rx_tdata),
      .i_t              (i_t),
      .i_accept         (i_accept),
      .o_slot           (slot),
      .o_gap_count      (gap_count),
      .o_drop_count     (drop_count),
      .o_fullscale_count(fullscale_count)
  );

  // SCOREBOARD
  // Every offered sample is counted once on the way in and once on the way
  // out, as a data slot or in the drop counter.
  count_t offered_r;
  count_t slots_r;
  count_t gaps_r;
  count_t drops_r;
  logic pending_r;  // sample taken last cycle, its slot is on the port now
  logic accept_r;
  logic slot_valid_r;
  logic [31:0] sample_r;
  tstamp_t t_r;
  tstamp_t slot_t_r;
  logic data_slot;
  logic drop_open;
  logic gap_open;
  logic signed [T_W-1:0] t_step;
  logic signed [T_W-1:0] slot_t_step;

  assign data_slot = slot.valid && !slot.gap;
  assign drop_open = (drop_count != '1);
  assign gap_open = (gap_count != '1);
  assign t_step = i_t - t_r;
  assign slot_t_step = slot.t - slot_t_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r    <= '0;
      slots_r      <= '0;
      gaps_r       <= '0;
      drops_r      <= '0;
      pending_r    <= 1'b0;
      accept_r     <= 1'b0;
      slot_valid_r <= 1'b0;
    end else begin
      offered_r    <= offered_r + count_t'(i_rx_tvalid);
      slots_r      <= slots_r + count_t'(data_slot);
      gaps_r       <= gaps_r + count_t'(i_accept && !i_rx_tvalid);
      drops_r      <= drops_r + count_t'(!i_accept && i_rx_tvalid);
      pending_r    <= i_accept && i_rx_tvalid;
      accept_r     <= i_accept;
      slot_valid_r <= slot.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sample_r <= i_rx_tdata;
    t_r      <= i_t;
    slot_t_r <= slot.t;
  end

  // PROPERTIES
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // The time base advances T every cycle while the chain accepts
  m_t_rises :
  assume property (@(posedge i_clk) !i_rst_n || !accept_r || !i_accept || (t_step > 0));

  p_balance :
  assert property (@(posedge i_clk)
      !i_rst_n || !drop_open || (offered_r == slots_r + count_t'(pending_r) + drop_count));
  p_drop_count :
  assert property (@(posedge i_clk) !i_rst_n || !drop_open || (drop_count == drops_r));
  p_gap_count :
  assert property (@(posedge i_clk) !i_rst_n || !gap_open || (gap_count == gaps_r));
  p_slot_kind :
  assert property (@(posedge i_clk) !i_rst_n || (data_slot == pending_r));
  p_slot_data :
  assert property (@(posedge i_clk) !i_rst_n || !pending_r || (slot.data == sample_r));
  p_slot_open :
  assert property (@(posedge i_clk) !i_rst_n || (slot.valid == accept_r));
  p_gap_zero :
  assert property (@(posedge i_clk) !i_rst_n || !slot.gap || (slot.valid && (slot.data == '0)));
  p_stamp :
  assert property (@(posedge i_clk) !i_rst_n || !slot.valid || (slot.t == t_r));
  p_t_rises :
  assert property (@(posedge i_clk) !i_rst_n || !slot.valid || !slot_valid_r || (slot_t_step > 0));
`else
  m_t_rises :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) accept_r && i_accept |-> t_step > 0);

  p_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_open |-> offered_r == slots_r + count_t'(pending_r) + drop_count);
  p_drop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_open |-> drop_count == drops_r);
  p_gap_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_open |-> gap_count == gaps_r);
  p_slot_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && i_rx_tvalid |=> data_slot);
  p_slot_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept && i_rx_tvalid |=> slot.data == $past(
      i_rx_tdata
  ));
  p_slot_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_accept |=> !slot.valid);
  p_gap_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot.gap |-> slot.valid && slot.data == '0);
  p_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |=> slot.t == $past(i_t));
  p_t_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot.valid && slot_valid_r |-> slot_t_step > 0);
`endif

endmodule
