// Derotator that removes the predicted and tracked Doppler from the slot stream.
module cup_derot
  import cup_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  eslot_t                   i_eslot,
    input  loop_corr_t               i_loop,
    input  logic                     i_phase_load,
    input  logic       [PHASE_W-1:0] i_phase_value,
    output eslot_t                   o_eslot,
    output count_t                   o_sat_count
);

  // PIPELINE GEOMETRY
  localparam int unsigned HALF_W = PHASE_W / 2;
  localparam int unsigned CORDIC_STAGES = 18;
  localparam int unsigned CORDIC_LATENCY = CORDIC_STAGES + 2;
  localparam int unsigned PHASE_STAGE = 4;  // register that holds the phase of a slot
  localparam int unsigned MIX_STAGE = PHASE_STAGE + CORDIC_LATENCY;  // cos and sin ready
  localparam int unsigned PIPE_DEPTH = MIX_STAGE + 2;  // products ready, output register follows
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned PRODUCT_DROP = 7;  // low product bits dropped before the sum
  localparam int unsigned SUM_W = PRODUCT_W - PRODUCT_DROP + 1;
  localparam int unsigned SUM_SHIFT = SAMPLE_W - 1 - PRODUCT_DROP;

  localparam int unsigned LOW_W = SAMPLE_W / 2;  // factor bits in the low half product

  typedef logic [HALF_W-1:0] half_t;
  typedef logic signed [SAMPLE_W+LOW_W:0] low_product_t;
  typedef logic signed [PRODUCT_W-LOW_W-1:0] high_product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam sum_t SUM_ROUND = sum_t'(1) <<< (SUM_SHIFT - 1);
  localparam sum_t SAMPLE_MAX = sum_t'((1 << (SAMPLE_W - 1)) - 1);
  localparam sum_t SAMPLE_MIN = -sum_t'(1 << (SAMPLE_W - 1));

  // SLOT DELAY LINE
  // The flags travel in their own reset registers, and their copies in
  // eslot_r are not used.
  eslot_t eslot_r [1:PIPE_DEPTH];
  logic   valid_r [1:PIPE_DEPTH];
  logic   gap_r   [1:PIPE_DEPTH];
  logic   switch_r[1:PIPE_DEPTH];

  always_ff @(posedge i_clk) begin
    eslot_r[1] <= i_eslot;
    for (int stage = 2; stage <= PIPE_DEPTH; stage++) begin
      eslot_r[stage] <= eslot_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= PIPE_DEPTH; stage++) begin
        valid_r[stage]  <= 1'b0;
        gap_r[stage]    <= 1'b0;
        switch_r[stage] <= 1'b0;
      end
    end else begin
      valid_r[1]  <= i_eslot.slot.valid;
      gap_r[1]    <= i_eslot.slot.gap;
      switch_r[1] <= i_eslot.slot.sw;
      for (int stage = 2; stage <= PIPE_DEPTH; stage++) begin
        valid_r[stage]  <= valid_r[stage-1];
        gap_r[stage]    <= gap_r[stage-1];
        switch_r[stage] <= switch_r[stage-1];
      end
    end
  end

  // LOOP CORRECTION
  // The held copy pairs with the slot in stage 1. An update in the same cycle as
  // a switch slot wins, because the loops reset before the slot gets here.
  fcw_t loop_fcw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_fcw_r <= '0;
    end else if (i_loop.update) begin
      loop_fcw_r <= i_loop.fcw;
    end else if (i_eslot.slot.sw) begin
      loop_fcw_r <= '0;
    end
  end

  // The delay correction belongs to the resampler
  logic unused_delay;

  assign unused_delay = ^i_loop.delay;

  // FREQUENCY WORD
  // The 48-bit sums are split into halves, the upper half one cycle behind.
  logic  [PHASE_W-1:0] value_1_r;
  logic  [PHASE_W-1:0] value_2_r;
  logic  [PHASE_W-1:0] value_3_r;
  logic                load_1_r;
  logic                load_2_r;
  logic                load_3_r;
  half_t               inc_lo_2_r;
  logic                inc_carry_2_r;
  half_t               fcw_hi_2_r;
  half_t               loop_hi_2_r;
  half_t               inc_hi_3_r;
  logic  [   HALF_W:0] inc_lo_sum;

  always_ff @(posedge i_clk) begin
    value_1_r <= i_phase_value;
    value_2_r <= value_1_r;
    value_3_r <= value_2_r;
    inc_lo_2_r <= inc_lo_sum[HALF_W-1:0];
    inc_carry_2_r <= inc_lo_sum[HALF_W];
    fcw_hi_2_r <= eslot_r[1].fcw[PHASE_W-1:HALF_W];
    loop_hi_2_r <= loop_fcw_r[PHASE_W-1:HALF_W];
    inc_hi_3_r <= fcw_hi_2_r + loop_hi_2_r + half_t'(inc_carry_2_r);
  end

  assign inc_lo_sum = {1'b0, eslot_r[1].fcw[HALF_W-1:0]} + {1'b0, loop_fcw_r[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_1_r <= 1'b0;
      load_2_r <= 1'b0;
      load_3_r <= 1'b0;
    end else begin
      load_1_r <= i_phase_load;
      load_2_r <= load_1_r;
      load_3_r <= load_2_r;
    end
  end

  // PHASE ACCUMULATOR
  half_t            acc_lo_r;
  half_t            acc_hi_r;
  logic             acc_carry_r;
  half_t            phase_lo;
  half_t            phase_hi;
  half_t            phase_hi_4_r;
  logic  [HALF_W:0] acc_lo_sum;

  assign phase_lo   = load_2_r ? value_2_r[HALF_W-1:0] : acc_lo_r;
  assign phase_hi   = load_3_r ? value_3_r[PHASE_W-1:HALF_W] : acc_hi_r;
  assign acc_lo_sum = {1'b0, phase_lo} + {1'b0, inc_lo_2_r};

  // Invalid slots are not sample periods and leave the phase where it is.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_lo_r    <= '0;
      acc_hi_r    <= '0;
      acc_carry_r <= 1'b0;
    end else begin
      acc_lo_r    <= valid_r[2] ? acc_lo_sum[HALF_W-1:0] : phase_lo;
      acc_carry_r <= valid_r[2] && acc_lo_sum[HALF_W];
      acc_hi_r    <= valid_r[3] ? phase_hi + inc_hi_3_r + half_t'(acc_carry_r) : phase_hi;
    end
  end

  always_ff @(posedge i_clk) begin
    phase_hi_4_r <= phase_hi;
  end

  // COSINE AND SINE
  sample_t nco_cos;
  sample_t nco_sin;

  cup_sincos #(
      .STAGES(CORDIC_STAGES),
      .XY_W  (21)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_phase(phase_hi_4_r),
      .o_cos  (nco_cos),
      .o_sin  (nco_sin)
  );

  // OPERAND COPIES
  // Every product reads its own copy of both operands, because one register
  // loading two 16-bit products is too slow before layout buffers it. One copy
  // of each pair is zero in invalid slots, so that synthesis keeps the pair apart.
  sample_t data_ic_r;
  sample_t data_is_r;
  sample_t data_qc_r;
  sample_t data_qs_r;
  sample_t cos_i_r;
  sample_t cos_q_r;
  sample_t sin_i_r;
  sample_t sin_q_r;

  always_ff @(posedge i_clk) begin
    data_ic_r <= eslot_r[MIX_STAGE].slot.data.i;
    data_is_r <= valid_r[MIX_STAGE] ? eslot_r[MIX_STAGE].slot.data.i : '0;
    data_qc_r <= eslot_r[MIX_STAGE].slot.data.q;
    data_qs_r <= valid_r[MIX_STAGE] ? eslot_r[MIX_STAGE].slot.data.q : '0;
    cos_i_r   <= nco_cos;
    cos_q_r   <= valid_r[MIX_STAGE] ? nco_cos : '0;
    sin_i_r   <= nco_sin;
    sin_q_r   <= valid_r[MIX_STAGE] ? nco_sin : '0;
  end

  // COMPLEX MULTIPLY
  // The product is x * (cos - j sin), so a positive phase ramp is removed.
  // Each 16x16 product is taken as two halves of the factor, and the halves
  // join in the sum. The low PRODUCT_DROP bits of the high half are zero, so
  // dropping them from each half apart gives the same sum.
  function automatic low_product_t low_product(sample_t x, logic [LOW_W-1:0] factor);
    return low_product_t'(x) * low_product_t'($signed({1'b0, factor}));
  endfunction

  function automatic high_product_t high_product(sample_t x,
                                                 logic signed [SAMPLE_W-LOW_W-1:0] factor);
    return high_product_t'(x) * high_product_t'(factor);
  endfunction

  function automatic sum_t joined(high_product_t high, low_product_t low);
    return (sum_t'(high) <<< (LOW_W - PRODUCT_DROP)) + (sum_t'(low) >>> PRODUCT_DROP);
  endfunction

  low_product_t  ic_low_r;
  low_product_t  qs_low_r;
  low_product_t  qc_low_r;
  low_product_t  is_low_r;
  high_product_t ic_high_r;
  high_product_t qs_high_r;
  high_product_t qc_high_r;
  high_product_t is_high_r;
  sum_t          sum_i;
  sum_t          sum_q;
  sum_t          out_i;
  sum_t          out_q;

  always_ff @(posedge i_clk) begin
    ic_low_r  <= low_product(data_ic_r, cos_i_r[LOW_W-1:0]);
    ic_high_r <= high_product(data_ic_r, cos_i_r[SAMPLE_W-1:LOW_W]);
    qs_low_r  <= low_product(data_qs_r, sin_q_r[LOW_W-1:0]);
    qs_high_r <= high_product(data_qs_r, sin_q_r[SAMPLE_W-1:LOW_W]);
    qc_low_r  <= low_product(data_qc_r, cos_q_r[LOW_W-1:0]);
    qc_high_r <= high_product(data_qc_r, cos_q_r[SAMPLE_W-1:LOW_W]);
    is_low_r  <= low_product(data_is_r, sin_i_r[LOW_W-1:0]);
    is_high_r <= high_product(data_is_r, sin_i_r[SAMPLE_W-1:LOW_W]);
  end

  assign sum_i = joined(ic_high_r, ic_low_r) + joined(qs_high_r, qs_low_r) + SUM_ROUND;
  assign sum_q = joined(qc_high_r, qc_low_r) - joined(is_high_r, is_low_r) + SUM_ROUND;
  assign out_i = sum_i >>> SUM_SHIFT;
  assign out_q = sum_q >>> SUM_SHIFT;

  // SATURATION AND OUTPUT
  eslot_t  eslot_out_r;
  logic    valid_out_r;
  logic    gap_out_r;
  logic    switch_out_r;
  logic    sat_i;
  logic    sat_q;
  logic    sat_r;
  count_t  sat_count_r;
  cplx16_t data_out;

  assign sat_i = out_i > SAMPLE_MAX || out_i < SAMPLE_MIN;
  assign sat_q = out_q > SAMPLE_MAX || out_q < SAMPLE_MIN;

  always_comb begin
    data_out.i = out_i[SAMPLE_W-1:0];
    data_out.q = out_q[SAMPLE_W-1:0];
    if (sat_i) begin
      data_out.i = out_i[SUM_W-1] ? SAMPLE_MIN[SAMPLE_W-1:0] : SAMPLE_MAX[SAMPLE_W-1:0];
    end
    if (sat_q) begin
      data_out.q = out_q[SUM_W-1] ? SAMPLE_MIN[SAMPLE_W-1:0] : SAMPLE_MAX[SAMPLE_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    eslot_out_r           <= eslot_r[PIPE_DEPTH];
    eslot_out_r.slot.data <= data_out;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_out_r  <= 1'b0;
      gap_out_r    <= 1'b0;
      switch_out_r <= 1'b0;
    end else begin
      valid_out_r  <= valid_r[PIPE_DEPTH];
      gap_out_r    <= gap_r[PIPE_DEPTH];
      switch_out_r <= switch_r[PIPE_DEPTH];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r       <= 1'b0;
      sat_count_r <= '0;
    end else begin
      sat_r       <= valid_r[PIPE_DEPTH] && (sat_i || sat_q);
      sat_count_r <= sat_count_r + count_t'(sat_r);
    end
  end

  always_comb begin
    o_eslot            = eslot_out_r;
    o_eslot.slot.valid = valid_out_r;
    o_eslot.slot.gap   = gap_out_r;
    o_eslot.slot.sw    = switch_out_r;
  end

  assign o_sat_count = sat_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Full phase and increment of the slot in stage 4, rebuilt for the checks
  half_t               check_lo_3_r;
  half_t               check_lo_4_r;
  half_t               check_inc_lo_3_r;
  logic  [PHASE_W-1:0] check_inc_4_r;
  logic  [PHASE_W-1:0] check_value_4_r;
  logic                check_load_4_r;
  logic  [PHASE_W-1:0] check_phase;
  logic  [PHASE_W-1:0] check_step;
  logic  [        3:0] check_armed_r;

  always_ff @(posedge i_clk) begin
    check_lo_3_r     <= phase_lo;
    check_lo_4_r     <= check_lo_3_r;
    check_inc_lo_3_r <= inc_lo_2_r;
    check_inc_4_r    <= {inc_hi_3_r, check_inc_lo_3_r};
    check_value_4_r  <= value_3_r;
    check_load_4_r   <= load_3_r && i_rst_n;
    check_armed_r    <= i_rst_n ? {check_armed_r[2:0], 1'b1} : '0;
  end

  assign check_phase = {phase_hi_4_r, check_lo_4_r};
  assign check_step  = valid_r[4] ? check_inc_4_r : '0;

  // No phase step except the increment of the previous slot or a load
  a_phase_continuous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_armed_r[3] && !check_load_4_r
      |-> check_phase == $past(
      check_phase + check_step
  ));
  a_phase_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_armed_r[3] && check_load_4_r
      |-> check_phase == check_value_4_r);
  a_phase_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_armed_r[3:2] == 2'b01 && !check_load_4_r |-> check_phase == '0);
  // A switch slot is the first to advance the phase without the old correction
  a_switch_clears_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eslot.slot.sw && !i_loop.update
      |=> loop_fcw_r == '0);
  a_loop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_eslot.slot.sw && !i_loop.update
      |=> $stable(
      loop_fcw_r
  ));
  a_out_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_eslot.slot.valid));
  a_out_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_eslot.slot.gap, o_eslot.slot.sw}
  ));
`endif

endmodule
