// Sample input stage that turns the AXI4-Stream input into time-stamped slots.
module cup_ingest
  import cup_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_rx_tvalid,
    input  logic    [31:0] i_rx_tdata,
    input  tstamp_t i_t,
    input  logic    i_accept,
    input  logic    i_sw_mark,
    output slot_t   o_slot,
    output count_t  o_gap_count,
    output count_t  o_drop_count,
    output count_t  o_fullscale_count
);

  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  cplx16_t in_sample;
  logic    in_fullscale;
  logic    take_sample;
  logic    take_gap;
  logic    take_drop;

  slot_t   slot_nxt;
  slot_t   slot_r;
  count_t  gap_count_nxt;
  count_t  gap_count_r;
  count_t  drop_count_nxt;
  count_t  drop_count_r;
  count_t  fullscale_count_nxt;
  count_t  fullscale_count_r;

  // INPUT DECODE
  assign in_sample = cplx16_t'(i_rx_tdata);
  assign in_fullscale = (in_sample.i == SAMPLE_MAX) || (in_sample.i == SAMPLE_MIN) ||
      (in_sample.q == SAMPLE_MAX) || (in_sample.q == SAMPLE_MIN);

  assign take_sample = i_accept && i_rx_tvalid;
  assign take_gap = i_accept && !i_rx_tvalid;
  assign take_drop = !i_accept && i_rx_tvalid;

  // SLOT
  always_comb begin
    slot_nxt       = '0;
    slot_nxt.valid = i_accept;
    slot_nxt.gap   = take_gap;
    slot_nxt.sw    = i_sw_mark;
    slot_nxt.data  = take_sample ? in_sample : '0;
    slot_nxt.t     = i_t;
  end

  // SATURATING COUNTERS
  always_comb begin
    gap_count_nxt = gap_count_r;
    if (take_gap && (gap_count_r != '1)) begin
      gap_count_nxt = gap_count_r + 1'b1;
    end
  end

  always_comb begin
    drop_count_nxt = drop_count_r;
    if (take_drop && (drop_count_r != '1)) begin
      drop_count_nxt = drop_count_r + 1'b1;
    end
  end

  always_comb begin
    fullscale_count_nxt = fullscale_count_r;
    if (i_rx_tvalid && in_fullscale && (fullscale_count_r != '1)) begin
      fullscale_count_nxt = fullscale_count_r + 1'b1;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r            <= '0;
      gap_count_r       <= '0;
      drop_count_r      <= '0;
      fullscale_count_r <= '0;
    end else begin
      slot_r            <= slot_nxt;
      gap_count_r       <= gap_count_nxt;
      drop_count_r      <= drop_count_nxt;
      fullscale_count_r <= fullscale_count_nxt;
    end
  end

  assign o_slot = slot_r;
  assign o_gap_count = gap_count_r;
  assign o_drop_count = drop_count_r;
  assign o_fullscale_count = fullscale_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  cplx16_t sample_q;
  count_t  drop_count_q;
  count_t  gap_count_q;
  tstamp_t slot_t_q;
  logic    slot_valid_q;
  logic signed [T_W-1:0] t_step;

  always_ff @(posedge i_clk) begin
    sample_q     <= in_sample;
    drop_count_q <= drop_count_r;
    gap_count_q  <= gap_count_r;
    slot_t_q     <= slot_r.t;
    slot_valid_q <= i_rst_n && slot_r.valid;
  end

  // Every input sample leaves as a slot or as one more dropped count
  a_sample_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && take_sample |=> slot_r.valid && !slot_r.gap && (slot_r.data == sample_q));

  a_sample_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && take_drop |=> (drop_count_r == drop_count_q + 1'b1) || (drop_count_q == '1));

  a_gap_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && take_gap |=> slot_r.valid && slot_r.gap && (slot_r.data == '0) &&
      ((gap_count_r == gap_count_q + 1'b1) || (gap_count_q == '1)));

  a_no_slot_when_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_accept |=> !slot_r.valid);

  assign t_step = slot_r.t - slot_t_q;

  // The switch flag travels with the T of its cycle, accepted or not
  a_sw_mark_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_sw_mark |=> slot_r.sw);

  a_sw_mark_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_sw_mark |=> !slot_r.sw);

  // Successive slots carry increasing T (signed difference, so T may wrap)
  a_t_increases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r.valid && slot_valid_q |-> t_step > 0);
`endif

endmodule
