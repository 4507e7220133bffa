// Tap powers of one profile, their sum over the search span, and the accumulators of the frame's groups.
module cup_profile_power
  import cup_pkg::*;
  import cup_profile_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_abort,
    input  logic                     i_start,
    input  logic                     i_first,       // first profile of its group: overwrite
    input  logic                     i_group,
    output logic                     o_rd_en,
    output logic   [     WORD_W-1:0] o_rd_addr,
    input  pword_t                   i_rd_data,
    output logic                     o_busy,
    output logic                     o_done,
    output logic   [   WEIGHT_W-1:0] o_weight,
    input  logic                     i_eval_en,
    input  logic                     i_eval_group,
    input  logic   [     WORD_W-1:0] i_eval_addr,
    output acc_t   [WORD_POINTS-1:0] o_eval_data
);

  localparam int unsigned PIPE = 8;
  localparam int unsigned HIGH_W = ACC_W - LANE_W;
  localparam int unsigned WEIGHT_LANE_W = WEIGHT_W / 2;

  // SCHEDULE
  // The accumulator word of a pair of taps is read in an even cycle and
  // written back in an odd one, so the one-port RAM sees one access a cycle.
  logic busy_r;
  logic phase_r;
  logic first_r;
  logic group_r;
  logic [WORD_W-1:0] word_r;
  logic [PIPE-1:0] live_r;
  logic [WORD_W-1:0] addr_r[PIPE];

  logic issued_all_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r <= 1'b0;
      phase_r <= 1'b0;
      word_r <= '0;
      issued_all_r <= 1'b0;
      first_r <= 1'b0;
      group_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      phase_r <= 1'b0;
      word_r <= '0;
      issued_all_r <= 1'b0;
      first_r <= i_first;
      group_r <= i_group;
    end else if (busy_r) begin
      phase_r <= !phase_r;
      if (!phase_r && !issued_all_r) begin
        word_r <= word_r + 1'b1;
        issued_all_r <= word_r == WORD_W'(WORDS - 1);
      end
      if (issued_all_r && live_r == '0) begin
        busy_r <= 1'b0;
      end
    end
  end

  logic read_now;

  assign read_now = busy_r && !phase_r && !issued_all_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[PIPE-2:0], read_now};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < PIPE; stage++) begin
        addr_r[stage] <= '0;
      end
    end else begin
      addr_r[0] <= word_r;
      for (int stage = 1; stage < PIPE; stage++) begin
        addr_r[stage] <= addr_r[stage-1];
      end
    end
  end

  assign o_rd_en   = read_now;
  assign o_rd_addr = word_r;

  // ACCUMULATOR RAMS, one a group
  logic acc_en;
  logic acc_we;
  logic acc_group;
  logic [WORD_W-1:0] acc_addr;
  acc_t [WORD_POINTS-1:0] acc_wdata;
  acc_t [WORD_POINTS-1:0] acc_rdata;
  acc_t [GROUPS-1:0][WORD_POINTS-1:0] bank_rdata;
  logic read_group_r;

  always_comb begin
    acc_en    = i_eval_en && !busy_r;
    acc_we    = 1'b0;
    acc_group = i_eval_group;
    acc_addr  = i_eval_addr;
    if (read_now) begin
      acc_en    = 1'b1;
      acc_group = group_r;
      acc_addr  = word_r;
    end else if (live_r[6]) begin
      acc_en    = 1'b1;
      acc_we    = 1'b1;
      acc_group = group_r;
      acc_addr  = addr_r[6];
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_bank
    cup_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(WORD_POINTS * ACC_W)
    ) u_acc (
        .i_clk  (i_clk),
        .i_en   (i_rst_n && acc_en && acc_group == 1'(group)),
        .i_we   (acc_we),
        .i_addr (acc_addr),
        .i_wdata(acc_wdata),
        .o_rdata(bank_rdata[group])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_group_r <= 1'b0;
    end else if (acc_en && !acc_we) begin
      read_group_r <= acc_group;
    end
  end

  assign acc_rdata   = bank_rdata[read_group_r];
  assign o_eval_data = acc_rdata;

  // TAP VALUE, round(x / 4) saturated to 16 bits
  localparam int unsigned TAP_SHIFT = 2;
  localparam logic signed [DATA_W:0] TAP_ROUND = (DATA_W + 1)'(1) <<< (TAP_SHIFT - 1);

  function automatic sample_t to_sample(pdata_t value);
    logic signed [DATA_W-2:0] rounded;
    rounded = (DATA_W - 1)'(($signed({value[DATA_W-1], value}) + TAP_ROUND) >>> TAP_SHIFT);
    if (rounded > 19'sd32767) begin
      return 16'sd32767;
    end else if (rounded < -19'sd32767) begin
      return -16'sd32767;
    end
    return sample_t'(rounded);
  endfunction

  cplx16_t [WORD_POINTS-1:0] tap1_r;
  acc_t [WORD_POINTS-1:0] old1_r;
  logic [31:0] square_re2_r[WORD_POINTS];
  logic [31:0] square_im2_r[WORD_POINTS];
  acc_t [WORD_POINTS-1:0] old2_r;
  logic [31:0] power3_r[WORD_POINTS];
  acc_t [WORD_POINTS-1:0] old3_r;

  always_ff @(posedge i_clk) begin
    for (int half = 0; half < WORD_POINTS; half++) begin
      tap1_r[half].i <= to_sample(i_rd_data[half].re);
      tap1_r[half].q <= to_sample(i_rd_data[half].im);
      old1_r[half] <= first_r ? '0 : acc_rdata[half];
      square_re2_r[half] <= 32'($signed(tap1_r[half].i) * $signed(tap1_r[half].i));
      square_im2_r[half] <= 32'($signed(tap1_r[half].q) * $signed(tap1_r[half].q));
      power3_r[half] <= square_re2_r[half] + square_im2_r[half];
    end
    old2_r <= old1_r;
    old3_r <= old2_r;
  end

  // ACCUMULATE, low lane then high lane
  logic [LANE_W:0] low4_r[WORD_POINTS];
  logic [HIGH_W-1:0] old_high4_r[WORD_POINTS];
  logic [31:LANE_W] power_high4_r[WORD_POINTS];
  acc_t [WORD_POINTS-1:0] new5_r;

  always_ff @(posedge i_clk) begin
    for (int half = 0; half < WORD_POINTS; half++) begin
      low4_r[half] <= {1'b0, old3_r[half][LANE_W-1:0]} + {1'b0, power3_r[half][LANE_W-1:0]};
      old_high4_r[half] <= old3_r[half][ACC_W-1:LANE_W];
      power_high4_r[half] <= power3_r[half][31:LANE_W];
      new5_r[half] <= {
        old_high4_r[half] + HIGH_W'(power_high4_r[half]) + HIGH_W'(low4_r[half][LANE_W]),
        low4_r[half][LANE_W-1:0]
      };
    end
    acc_wdata <= new5_r;
  end

  // SPAN WEIGHT
  // Point 4j + q holds tap bitrev9(j) + 512 bitrev2(q). The span powers of a
  // word are summed in pairs, and the two pair sums enter the weight in
  // consecutive cycles, through a low lane and a high lane one cycle behind.
  localparam int unsigned PAIR_SUM_W = 33;

  logic [WORD_POINTS-1:0] in_span;
  logic [PAIR_SUM_W-1:0] span_pair_r[2];
  logic [PAIR_SUM_W-1:0] second_pair_r;
  logic second_add_r;
  logic weight_add;
  logic [PAIR_SUM_W-1:0] weight_value;
  logic [WEIGHT_LANE_W-1:0] weight_low_r;
  logic weight_carry_r;
  logic [PAIR_SUM_W-WEIGHT_LANE_W-1:0] value_high_r;
  logic high_add_r;
  logic [WEIGHT_LANE_W-1:0] weight_high_r;

  always_comb begin
    for (int quarter = 0; quarter < WORD_POINTS; quarter++) begin
      logic [LOG2-1:0] tap;
      tap = {quarter[0], quarter[1], bitrev9(addr_r[3])};
      in_span[quarter] = tap <= LOG2'(SPAN_LAST) || tap >= LOG2'(POINTS + SPAN_FIRST);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      span_pair_r[pair] <= (in_span[2*pair] ? PAIR_SUM_W'(power3_r[2*pair]) : '0) +
          (in_span[2*pair+1] ? PAIR_SUM_W'(power3_r[2*pair+1]) : '0);
    end
    if (live_r[4]) begin
      second_pair_r <= span_pair_r[1];
    end
  end

  assign weight_add   = live_r[4] || second_add_r;
  assign weight_value = live_r[4] ? span_pair_r[0] : second_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      second_add_r <= 1'b0;
      high_add_r <= 1'b0;
      weight_low_r <= '0;
      weight_carry_r <= 1'b0;
      weight_high_r <= '0;
    end else begin
      second_add_r <= live_r[4];
      high_add_r   <= weight_add;
      if (weight_add) begin
        {weight_carry_r, weight_low_r} <= {1'b0, weight_low_r} +
            (WEIGHT_LANE_W + 1)'(weight_value[WEIGHT_LANE_W-1:0]);
        value_high_r <= weight_value[PAIR_SUM_W-1:WEIGHT_LANE_W];
      end
      if (high_add_r) begin
        weight_high_r <= weight_high_r + WEIGHT_LANE_W'(value_high_r) + WEIGHT_LANE_W'(weight_carry_r);
      end
    end
  end

  assign o_weight = {weight_high_r, weight_low_r};

  // COMPLETION
  logic busy_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_q_r <= 1'b0;
    end else begin
      busy_q_r <= busy_r;
    end
  end

  assign o_done = busy_q_r && !busy_r;

  assign o_busy = busy_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_write_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[6] |-> !read_now);
  a_eval_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eval_en |-> !busy_r);
`endif

endmodule
