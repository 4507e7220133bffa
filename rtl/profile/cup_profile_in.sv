// Profile input: k = 3m bins of a refresh pass, DC fill and taper into the transform bank.
module cup_profile_in
  import cup_pkg::*;
  import cup_profile_pkg::*;
  import cup_profile_taper_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  prof_in_t                 i_prof,
    input  logic                     i_start,    // first bin of an accepted pass, in this cycle
    input  logic     [BACKOFF_W-1:0] i_backoff,
    input  logic                     i_abort,
    output logic                     o_we,
    output logic     [   WORD_W-1:0] o_addr,
    output pword_t                   o_wdata,
    output logic                     o_busy,
    output logic                     o_done
);

  localparam int unsigned A_W = 12;
  localparam int unsigned ZERO_FIRST = M_MAX / WORD_POINTS + 1;  // word 134
  localparam int unsigned ZERO_LAST = NEG_BASE / WORD_POINTS - 1;  // word 377
  localparam int unsigned PIPE = 5;
  localparam int unsigned INPUT_SHIFT = 12;  // Q1.15 and Q1.14 products down to eight times the estimate
  localparam logic signed [32:0] INPUT_ROUND = 33'sd1 <<< (INPUT_SHIFT - 1);

  // CAPTURE STATE
  logic capture_r;
  logic busy_r;
  logic bin_in;
  logic [A_W-1:0] a_r;
  logic [1:0] r3_r;
  logic [ENTRY_W-1:0] entry_r;
  logic selected;

  assign bin_in = i_prof.valid && (i_start || capture_r);
  assign selected = bin_in && ((a_r < A_W'(ACTIVE_HALF)) ? (r3_r == 2'd1) :
      (r3_r == 2'd0 && a_r <= A_W'(ACTIVE_BINS - 2)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      capture_r <= 1'b0;
      a_r <= '0;
      r3_r <= '0;
      entry_r <= '0;
    end else if (bin_in) begin
      capture_r <= !i_prof.last;
      a_r <= a_r + 1'b1;
      r3_r <= (r3_r == 2'd2) ? 2'd0 : r3_r + 2'd1;
      if (a_r == A_W'(ACTIVE_HALF - 1)) begin
        entry_r <= ENTRY_W'(DC_ENTRY + 1);
      end else if (selected) begin
        entry_r <= entry_r + 1'b1;
      end
      if (i_prof.last) begin
        a_r <= '0;
        r3_r <= '0;
        entry_r <= '0;
      end
    end
  end

  // RAMP STEP OF THE DC FILL
  logic [BACKOFF_W-1:0] backoff_r;
  logic signed [TW_W-1:0] cos3_r;
  logic signed [TW_W-1:0] sin3_r;
  logic [ANGLE_W-1:0] angle3_r;
  table_ref_t cos3_ref_r;
  table_ref_t sin3_ref_r;
  logic signed [TW_W-1:0] cos3_magnitude_r;
  logic signed [TW_W-1:0] sin3_magnitude_r;
  logic cos3_negative_r;
  logic sin3_negative_r;

  // The step follows the backoff a few cycles later, long before the DC entry
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      backoff_r <= i_backoff;
    end
    angle3_r <= ANGLE_W'(backoff_r) * ANGLE_W'(3);
    cos3_ref_r <= cos_ref(angle3_r);
    sin3_ref_r <= sin_ref(angle3_r);
    cos3_magnitude_r <= quarter_cos(cos3_ref_r.index);
    sin3_magnitude_r <= quarter_cos(sin3_ref_r.index);
    cos3_negative_r <= cos3_ref_r.negative;
    sin3_negative_r <= sin3_ref_r.negative;
    cos3_r <= cos3_negative_r ? -cos3_magnitude_r : cos3_magnitude_r;
    sin3_r <= sin3_negative_r ? -sin3_magnitude_r : sin3_magnitude_r;
  end

  // ENTRY PIPELINE
  // The imaginary part is tapered a cycle after the real part, from its own
  // copy of the taper, so each taper register feeds the products of one part.
  logic [PIPE-1:0] valid_r;
  cplx16_t h1_r;
  logic [ENTRY_W-1:0] entry1_r;
  logic [ENTRY_W-1:0] magnitude1;
  logic [9:0] taper_index;
  logic [LOG2-1:0] point1;
  cplx16_t h2_r;
  logic [LOG2-1:0] point2_r;
  logic [15:0] taper2_r;
  logic [15:0] taper3_r;
  logic signed [15:0] im3_r;
  logic [LOG2-1:0] point3_r;
  logic signed [32:0] product_re4;
  logic [LOG2-1:0] point4_r;
  logic signed [32:0] product_re5_r;
  logic signed [32:0] product_im5;
  logic [LOG2-1:0] point5_r;
  logic taper_re_valid_unused;
  logic taper_im_valid_unused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[PIPE-2:0], selected};
    end
  end

  assign taper_index = magnitude1[9:0];
  assign magnitude1 = (entry1_r >= ENTRY_W'(DC_ENTRY)) ? entry1_r - ENTRY_W'(DC_ENTRY) :
      ENTRY_W'(DC_ENTRY) - entry1_r;
  assign point1 = (entry1_r >= ENTRY_W'(DC_ENTRY)) ? entry1_r - ENTRY_W'(DC_ENTRY) :
      entry1_r + ENTRY_W'(NEG_BASE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry1_r <= '0;
      point2_r <= '0;
      point3_r <= '0;
      point4_r <= '0;
      point5_r <= '0;
    end else begin
      entry1_r <= entry_r;
      point2_r <= point1;
      point3_r <= point2_r;
      point4_r <= point3_r;
      point5_r <= point4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    h1_r <= i_prof.h;
    h2_r <= h1_r;
    taper2_r <= TAPER[taper_index];
    taper3_r <= taper2_r;
    im3_r <= h2_r.q;
    product_re5_r <= product_re4;
  end

  // TAPER PRODUCTS
  cup_mul_split #(
      .A_W      (16),
      .B_W      (16),
      .A_SIGNED (1'b1),
      .B_SIGNED (1'b0),
      .PRODUCT_W(33)
  ) u_taper_re (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid_r[1]),
      .i_a      (h2_r.i),
      .i_b      (taper2_r),
      .i_addend (INPUT_ROUND),
      .o_valid  (taper_re_valid_unused),
      .o_product(product_re4)
  );

  cup_mul_split #(
      .A_W      (16),
      .B_W      (16),
      .A_SIGNED (1'b1),
      .B_SIGNED (1'b0),
      .PRODUCT_W(33)
  ) u_taper_im (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid_r[2]),
      .i_a      (im3_r),
      .i_b      (taper3_r),
      .i_addend (INPUT_ROUND),
      .o_valid  (taper_im_valid_unused),
      .o_product(product_im5)
  );

  // Tapered entry, 8 times the estimate
  pcplx_t tapered;

  assign tapered.re = DATA_W'(product_re5_r >>> INPUT_SHIFT);
  assign tapered.im = DATA_W'(product_im5 >>> INPUT_SHIFT);

  // GROUPING
  // Points fill a word in fours. Word 0 holds the DC entry, which needs the
  // entry of m = 1 first, so that word is written last. The last entry of
  // the positive side (point 533) closes its word with two zero points.
  logic entry_we;
  pcplx_t [WORD_POINTS-2:0] held_r;
  pcplx_t [WORD_POINTS-2:0] word0_r;
  logic word0_full_r;
  logic entry_closes;
  logic entry_word0;
  pword_t entry_word;

  assign entry_closes = point5_r[1:0] == 2'd3 || point5_r == LOG2'(M_MAX);
  assign entry_word0 = point5_r[LOG2-1:2] == '0;
  assign entry_we = valid_r[4] && entry_closes && !entry_word0;

  always_comb begin
    entry_word = {tapered, held_r};
    if (point5_r[1:0] != 2'd3) begin
      entry_word = '0;
      for (int slot = 0; slot < WORD_POINTS - 1; slot++) begin
        if (2'(slot) < point5_r[1:0]) begin
          entry_word[slot] = held_r[slot];
        end else if (2'(slot) == point5_r[1:0]) begin
          entry_word[slot] = tapered;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      held_r <= '0;
      word0_full_r <= 1'b0;
    end else if (valid_r[4]) begin
      if (entry_closes) begin
        held_r <= '0;
      end else begin
        held_r[point5_r[1:0]] <= tapered;
      end
      if (entry_word0 && entry_closes) begin
        word0_r <= entry_word[WORD_POINTS-1:1];
        word0_full_r <= 1'b1;
      end
    end
  end

  // DC FILL
  // H(0) = (H(-3) exp(-j theta3) + H(3) exp(j theta3)) / 2, scaled by 8 as the
  // tapered entries, with the taper at 1. Its four products go through one
  // 17 x 9 multiplier as eight partial products, a byte of the ramp step each,
  // because four multipliers on the same ramp registers missed the clock.
  localparam int unsigned PART_W = 3;

  cplx16_t below_r;
  cplx16_t above_r;
  logic dc_go_r;
  logic sums_valid_r;
  logic signed [16:0] sum_re_r;
  logic signed [16:0] diff_im_r;
  logic signed [16:0] sum_im_r;
  logic signed [16:0] diff_re_r;
  logic parts_run_r;
  logic [PART_W-1:0] part_r;  // rc, is, ic, rs, each low byte then high byte
  logic operand_valid_r;
  logic operand_last_r;
  logic operand_high_r;
  logic operand_im_r;
  logic signed [16:0] sample_operand_r;
  logic signed [8:0] ramp_operand_r;
  logic product_valid_r;
  logic product_last_r;
  logic product_high_r;
  logic product_im_r;
  logic signed [25:0] part_product_r;
  logic term_valid_r;
  logic term_last_r;
  logic signed [32:0] term_re_r;  // the partial product in its own part, zero in the other
  logic signed [32:0] term_im_r;
  logic sum_last_r;
  logic signed [32:0] dc_sum_re_r;
  logic signed [32:0] dc_sum_im_r;
  logic signed [32:0] part_term;
  logic signed [TW_W-1:0] ramp_step;
  logic dc_busy;
  pcplx_t dc_r;
  logic dc_ready_r;
  logic dc_done_r;
  logic dc_pending_r;
  logic dc_write;

  always_ff @(posedge i_clk) begin
    if (valid_r[0] && entry1_r == ENTRY_W'(DC_ENTRY - 1)) begin
      below_r <= h1_r;
    end
    if (valid_r[0] && entry1_r == ENTRY_W'(DC_ENTRY + 1)) begin
      above_r <= h1_r;
    end
    sum_re_r  <= 17'(below_r.i) + 17'(above_r.i);
    diff_im_r <= 17'(below_r.q) - 17'(above_r.q);
    sum_im_r  <= 17'(below_r.q) + 17'(above_r.q);
    diff_re_r <= 17'(above_r.i) - 17'(below_r.i);
  end

  // operands of the partial product, then the product, then its sum
  assign ramp_step = part_r[1] ? sin3_r : cos3_r;
  assign part_term = product_high_r ? (33'(part_product_r) <<< 8) : 33'(part_product_r);

  always_ff @(posedge i_clk) begin
    case (part_r[2:1])
      2'd0: sample_operand_r <= sum_re_r;
      2'd1: sample_operand_r <= diff_im_r;
      2'd2: sample_operand_r <= sum_im_r;
      default: sample_operand_r <= diff_re_r;
    endcase
    ramp_operand_r <= part_r[0] ? 9'($signed(
        ramp_step[TW_W-1:8]
    )) : $signed(
        {1'b0, ramp_step[7:0]}
    );
    operand_high_r <= part_r[0];
    operand_im_r <= part_r[2];
    part_product_r <= sample_operand_r * ramp_operand_r;
    product_high_r <= operand_high_r;
    product_im_r <= operand_im_r;
    term_re_r <= product_im_r ? '0 : part_term;
    term_im_r <= product_im_r ? part_term : '0;
    if (sums_valid_r) begin
      dc_sum_re_r <= INPUT_ROUND;
      dc_sum_im_r <= INPUT_ROUND;
    end else if (term_valid_r) begin
      dc_sum_re_r <= dc_sum_re_r + term_re_r;
      dc_sum_im_r <= dc_sum_im_r + term_im_r;
    end
    if (sum_last_r) begin
      dc_r.re <= DATA_W'(dc_sum_re_r >>> INPUT_SHIFT);
      dc_r.im <= DATA_W'(dc_sum_im_r >>> INPUT_SHIFT);
    end
  end

  assign dc_busy = dc_go_r || sums_valid_r || parts_run_r || operand_valid_r || product_valid_r ||
      term_valid_r || sum_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      dc_go_r <= 1'b0;
      sums_valid_r <= 1'b0;
      parts_run_r <= 1'b0;
      part_r <= '0;
      operand_valid_r <= 1'b0;
      operand_last_r <= 1'b0;
      product_valid_r <= 1'b0;
      product_last_r <= 1'b0;
      term_valid_r <= 1'b0;
      term_last_r <= 1'b0;
      sum_last_r <= 1'b0;
      dc_ready_r <= 1'b0;
      dc_pending_r <= 1'b0;
    end else begin
      dc_go_r <= valid_r[0] && entry1_r == ENTRY_W'(DC_ENTRY + 1);
      sums_valid_r <= dc_go_r;
      if (sums_valid_r) begin
        parts_run_r <= 1'b1;
        part_r <= '0;
      end else if (parts_run_r) begin
        part_r <= part_r + 1'b1;
        parts_run_r <= part_r != '1;
      end
      operand_valid_r <= parts_run_r;
      operand_last_r <= parts_run_r && part_r == '1;
      product_valid_r <= operand_valid_r;
      product_last_r <= operand_last_r;
      term_valid_r <= product_valid_r;
      term_last_r <= product_last_r;
      sum_last_r <= term_last_r;
      if (sum_last_r) begin
        dc_ready_r <= 1'b1;
      end
      if (dc_ready_r && word0_full_r && !dc_done_r && !dc_write) begin
        dc_pending_r <= 1'b1;
      end else if (dc_write) begin
        dc_pending_r <= 1'b0;
      end
    end
  end

  // ZERO PADDING
  logic [WORD_W-1:0] zero_addr_r;
  logic zero_left_r;
  logic zero_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      zero_addr_r <= WORD_W'(ZERO_FIRST);
      zero_left_r <= 1'b0;
    end else if (i_start) begin
      zero_addr_r <= WORD_W'(ZERO_FIRST);
      zero_left_r <= 1'b1;
    end else if (zero_write) begin
      zero_addr_r <= zero_addr_r + 1'b1;
      zero_left_r <= zero_addr_r != WORD_W'(ZERO_LAST);
    end
  end

  // WRITE PORT
  assign dc_write   = !entry_we && dc_pending_r;
  assign zero_write = !entry_we && !dc_pending_r && zero_left_r && busy_r;

  always_comb begin
    o_we = entry_we || dc_write || zero_write;
    o_addr = zero_addr_r;
    o_wdata = '0;
    if (entry_we) begin
      o_addr  = point5_r[LOG2-1:2];
      o_wdata = entry_word;
    end else if (dc_write) begin
      o_addr  = '0;
      o_wdata = {word0_r, dc_r};
    end
  end

  // COMPLETION
  logic finish;

  assign finish = busy_r && !capture_r && !i_start && valid_r == '0 && dc_done_r &&
      !dc_pending_r && !zero_left_r && !dc_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r <= 1'b0;
      dc_done_r <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_done <= finish;
      if (i_start) begin
        busy_r <= 1'b1;
        dc_done_r <= 1'b0;
      end else if (finish) begin
        busy_r <= 1'b0;
      end
      if (dc_write) begin
        dc_done_r <= 1'b1;
      end
    end
  end

  assign o_busy = busy_r;

  // Only the stream's flags, estimate and bin are used here
  logic unused_prof;

  assign unused_prof = ^{i_prof.tag, i_prof.refresh, magnitude1[ENTRY_W-1]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_start_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_prof.valid && i_prof.first);
  a_bin_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bin_in |-> i_prof.bin == ((a_r < A_W'(ACTIVE_HALF)) ? a_r + A_W'(FFT_N - ACTIVE_HALF) :
      a_r - A_W'(ACTIVE_HALF - 1)));
  a_last_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bin_in && i_prof.last |-> a_r == A_W'(ACTIVE_BINS - 1));
  a_dc_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> dc_done_r);
`endif

endmodule
