// In-place radix-2 inverse transform of 2,048 points in one bank of four points a word.
module cup_profile_fft
  import cup_pkg::*;
  import cup_profile_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_abort,
    input  logic                i_load_we,     // while idle
    input  logic   [WORD_W-1:0] i_load_addr,
    input  pword_t              i_load_wdata,
    input  logic                i_start,
    output logic                o_busy,
    output logic                o_done,        // points in bit-reversed order
    input  logic                i_rd_en,       // while idle
    input  logic   [WORD_W-1:0] i_rd_addr,
    output pword_t              o_rd_data
);

  localparam int unsigned STAGE_W = 4;
  localparam int unsigned LAST_STAGE = 9;  // the last two radix-2 stages, inside each word
  localparam int unsigned PAIRS = WORDS / 2;
  localparam int unsigned CYCLE_W = 11;
  localparam int unsigned PAIR_CYCLES = 4 * (PAIRS + 3);  // reads of every pair, then the last writes
  localparam int unsigned WORD_CYCLES = 2 * (WORDS + 2);
  localparam int unsigned LOW_W = DATA_W - TW_W;  // unsigned low part of a split product
  localparam int unsigned TW_FRAC = 14;
  localparam logic signed [22:0] MUL_ROUND = 23'sd1 <<< (TW_FRAC - 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_NEXT
  } state_e;

  // STAGE SEQUENCER
  // A pair stage repeats four cycles per pair of words: read the first word,
  // read the second, write the first word of the pair three periods back,
  // write its second word. The last stage reads a word in even cycles and
  // writes it back in odd ones.
  state_e state_r;
  logic [STAGE_W-1:0] stage_r;
  logic [CYCLE_W-1:0] count_r;
  logic final_stage;
  logic run_end;

  assign final_stage = stage_r == STAGE_W'(LAST_STAGE);
  assign run_end = count_r == (final_stage ? CYCLE_W'(WORD_CYCLES - 1) : CYCLE_W'(PAIR_CYCLES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_IDLE;
      stage_r <= '0;
      count_r <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_RUN;
            stage_r <= '0;
            count_r <= '0;
          end
        end
        ST_RUN: begin
          count_r <= count_r + 1'b1;
          if (run_end) begin
            state_r <= final_stage ? ST_IDLE : ST_NEXT;
            o_done  <= final_stage;
          end
        end
        ST_NEXT: begin
          state_r <= ST_RUN;
          stage_r <= stage_r + 1'b1;
          count_r <= '0;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_busy = state_r != ST_IDLE;

  // PAIR ADDRESSES
  logic running;
  logic [CYCLE_W-3:0] period;
  logic [1:0] slot;
  logic [WORD_W-2:0] pair;
  logic [WORD_W-1:0] span_words;
  logic [WORD_W-1:0] low_mask;
  logic [WORD_W-1:0] first_word;
  logic pair_read;
  logic [WORD_W-1:0] word;
  logic word_read;

  assign running = state_r == ST_RUN;
  assign period = count_r[CYCLE_W-1:2];
  assign slot = count_r[1:0];
  assign pair = period[WORD_W-2:0];
  assign span_words = WORD_W'(1) << (STAGE_W'(LAST_STAGE - 1) - stage_r);
  assign low_mask = span_words - 1'b1;
  assign first_word = ((WORD_W'(pair) & ~low_mask) << 1) | (WORD_W'(pair) & low_mask);
  assign pair_read = running && !final_stage && period < (CYCLE_W - 2)'(PAIRS) && !slot[1];
  assign word = count_r[WORD_W:1];
  assign word_read = running && final_stage && !count_r[0] && count_r < CYCLE_W'(2 * WORDS);

  // BANK
  logic bank_en;
  logic bank_we;
  logic [WORD_W-1:0] bank_addr;
  pword_t bank_wdata;
  pword_t bank_rdata;
  logic write_en;
  logic [WORD_W-1:0] write_addr;
  pword_t write_data;

  always_comb begin
    bank_en = 1'b0;
    bank_we = 1'b0;
    bank_addr = first_word;
    bank_wdata = write_data;
    if (!o_busy) begin
      bank_en = i_load_we || i_rd_en;
      bank_we = i_load_we;
      bank_addr = i_load_we ? i_load_addr : i_rd_addr;
      bank_wdata = i_load_wdata;
    end else if (pair_read) begin
      bank_en   = 1'b1;
      bank_addr = slot[0] ? (first_word | span_words) : first_word;
    end else if (word_read) begin
      bank_en   = 1'b1;
      bank_addr = word;
    end else if (write_en) begin
      bank_en   = 1'b1;
      bank_we   = 1'b1;
      bank_addr = write_addr;
    end
  end

  cup_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH($bits(pword_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && bank_en),
      .i_we   (bank_we),
      .i_addr (bank_addr),
      .i_wdata(bank_wdata),
      .o_rdata(bank_rdata)
  );

  assign o_rd_data = bank_rdata;

  function automatic pdata_t halve(logic signed [DATA_W:0] value);
    return pdata_t'((value + (DATA_W + 1)'(1)) >>> 1);
  endfunction

  function automatic pcplx_t half_sum(pcplx_t a, pcplx_t b);
    return
    '{
        re: halve((DATA_W + 1)'(a.re) + (DATA_W + 1)'(b.re)),
        im: halve((DATA_W + 1)'(a.im) + (DATA_W + 1)'(b.im))
    }
    ;
  endfunction

  function automatic pcplx_t half_difference(pcplx_t a, pcplx_t b);
    return
    '{
        re: halve((DATA_W + 1)'(a.re) - (DATA_W + 1)'(b.re)),
        im: halve((DATA_W + 1)'(a.im) - (DATA_W + 1)'(b.im))
    }
    ;
  endfunction

  // FEED
  // The two words of a pair give four butterflies, fed one a cycle.
  logic first_data_r;
  logic second_data_r;
  pword_t first_r;
  pword_t upper_r;  // rotated a point each fed butterfly, so point 0 is fed
  pword_t lower_r;
  logic [WORD_W-1:0] pair_word_r[2];
  logic [WORD_W-1:0] feed_word_r;
  logic [3:0] feed_r;  // one-hot butterfly in feed
  logic [1:0] feed_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      first_data_r <= 1'b0;
      second_data_r <= 1'b0;
      feed_r <= '0;
    end else begin
      first_data_r <= pair_read && !slot[0];
      second_data_r <= pair_read && slot[0];
      feed_r <= {feed_r[2:0], second_data_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_word_r[0] <= '0;
      pair_word_r[1] <= '0;
      feed_word_r <= '0;
    end else begin
      pair_word_r[0] <= first_word;
      pair_word_r[1] <= pair_word_r[0];
      if (second_data_r) begin
        feed_word_r <= pair_word_r[1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_data_r) begin
      first_r <= bank_rdata;
    end
    if (second_data_r) begin
      upper_r <= first_r;
      lower_r <= bank_rdata;
    end else if (feed_r != '0) begin
      upper_r <= {upper_r[0], upper_r[WORD_POINTS-1:1]};
      lower_r <= {lower_r[0], lower_r[WORD_POINTS-1:1]};
    end
  end

  always_comb begin
    feed_index = '0;
    for (int index = 0; index < 4; index++) begin
      if (feed_r[index]) begin
        feed_index = 2'(index);
      end
    end
  end

  // TWIDDLES
  // The twiddles of a pair's four butterflies are looked up in three stages
  // (table entry, table, sign) that start at the pair's second read, so each
  // is ready when its butterfly is fed. The first butterfly takes the word
  // being read, the other three the word held from that read.
  logic [LOG2-1:0] half_mask;
  logic twiddle_start;
  logic [1:0] twiddle_next_r;  // butterflies 1 and 2 of the pair in the entry stage, else 3
  logic [WORD_W-1:0] twiddle_word_r;
  logic [WORD_W-1:0] twiddle_word;
  logic [1:0] twiddle_index;
  logic [ANGLE_W-1:0] twiddle_angle;
  table_ref_t cos_ref_r;
  table_ref_t sin_ref_r;
  logic cos_negative_r;
  logic sin_negative_r;
  logic signed [TW_W-1:0] cos_magnitude_r;
  logic signed [TW_W-1:0] sin_magnitude_r;

  assign half_mask = (LOG2'(span_words) << 2) - 1'b1;
  assign twiddle_start = pair_read && slot[0];
  assign twiddle_word = twiddle_start ? first_word : twiddle_word_r;

  always_comb begin
    twiddle_index = 2'd3;
    if (twiddle_start) begin
      twiddle_index = 2'd0;
    end else if (twiddle_next_r[0]) begin
      twiddle_index = 2'd1;
    end else if (twiddle_next_r[1]) begin
      twiddle_index = 2'd2;
    end
  end

  assign twiddle_angle = ANGLE_W'({twiddle_word, twiddle_index} & half_mask) << (stage_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      twiddle_next_r <= '0;
    end else begin
      twiddle_next_r <= {twiddle_next_r[0], twiddle_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      twiddle_word_r <= '0;
    end else if (twiddle_start) begin
      twiddle_word_r <= first_word;
    end
  end

  always_ff @(posedge i_clk) begin
    cos_ref_r <= cos_ref(twiddle_angle);
    sin_ref_r <= sin_ref(twiddle_angle);
    cos_magnitude_r <= quarter_cos(cos_ref_r.index);
    sin_magnitude_r <= quarter_cos(sin_ref_r.index);
    cos_negative_r <= cos_ref_r.negative;
    sin_negative_r <= sin_ref_r.negative;
  end

  // BUTTERFLY, one a cycle
  logic [2:0] live_r;
  pcplx_t sum_r[3];
  pcplx_t diff_r;
  logic signed [TW_W-1:0] cos_r;
  logic signed [TW_W-1:0] sin_r;
  logic signed [TW_W-1:0] minus_cos_r;  // for high_ic alone, so cos_r drives fewer products
  logic signed [TW_W-1:0] minus_sin_r;  // for high_is alone

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[1:0], feed_r != '0};
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r[0] <= half_sum(upper_r[0], lower_r[0]);
    diff_r <= half_difference(upper_r[0], lower_r[0]);
    cos_r <= cos_negative_r ? -cos_magnitude_r : cos_magnitude_r;
    sin_r <= sin_negative_r ? -sin_magnitude_r : sin_magnitude_r;
    minus_cos_r <= cos_negative_r ? cos_magnitude_r : -cos_magnitude_r;
    minus_sin_r <= sin_negative_r ? sin_magnitude_r : -sin_magnitude_r;
    for (int stage = 1; stage < 3; stage++) begin
      sum_r[stage] <= sum_r[stage-1];
    end
  end

  // TWIDDLE PRODUCTS
  // The difference is split into a signed high part of 16 bits and an
  // unsigned low part, and the twiddle of a high part into a signed high
  // byte and an unsigned low byte, so every product is at most 16 x 9.
  logic signed [15:0] re_high;
  logic signed [15:0] im_high;
  logic signed [23:0] rc_high_r;  // high part times the twiddle's high byte
  logic signed [23:0] is_high_r;
  logic signed [23:0] rs_high_r;
  logic signed [23:0] ic_high_r;
  logic signed [24:0] rc_low_r;  // high part times the twiddle's low byte
  logic signed [24:0] is_low_r;
  logic signed [24:0] rs_low_r;
  logic signed [24:0] ic_low_r;
  logic signed [20:0] low_rc_r;
  logic signed [20:0] low_is_r;
  logic signed [20:0] low_rs_r;
  logic signed [20:0] low_ic_r;

  assign re_high = $signed(diff_r.re[DATA_W-1:LOW_W]);
  assign im_high = $signed(diff_r.im[DATA_W-1:LOW_W]);

  // Bytes of the twiddles, the high one signed and the low one unsigned
  logic signed [8:0] cos_high;
  logic signed [8:0] cos_low;
  logic signed [8:0] sin_high;
  logic signed [8:0] sin_low;
  logic signed [8:0] minus_cos_high;
  logic signed [8:0] minus_cos_low;
  logic signed [8:0] minus_sin_high;
  logic signed [8:0] minus_sin_low;

  assign cos_high = 9'($signed(cos_r[TW_W-1:8]));
  assign cos_low = $signed({1'b0, cos_r[7:0]});
  assign sin_high = 9'($signed(sin_r[TW_W-1:8]));
  assign sin_low = $signed({1'b0, sin_r[7:0]});
  assign minus_cos_high = 9'($signed(minus_cos_r[TW_W-1:8]));
  assign minus_cos_low = $signed({1'b0, minus_cos_r[7:0]});
  assign minus_sin_high = 9'($signed(minus_sin_r[TW_W-1:8]));
  assign minus_sin_low = $signed({1'b0, minus_sin_r[7:0]});

  always_ff @(posedge i_clk) begin
    rc_high_r <= re_high * cos_high;
    is_high_r <= im_high * minus_sin_high;
    rs_high_r <= re_high * sin_high;
    ic_high_r <= im_high * minus_cos_high;
    rc_low_r  <= re_high * cos_low;
    is_low_r  <= im_high * minus_sin_low;
    rs_low_r  <= re_high * sin_low;
    ic_low_r  <= im_high * minus_cos_low;
    low_rc_r  <= $signed({1'b0, diff_r.re[LOW_W-1:0]}) * cos_r;
    low_is_r  <= $signed({1'b0, diff_r.im[LOW_W-1:0]}) * sin_r;
    low_rs_r  <= $signed({1'b0, diff_r.re[LOW_W-1:0]}) * sin_r;
    low_ic_r  <= $signed({1'b0, diff_r.im[LOW_W-1:0]}) * cos_r;
  end

  // PARTIAL SUMS
  logic signed [32:0] part_high_re_r;
  logic signed [32:0] part_high_im_r;
  logic signed [22:0] part_low_re_r;
  logic signed [22:0] part_low_im_r;

  always_ff @(posedge i_clk) begin
    part_high_re_r <= (33'(rc_high_r) <<< 8) + 33'(rc_low_r) + (33'(is_high_r) <<< 8) + 33'(is_low_r);
    part_high_im_r <= (33'(rs_high_r) <<< 8) + 33'(rs_low_r) - (33'(ic_high_r) <<< 8) - 33'(ic_low_r);
    part_low_re_r <= 23'(low_rc_r) - 23'(low_is_r) + MUL_ROUND;
    part_low_im_r <= 23'(low_rs_r) + 23'(low_ic_r) + MUL_ROUND;
  end

  // ROTATED DIFFERENCE, round((16 high + low) / 2^14)
  pcplx_t rotated;

  assign rotated.re = DATA_W'((part_high_re_r + 33'(part_low_re_r >>> LOW_W)) >>> (TW_FRAC - LOW_W));
  assign rotated.im = DATA_W'((part_high_im_r + 33'(part_low_im_r >>> LOW_W)) >>> (TW_FRAC - LOW_W));

  // COLLECTOR
  // live_r[2] marks a butterfly whose sum and rotated difference are ready.
  // The four of a pair go to the write buffer together, and the rotated
  // word is held one more cycle for its own write slot.
  logic pair_done;
  logic pair_write_first;
  logic pair_write_second;
  logic hold_valid_r;
  logic [1:0] out_index_r[3];
  logic [WORD_W-1:0] out_word_r[3];

  assign pair_done = live_r[2] && out_index_r[2] == 2'd3;

  pcplx_t [WORD_POINTS-2:0] sums_r;  // the first three of a pair
  pcplx_t [WORD_POINTS-2:0] rotated_r;
  pword_t write_sums_r;
  pword_t write_rotated_r;
  pword_t hold_rotated_r;
  logic [WORD_W-1:0] write_word_r;
  logic [WORD_W-1:0] hold_word_r;
  logic write_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < 3; stage++) begin
        out_index_r[stage] <= '0;
        out_word_r[stage]  <= '0;
      end
      write_word_r <= '0;
      hold_word_r  <= '0;
    end else begin
      out_index_r[0] <= feed_index;
      out_word_r[0]  <= feed_word_r;
      for (int stage = 1; stage < 3; stage++) begin
        out_index_r[stage] <= out_index_r[stage-1];
        out_word_r[stage]  <= out_word_r[stage-1];
      end
      if (pair_done) begin
        write_word_r <= out_word_r[2];
      end
      if (pair_write_first) begin
        hold_word_r <= write_word_r | span_words;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (live_r[2] && out_index_r[2] != 2'd3) begin
      sums_r[out_index_r[2]] <= sum_r[2];
      rotated_r[out_index_r[2]] <= rotated;
    end
    if (pair_done) begin
      write_sums_r <= {sum_r[2], sums_r[2:0]};
      write_rotated_r <= {rotated, rotated_r[2:0]};
    end
    if (pair_write_first) begin
      hold_rotated_r <= write_rotated_r;
    end
  end

  // WRITE SLOTS

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || state_r != ST_RUN) begin
      write_full_r <= 1'b0;
    end else if (pair_done) begin
      write_full_r <= 1'b1;
    end else if (pair_write_second) begin
      write_full_r <= 1'b0;
    end
  end

  assign pair_write_first  = running && !final_stage && slot == 2'd2 && write_full_r && !pair_done;
  assign pair_write_second = running && !final_stage && slot == 2'd3 && hold_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= pair_write_first;
    end
  end

  // LAST STAGE, both radix-2 steps inside the word with twiddles 1 and j
  pword_t inner_r;
  pword_t outer_r;
  logic [WORD_W-1:0] inner_word_r;
  logic [WORD_W-1:0] outer_word_r;
  logic read_valid_r;
  logic inner_valid_r;
  logic outer_valid_r;
  pcplx_t odd_difference;

  assign odd_difference = half_difference(bank_rdata[1], bank_rdata[3]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      read_valid_r  <= 1'b0;
      inner_valid_r <= 1'b0;
      outer_valid_r <= 1'b0;
    end else begin
      read_valid_r  <= word_read;
      inner_valid_r <= read_valid_r;
      outer_valid_r <= inner_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inner_word_r <= '0;
      outer_word_r <= '0;
    end else begin
      inner_word_r <= word;
      outer_word_r <= inner_word_r;
    end
  end

  always_ff @(posedge i_clk) begin
    inner_r[0] <= half_sum(bank_rdata[0], bank_rdata[2]);
    inner_r[2] <= half_difference(bank_rdata[0], bank_rdata[2]);
    inner_r[1] <= half_sum(bank_rdata[1], bank_rdata[3]);
    inner_r[3] <= '{re: -odd_difference.im, im: odd_difference.re};
    outer_r[0] <= half_sum(inner_r[0], inner_r[1]);
    outer_r[1] <= half_difference(inner_r[0], inner_r[1]);
    outer_r[2] <= half_sum(inner_r[2], inner_r[3]);
    outer_r[3] <= half_difference(inner_r[2], inner_r[3]);
  end

  // WRITE PORT
  always_comb begin
    write_en   = 1'b0;
    write_addr = write_word_r;
    write_data = write_sums_r;
    if (running && final_stage) begin
      write_en   = outer_valid_r;
      write_addr = outer_word_r;
      write_data = outer_r;
    end else if (pair_write_first) begin
      write_en = 1'b1;
    end else if (pair_write_second) begin
      write_en   = 1'b1;
      write_addr = hold_word_r;
      write_data = hold_rotated_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ANGLE_W-1:0] fed_angle;

  assign fed_angle = ANGLE_W'({feed_word_r, feed_index} & half_mask) << (stage_r + 1'b1);

  a_twiddle_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) feed_r != '0 |=> cos_r == cos4096(
      $past(fed_angle)
  ) && sin_r == sin4096(
      $past(fed_angle)
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_we |-> !o_busy);
  a_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !o_busy);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((pair_read || word_read) && write_en));
  a_final_write_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outer_valid_r && final_stage |-> count_r[0]);
  a_pair_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_done |-> !write_full_r || pair_write_first);
`endif

endmodule
