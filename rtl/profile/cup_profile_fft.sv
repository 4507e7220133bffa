// In-place radix-2 inverse transform of 2,048 points over two ping-pong banks.
module cup_profile_fft
  import cup_pkg::*;
  import cup_profile_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_abort,
    input  logic                i_load_we,     // bank 0, while idle
    input  logic   [WORD_W-1:0] i_load_addr,
    input  pword_t              i_load_wdata,
    input  logic                i_start,
    output logic                o_busy,
    output logic                o_done,        // result in bank 1, points in bit-reversed order
    input  logic                i_rd_en,       // bank 1, while idle
    input  logic   [WORD_W-1:0] i_rd_addr,
    output pword_t              o_rd_data
);

  localparam int unsigned STAGE_W = 4;
  localparam int unsigned LAST_STAGE = LOG2 - 1;
  localparam int unsigned PIPE = 8;  // read issue to the second write of a pair
  localparam int unsigned LOW_W = DATA_W - TW_W;  // unsigned low part of a split product
  localparam int unsigned TW_FRAC = 14;
  localparam logic signed [22:0] MUL_ROUND = 23'sd1 <<< (TW_FRAC - 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_DRAIN
  } state_e;

  // STAGE SEQUENCER
  state_e state_r;
  logic [STAGE_W-1:0] stage_r;
  logic [WORD_W-1:0] count_r;
  logic [PIPE-1:0] live_r;
  logic reading;
  logic last_read;
  logic final_stage;

  assign reading = state_r == ST_READ;
  assign final_stage = stage_r == STAGE_W'(LAST_STAGE);
  assign last_read = reading && count_r == WORD_W'(WORDS - 1);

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
            state_r <= ST_READ;
            stage_r <= '0;
            count_r <= '0;
          end
        end
        ST_READ: begin
          count_r <= count_r + 1'b1;
          if (last_read) begin
            state_r <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (live_r == '0) begin
            if (final_stage) begin
              state_r <= ST_IDLE;
              o_done  <= 1'b1;
            end else begin
              state_r <= ST_READ;
              stage_r <= stage_r + 1'b1;
            end
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_busy = state_r != ST_IDLE;

  // READ ADDRESS
  // Stages 0 to 9 read the two words of a butterfly pair in consecutive
  // cycles. The last stage finds both points of a butterfly in one word.
  logic [8:0] pair;
  logic second;
  logic [WORD_W-1:0] span_words;
  logic [WORD_W-1:0] low_mask;
  logic [WORD_W-1:0] first_word;
  logic [WORD_W-1:0] read_addr;
  logic [LOG2-1:0] half_mask;
  logic [ANGLE_W-1:0] angle_low;
  logic [ANGLE_W-1:0] angle_high;

  assign pair = count_r[WORD_W-1:1];
  assign second = count_r[0];
  assign span_words = WORD_W'(1) << (STAGE_W'(LAST_STAGE - 1) - stage_r);
  assign low_mask = span_words - 1'b1;
  assign first_word = ((WORD_W'(pair) & ~low_mask) << 1) | (WORD_W'(pair) & low_mask);
  assign read_addr = final_stage ? count_r : (second ? (first_word | span_words) : first_word);
  assign half_mask = (LOG2'(span_words) << 1) - 1'b1;
  assign angle_low = ANGLE_W'({first_word, 1'b0} & half_mask) << (stage_r + 1'b1);
  assign angle_high = ANGLE_W'({first_word, 1'b1} & half_mask) << (stage_r + 1'b1);

  // BANKS
  logic src_bank;
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [1:0][WORD_W-1:0] bank_addr;
  pword_t [1:0] bank_wdata;
  pword_t [1:0] bank_rdata;
  logic write_en;
  logic [WORD_W-1:0] write_addr;
  pword_t write_data;

  assign src_bank = stage_r[0];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_en[bank] = 1'b0;
      bank_we[bank] = 1'b0;
      bank_addr[bank] = read_addr;
      bank_wdata[bank] = write_data;
      if (reading && src_bank == 1'(bank)) begin
        bank_en[bank] = 1'b1;
      end
      if (write_en && src_bank != 1'(bank)) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = write_addr;
      end
    end
    if (!o_busy) begin
      bank_en[0] = i_load_we;
      bank_we[0] = i_load_we;
      bank_addr[0] = i_load_addr;
      bank_wdata[0] = i_load_wdata;
      bank_en[1] = i_rd_en;
      bank_we[1] = 1'b0;
      bank_addr[1] = i_rd_addr;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    cup_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH($bits(pword_t))
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_rst_n && bank_en[bank]),
        .i_we   (bank_we[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(bank_wdata[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign o_rd_data = bank_rdata[1];

  // PIPELINE CONTROL
  // live_r[0]: read data valid, [1]: butterfly sums, [2]: products,
  // [3]: partial sums, [4]: rotated difference, [5] and [6]: the two writes
  logic [PIPE-2:0] pair_r;
  logic [PIPE-2:0] last_stage_r;
  logic [WORD_W-1:0] addr_r[PIPE];
  logic [ANGLE_W-1:0] angle_low_r[2];
  logic [ANGLE_W-1:0] angle_high_r[2];
  pword_t src_data;

  assign src_data = bank_rdata[src_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[PIPE-2:0], reading};
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= {pair_r[PIPE-3:0], reading && second};
    last_stage_r <= {last_stage_r[PIPE-3:0], final_stage};
    addr_r[0] <= read_addr;
    for (int stage = 1; stage < PIPE; stage++) begin
      addr_r[stage] <= addr_r[stage-1];
    end
    angle_low_r[0]  <= angle_low;
    angle_high_r[0] <= angle_high;
    angle_low_r[1]  <= angle_low_r[0];
    angle_high_r[1] <= angle_high_r[0];
  end

  // LAST STAGE, butterfly inside a word with a unit twiddle
  function automatic pdata_t halve(logic signed [DATA_W:0] value);
    return pdata_t'((value + (DATA_W + 1)'(1)) >>> 1);
  endfunction

  pword_t inner_r;

  always_ff @(posedge i_clk) begin
    inner_r[0].re <= halve((DATA_W + 1)'(src_data[0].re) + (DATA_W + 1)'(src_data[1].re));
    inner_r[0].im <= halve((DATA_W + 1)'(src_data[0].im) + (DATA_W + 1)'(src_data[1].im));
    inner_r[1].re <= halve((DATA_W + 1)'(src_data[0].re) - (DATA_W + 1)'(src_data[1].re));
    inner_r[1].im <= halve((DATA_W + 1)'(src_data[0].im) - (DATA_W + 1)'(src_data[1].im));
  end

  // BUTTERFLY SUMS
  pword_t first_r;
  pword_t sum_r[4];
  pword_t diff_r;
  logic signed [TW_W-1:0] cos_r[2];
  logic signed [TW_W-1:0] sin_r[2];

  always_ff @(posedge i_clk) begin
    if (live_r[0] && !pair_r[0]) begin
      first_r <= src_data;
    end
    for (int half = 0; half < 2; half++) begin
      sum_r[0][half].re <= halve(
          (DATA_W + 1)'(first_r[half].re) + (DATA_W + 1)'(src_data[half].re)
      );
      sum_r[0][half].im <= halve(
          (DATA_W + 1)'(first_r[half].im) + (DATA_W + 1)'(src_data[half].im)
      );
      diff_r[half].re <= halve((DATA_W + 1)'(first_r[half].re) - (DATA_W + 1)'(src_data[half].re));
      diff_r[half].im <= halve((DATA_W + 1)'(first_r[half].im) - (DATA_W + 1)'(src_data[half].im));
    end
    cos_r[0] <= cos4096(angle_low_r[0]);
    sin_r[0] <= sin4096(angle_low_r[0]);
    cos_r[1] <= cos4096(angle_high_r[0]);
    sin_r[1] <= sin4096(angle_high_r[0]);
    for (int stage = 1; stage < 4; stage++) begin
      sum_r[stage] <= sum_r[stage-1];
    end
  end

  // TWIDDLE PRODUCTS
  // The difference is split into a signed high part of 16 bits and an
  // unsigned low part of 4, so every product is at most 16 x 16.
  logic signed [31:0] high_rc_r[2];
  logic signed [31:0] high_is_r[2];
  logic signed [31:0] high_rs_r[2];
  logic signed [31:0] high_ic_r[2];
  logic signed [20:0] low_rc_r [2];
  logic signed [20:0] low_is_r [2];
  logic signed [20:0] low_rs_r [2];
  logic signed [20:0] low_ic_r [2];

  always_ff @(posedge i_clk) begin
    for (int half = 0; half < 2; half++) begin
      high_rc_r[half] <= $signed(diff_r[half].re[DATA_W-1:LOW_W]) * cos_r[half];
      high_is_r[half] <= $signed(diff_r[half].im[DATA_W-1:LOW_W]) * sin_r[half];
      high_rs_r[half] <= $signed(diff_r[half].re[DATA_W-1:LOW_W]) * sin_r[half];
      high_ic_r[half] <= $signed(diff_r[half].im[DATA_W-1:LOW_W]) * cos_r[half];
      low_rc_r[half]  <= $signed({1'b0, diff_r[half].re[LOW_W-1:0]}) * cos_r[half];
      low_is_r[half]  <= $signed({1'b0, diff_r[half].im[LOW_W-1:0]}) * sin_r[half];
      low_rs_r[half]  <= $signed({1'b0, diff_r[half].re[LOW_W-1:0]}) * sin_r[half];
      low_ic_r[half]  <= $signed({1'b0, diff_r[half].im[LOW_W-1:0]}) * cos_r[half];
    end
  end

  // PARTIAL SUMS
  logic signed [32:0] part_high_re_r[2];
  logic signed [32:0] part_high_im_r[2];
  logic signed [22:0] part_low_re_r [2];
  logic signed [22:0] part_low_im_r [2];

  always_ff @(posedge i_clk) begin
    for (int half = 0; half < 2; half++) begin
      part_high_re_r[half] <= 33'(high_rc_r[half]) - 33'(high_is_r[half]);
      part_high_im_r[half] <= 33'(high_rs_r[half]) + 33'(high_ic_r[half]);
      part_low_re_r[half]  <= 23'(low_rc_r[half]) - 23'(low_is_r[half]) + MUL_ROUND;
      part_low_im_r[half]  <= 23'(low_rs_r[half]) + 23'(low_ic_r[half]) + MUL_ROUND;
    end
  end

  // ROTATED DIFFERENCE, round((16 high + low) / 2^14)
  pword_t rotated_r;
  pword_t rotated_hold_r;

  always_ff @(posedge i_clk) begin
    for (int half = 0; half < 2; half++) begin
      rotated_r[half].re <= DATA_W'((part_high_re_r[half] + 33'(part_low_re_r[half] >>> LOW_W)) >>> (TW_FRAC - LOW_W));
      rotated_r[half].im <= DATA_W'((part_high_im_r[half] + 33'(part_low_im_r[half] >>> LOW_W)) >>> (TW_FRAC - LOW_W));
    end
    rotated_hold_r <= rotated_r;
  end

  // WRITE BACK
  // A pair's sums go to its first word and its rotated differences to the
  // second word one cycle later. The last stage writes each word two cycles
  // after its read.
  always_comb begin
    write_en   = 1'b0;
    write_addr = addr_r[1];
    write_data = inner_r;
    if (live_r[1] && last_stage_r[1]) begin
      write_en = 1'b1;
    end else if (live_r[5] && !last_stage_r[5] && !pair_r[5]) begin
      write_en   = 1'b1;
      write_addr = addr_r[5];
      write_data = sum_r[3];
    end else if (live_r[6] && !last_stage_r[6] && !pair_r[6]) begin
      write_en   = 1'b1;
      write_addr = addr_r[5];
      write_data = rotated_hold_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_we |-> !o_busy);
  a_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !o_busy);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(live_r[5] && !last_stage_r[5] && !pair_r[5] && live_r[6] && !last_stage_r[6] && !pair_r[6]));
  a_no_read_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(reading && write_en && last_stage_r[1] != final_stage));
`endif

endmodule
