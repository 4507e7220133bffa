// Input ring of the FFT: holds one whole block and feeds it to the pipeline without gaps.
module cup_fft_ring (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cup_fft_pkg::fwrite_t      i_write,
    input  logic                      i_write_last,
    input  logic                      i_busy,        // the window side is collecting a block
    output logic                      o_free,        // a new block may start writing
    output cup_fft_pkg::index_limit_t o_head_limit,  // a block may start below this index
    output cup_fft_pkg::fbeat_t       o_beat,
    output logic                      o_run_start,   // pulse, with o_run
    output cup_fft_pkg::fblock_t      o_run
);

  import cup_pkg::*;
  import cup_fft_pkg::*;

  typedef enum logic [1:0] {
    RD_IDLE  = 2'd0,
    RD_READ  = 2'd1,
    RD_FLUSH = 2'd2
  } read_state_e;

  localparam logic [RING_ADDR_W-1:0] LAST_WORD = RING_ADDR_W'(RING_WORDS - 1);
  localparam int unsigned WORD_W = 2 * $bits(cplx16_t);

  // SLOTS
  // Reads take the even cycles and writes the odd ones.
  logic phase_r;
  logic read_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  assign read_slot = !phase_r;

  // BLOCK PARITY
  logic parity_r;
  logic parity;

  assign parity = (i_write.valid && i_write.first) ? !parity_r : parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= 1'b0;
    end else begin
      parity_r <= parity;
    end
  end

  // WRITE DELAY
  // Writes trail the block completion by a few cycles, which lets the reader
  // start a block after its exponent is known and still stay ahead of the
  // next block's writes.
  logic [WRITE_DELAY-1:0] late_valid_r;
  logic [POS_W-1:0] late_index_r[WRITE_DELAY];
  cplx16_t late_data_r[WRITE_DELAY];
  logic [WRITE_DELAY-1:0] parity_delay_r;
  logic late_valid;
  logic [POS_W-1:0] late_index;
  cplx16_t late_data;
  logic parity_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r   <= '0;
      late_index_r   <= '{default: '0};
      parity_delay_r <= '0;
    end else begin
      late_valid_r <= {late_valid_r[WRITE_DELAY-2:0], i_write.valid};
      late_index_r[0] <= i_write.index;
      for (int i = 1; i < WRITE_DELAY; i++) begin
        late_index_r[i] <= late_index_r[i-1];
      end
      parity_delay_r <= {parity_delay_r[WRITE_DELAY-2:0], parity};
    end
    late_data_r[0] <= i_write.data;
    for (int i = 1; i < WRITE_DELAY; i++) begin
      late_data_r[i] <= late_data_r[i-1];
    end
  end

  assign late_valid  = late_valid_r[WRITE_DELAY-1];
  assign late_index  = late_index_r[WRITE_DELAY-1];
  assign late_data   = late_data_r[WRITE_DELAY-1];
  assign parity_late = parity_delay_r[WRITE_DELAY-1];

  // WORD ASSEMBLY
  cplx16_t low_r;
  logic pend_valid_r;
  logic [RING_ADDR_W-1:0] pend_addr_r;
  logic [WORD_W-1:0] pend_word_r;
  logic pend_parity_r;
  logic write_now;

  assign write_now = pend_valid_r && phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (late_valid && late_index[0]) begin
      pend_valid_r <= 1'b1;
    end else if (write_now) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_addr_r   <= '0;
      pend_parity_r <= 1'b0;
    end else if (late_valid && late_index[0]) begin
      pend_addr_r   <= late_index[POS_W-1:1];
      pend_parity_r <= parity_late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_valid && !late_index[0]) begin
      low_r <= late_data;
    end
    if (late_valid && late_index[0]) begin
      pend_word_r <= {late_data, low_r};
    end
  end

  // BLOCK MAGNITUDE
  // Sum of max + min/2 (rounded up) of |I| and |Q|, an upper bound of sum |x|.
  logic [1:0] mag_valid_r;
  logic [1:0] mag_first_r;
  logic [2:0] mag_last_r;
  logic [MAG_W-2:0] abs_re_r;
  logic [MAG_W-2:0] abs_im_r;
  logic [MAG_W-1:0] mag_r;
  logic [L1_W-1:0] l1_r;
  fwrite_t info_r[3];
  logic [2:0] info_parity_r;

  function automatic logic [MAG_W-2:0] magnitude(sample_t value);
    logic signed [MAG_W-2:0] wide;
    wide = {value[SAMPLE_W-1], value};
    return value[SAMPLE_W-1] ? -wide : wide;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= '0;
      mag_last_r <= '0;
      mag_first_r <= '0;
      info_r <= '{default: '0};
      info_parity_r <= '0;
    end else begin
      mag_valid_r <= {mag_valid_r[0], i_write.valid};
      mag_last_r <= {mag_last_r[1:0], i_write.valid && i_write_last};
      mag_first_r <= {mag_first_r[0], i_write.first};
      info_r[0] <= i_write;
      info_r[1] <= info_r[0];
      info_r[2] <= info_r[1];
      info_parity_r <= {info_parity_r[1:0], parity};
    end
    abs_re_r <= magnitude(i_write.data.i);
    abs_im_r <= magnitude(i_write.data.q);
    if (abs_re_r >= abs_im_r) begin
      mag_r <= MAG_W'(abs_re_r) + MAG_W'((abs_im_r + 1'b1) >> 1);
    end else begin
      mag_r <= MAG_W'(abs_im_r) + MAG_W'((abs_re_r + 1'b1) >> 1);
    end
    if (mag_valid_r[1]) begin
      l1_r <= (mag_first_r[1] ? '0 : l1_r) + L1_W'(mag_r);
    end
  end

  // EXPONENT
  // Smallest exponent with sum |x| below 2^(15 + exponent), at most 12
  function automatic logic [FFT_EXP_W-1:0] exponent_of(logic [L1_W-1:0] l1);
    logic [FFT_EXP_W-1:0] result;
    result = '0;
    for (int bit_index = SAMPLE_W - 1; bit_index < L1_W; bit_index++) begin
      if (l1[bit_index]) begin
        result = (bit_index - (SAMPLE_W - 2) > EXP_MAX) ? FFT_EXP_W'(EXP_MAX) : FFT_EXP_W'(bit_index - (SAMPLE_W - 2));
      end
    end
    return result;
  endfunction

  // READY BLOCK
  logic ready_r;
  fblock_t ready_block_r;
  logic ready_parity_r;
  logic pend_block;
  logic complete;

  assign complete = mag_last_r[2];
  assign pend_block = ready_r || complete || (mag_last_r[1:0] != '0) || (i_write.valid && i_write_last);

  // READER
  read_state_e read_state_r;
  logic [RING_ADDR_W-1:0] read_word_r;
  logic [IDLE_W-1:0] idle_r;
  logic undrained_r;
  logic last_inverse_r;
  logic read_parity_r;
  logic start_read;
  logic start_flush;
  logic issue;
  logic issue_ram;
  logic [RING_ADDR_W-1:0] issue_word;
  logic run_inverse_r;
  logic [FFT_EXP_W-1:0] run_exponent_r;
  logic [POS_W-1:0] ready_head_r;
  logic [POS_W-1:0] run_head_r;

  assign start_read = read_slot && read_state_r == RD_IDLE && ready_r;
  // A flush starts only while no block is being collected, and a block that
  // starts inside its window waits for head room, so any block that starts
  // during a flush completes after it.
  assign start_flush = read_slot && read_state_r == RD_IDLE && !pend_block && !i_busy && undrained_r
                    && (last_inverse_r || idle_r == IDLE_W'(IDLE_LIMIT));
  assign issue = read_slot && (read_state_r != RD_IDLE || start_read || start_flush);
  assign issue_ram = read_slot && (read_state_r == RD_READ || start_read);
  assign issue_word = (start_read || start_flush) ? '0 : read_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      read_state_r <= RD_IDLE;
      read_word_r <= '0;
      idle_r <= '0;
      undrained_r <= 1'b0;
      last_inverse_r <= 1'b0;
    end else begin
      if (complete) begin
        ready_r <= 1'b1;
      end else if (start_read) begin
        ready_r <= 1'b0;
      end

      if (issue) begin
        read_word_r <= issue_word + 1'b1;
        if (issue_word == LAST_WORD) begin
          read_state_r <= RD_IDLE;
        end else if (start_read) begin
          read_state_r <= RD_READ;
        end else if (start_flush) begin
          read_state_r <= RD_FLUSH;
        end
      end

      if (start_read || start_flush || read_state_r != RD_IDLE || ready_r) begin
        idle_r <= '0;
      end else if (idle_r != IDLE_W'(IDLE_LIMIT)) begin
        idle_r <= idle_r + 1'b1;
      end

      if (start_read) begin
        undrained_r <= 1'b1;
        last_inverse_r <= ready_block_r.inverse;
      end else if (start_flush) begin
        undrained_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_block_r  <= '0;
      ready_parity_r <= 1'b0;
      ready_head_r   <= '0;
      run_inverse_r  <= 1'b0;
      run_exponent_r <= '0;
      run_head_r     <= '0;
      read_parity_r  <= 1'b0;
    end else begin
      if (complete) begin
        ready_block_r.transform <= 1'b1;
        ready_block_r.inverse <= info_r[2].inverse;
        ready_block_r.disc <= info_r[2].disc;
        ready_block_r.partial <= info_r[2].head != '0;
        ready_block_r.tag <= info_r[2].tag;
        ready_block_r.exponent <= exponent_of(l1_r);
        ready_parity_r <= info_parity_r[2];
        ready_head_r <= info_r[2].head;
      end
      if (start_read) begin
        run_inverse_r  <= ready_block_r.inverse;
        run_exponent_r <= ready_block_r.exponent;
        run_head_r     <= ready_head_r;
        read_parity_r  <= ready_parity_r;
      end else if (start_flush) begin
        run_inverse_r  <= 1'b0;
        run_exponent_r <= '0;
        run_head_r     <= '0;
      end
    end
  end

  assign o_free = !(read_state_r == RD_FLUSH && pend_block);

  // HEAD ROOM
  // A block that starts at index k > 0 writes word k / 2 first. It may start
  // only below the reader's position in the run being read, so that it never
  // overwrites an unread word and completes after that run ends. The reader
  // is at sample 2 * read_word_r, and the write delay keeps the writes behind.
  always_comb begin
    if (pend_block) begin
      o_head_limit = '0;
    end else if (read_state_r == RD_IDLE && !start_flush) begin
      o_head_limit = index_limit_t'(FFT_N);
    end else begin
      o_head_limit = index_limit_t'({read_word_r, 1'b0});
    end
  end

  assign o_run_start = start_read || start_flush;
  assign o_run = start_read ? ready_block_r : '0;

  // RAM
  logic ram_en;
  logic [RING_ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_rdata;

  assign ram_en   = issue_ram || write_now;
  assign ram_addr = write_now ? pend_addr_r : issue_word;

  cup_ram_sp #(
      .DEPTH(RING_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (write_now),
      .i_addr (ram_addr),
      .i_wdata(pend_word_r),
      .o_rdata(ram_rdata)
  );

  // HEAD MASK
  // Samples below the head of a block were never written and read as zero
  logic [POS_W-1:0] issue_head;
  logic issue_low;
  logic issue_high;

  assign issue_head = start_read ? ready_head_r : run_head_r;
  assign issue_low  = issue_ram && {issue_word, 1'b0} >= issue_head;
  assign issue_high = issue_ram && {issue_word, 1'b1} >= issue_head;

  // STREAM OUT
  logic lane0_valid_r;
  logic lane0_low_r;
  logic lane0_high_r;
  logic lane1_valid_r;
  cplx16_t high_r;
  cplx16_t sample;
  fbeat_t beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane0_valid_r <= 1'b0;
      lane1_valid_r <= 1'b0;
      lane0_low_r   <= 1'b0;
      lane0_high_r  <= 1'b0;
    end else begin
      lane0_valid_r <= issue;
      lane1_valid_r <= lane0_valid_r;
      lane0_low_r   <= issue_low;
      lane0_high_r  <= issue_high;
    end
    if (lane0_valid_r) begin
      high_r <= lane0_high_r ? ram_rdata[WORD_W-1-:$bits(cplx16_t)] : '0;
    end
  end

  always_comb begin
    sample = '0;
    if (lane0_valid_r && lane0_low_r) begin
      sample = ram_rdata[$bits(cplx16_t)-1:0];
    end else if (lane1_valid_r) begin
      sample = high_r;
    end
  end

  // An inverse block is transformed with I and Q exchanged at both ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r.valid <= 1'b0;
      beat_r.exponent <= '0;
    end else begin
      beat_r.valid <= lane0_valid_r || lane1_valid_r;
      beat_r.exponent <= run_exponent_r;
    end
    beat_r.data.re <= fdata_t'(signed'({run_inverse_r ? sample.q : sample.i, FRAC_W'(0)}));
    beat_r.data.im <= fdata_t'(signed'({run_inverse_r ? sample.i : sample.q, FRAC_W'(0)}));
  end

  assign o_beat = beat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now && read_state_r == RD_READ && pend_parity_r != read_parity_r |-> pend_addr_r < read_word_r)
  else $error("cup_fft_ring: word overwritten before it was read");

  a_ready_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> !ready_r)
  else $error("cup_fft_ring: block completed while another waits");

  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue_ram && write_now))
  else $error("cup_fft_ring: read and write in one cycle");

  a_no_write_below_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write.valid |-> i_write.index >= i_write.head)
  else $error("cup_fft_ring: write below the block head");

  a_head_behind_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write.valid && i_write.first && i_write.head != '0 && read_state_r != RD_IDLE
      |-> i_write.head < {read_word_r, 1'b0})
  else $error("cup_fft_ring: block head ahead of the reader");

  a_partial_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_start && o_run.partial |-> o_run.disc && !o_run.inverse)
  else $error("cup_fft_ring: partial block that is not the first forward block after a re-anchor");
`endif

endmodule
