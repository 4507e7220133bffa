// Input ring of the FFT: holds one whole block and feeds it to the pipeline without gaps.
module cup_fft_ring (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  cup_fft_pkg::fwrite_t i_write,
    input  logic                 i_write_last,
    input  logic                 i_busy,        // the window side is collecting a block
    output logic                 o_free,        // a new block may start writing
    output logic                 o_waiting,     // a completed block is not yet taken
    output cup_fft_pkg::fbeat_t  o_beat,
    output logic                 o_run_start,   // pulse, with o_run
    output cup_fft_pkg::fblock_t o_run
);

  import cup_pkg::*;
  import cup_fft_pkg::*;

  typedef enum logic [1:0] {
    RD_IDLE  = 2'd0,
    RD_READ  = 2'd1,
    RD_FLUSH = 2'd2
  } read_state_e;

  localparam logic [RING_ADDR_W-1:0] LAST_WORD = RING_ADDR_W'(RING_WORDS - 1);
  localparam logic [RING_ADDR_W-1:0] TAIL_WORD = RING_ADDR_W'(RING_WORDS - RUN_TAIL);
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

  // BLOCK SEQUENCE
  block_seq_t seq_r;
  block_seq_t seq;

  assign seq = (i_write.valid && i_write.first) ? seq_r + 1'b1 : seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else begin
      seq_r <= seq;
    end
  end

  // RING BASE
  // A block keeps window index j at sample address j + 2 * base. A block that
  // starts at head k moves the base down by k / 2 words, so its first write
  // lands on the word that the block before it reads first, as for a block
  // that starts at index 0.
  logic [RING_ADDR_W-1:0] base_r;
  logic [RING_ADDR_W-1:0] base;

  assign base = (i_write.valid && i_write.first) ? base_r - i_write.head[POS_W-1:1] : base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
    end else begin
      base_r <= base;
    end
  end

  // WRITE DELAY
  // Writes trail the block completion by a few cycles, which lets the reader
  // start a block after its exponent is known and still stay ahead of the
  // next block's writes. The second stage adds the ring base to the index.
  logic [WRITE_DELAY-1:0] late_valid_r;
  logic [POS_W-1:0] late_index_r[WRITE_DELAY];
  cplx16_t late_data_r[WRITE_DELAY];
  block_seq_t late_seq_r[WRITE_DELAY];
  logic late_valid;
  logic [POS_W-1:0] late_index;
  cplx16_t late_data;
  block_seq_t seq_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= '0;
      late_index_r <= '{default: '0};
      late_seq_r   <= '{default: '0};
    end else begin
      late_valid_r <= {late_valid_r[WRITE_DELAY-2:0], i_write.valid};
      late_index_r[0] <= i_write.index;
      late_index_r[1] <= late_index_r[0] + {base_r, 1'b0};
      for (int i = 2; i < WRITE_DELAY; i++) begin
        late_index_r[i] <= late_index_r[i-1];
      end
      late_seq_r[0] <= seq;
      for (int i = 1; i < WRITE_DELAY; i++) begin
        late_seq_r[i] <= late_seq_r[i-1];
      end
    end
    late_data_r[0] <= i_write.data;
    for (int i = 1; i < WRITE_DELAY; i++) begin
      late_data_r[i] <= late_data_r[i-1];
    end
  end

  assign late_valid = late_valid_r[WRITE_DELAY-1];
  assign late_index = late_index_r[WRITE_DELAY-1];
  assign late_data  = late_data_r[WRITE_DELAY-1];
  assign seq_late   = late_seq_r[WRITE_DELAY-1];

  // WORD ASSEMBLY
  // A word goes to the RAM in its own cycle when that is a write slot, and
  // waits one slot otherwise. An odd head right behind the last word of a
  // block gives two words in consecutive cycles, and the first of them has
  // then always left the pending register.
  cplx16_t low_r;
  logic fresh;
  logic direct;
  logic [WORD_W-1:0] fresh_word;
  logic pend_valid_r;
  logic [RING_ADDR_W-1:0] pend_addr_r;
  logic [WORD_W-1:0] pend_word_r;
  block_seq_t pend_seq_r;
  logic write_now;
  logic [RING_ADDR_W-1:0] write_addr;
  logic [WORD_W-1:0] write_word;
  block_seq_t write_seq;

  assign fresh = late_valid && late_index[0];
  assign fresh_word = {late_data, low_r};
  assign direct = fresh && phase_r && !pend_valid_r;
  assign write_now = phase_r && (pend_valid_r || fresh);
  assign write_addr = pend_valid_r ? pend_addr_r : late_index[POS_W-1:1];
  assign write_word = pend_valid_r ? pend_word_r : fresh_word;
  assign write_seq = pend_valid_r ? pend_seq_r : seq_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (fresh && !direct) begin
      pend_valid_r <= 1'b1;
    end else if (write_now) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_addr_r <= '0;
      pend_seq_r  <= '0;
    end else if (fresh && !direct) begin
      pend_addr_r <= late_index[POS_W-1:1];
      pend_seq_r  <= seq_late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_valid && !late_index[0]) begin
      low_r <= late_data;
    end
    if (fresh && !direct) begin
      pend_word_r <= fresh_word;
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
  block_seq_t info_seq_r[3];
  logic [RING_ADDR_W-1:0] info_base_r[3];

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
      info_seq_r <= '{default: '0};
      info_base_r <= '{default: '0};
    end else begin
      mag_valid_r <= {mag_valid_r[0], i_write.valid};
      mag_last_r <= {mag_last_r[1:0], i_write.valid && i_write_last};
      mag_first_r <= {mag_first_r[0], i_write.first};
      info_r[0] <= i_write;
      info_r[1] <= info_r[0];
      info_r[2] <= info_r[1];
      info_seq_r[0] <= seq;
      info_seq_r[1] <= info_seq_r[0];
      info_seq_r[2] <= info_seq_r[1];
      info_base_r[0] <= base;
      info_base_r[1] <= info_base_r[0];
      info_base_r[2] <= info_base_r[1];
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
  block_seq_t ready_seq_r;
  logic [RING_ADDR_W-1:0] ready_base_r;
  logic pend_block;
  logic complete;

  assign complete = mag_last_r[2];
  assign pend_block = ready_r || complete || (mag_last_r[1:0] != '0) || (i_write.valid && i_write_last);

  // READER
  read_state_e read_state_r;
  logic [RING_ADDR_W-1:0] read_word_r;
  logic [RING_ADDR_W-1:0] read_pos_r;  // words of the run issued
  logic [IDLE_W-1:0] idle_r;
  logic undrained_r;
  logic last_inverse_r;
  block_seq_t read_seq_r;
  logic start_read;
  logic start_flush;
  logic run_start;
  logic issue;
  logic issue_ram;
  logic [RING_ADDR_W-1:0] issue_word;
  logic [RING_ADDR_W-1:0] issue_pos;
  logic run_inverse_r;
  logic [FFT_EXP_W-1:0] run_exponent_r;
  logic [POS_W-1:0] ready_head_r;
  logic [POS_W-1:0] run_head_r;
  logic [RING_ADDR_W-1:0] run_base_r;

  assign start_read = read_slot && read_state_r == RD_IDLE && ready_r;
  assign start_flush = read_slot && read_state_r == RD_IDLE && !pend_block && !i_busy && undrained_r
                    && (last_inverse_r || idle_r == IDLE_W'(IDLE_LIMIT));
  assign run_start = start_read || start_flush;
  assign issue = read_slot && (read_state_r != RD_IDLE || run_start);
  assign issue_ram = read_slot && (read_state_r == RD_READ || start_read);
  // The start word is registered with the ready block, so the address loop
  // holds a mux and the increment only
  assign issue_word = start_read ? ready_base_r : read_word_r;
  assign issue_pos = run_start ? '0 : read_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      read_state_r <= RD_IDLE;
      read_word_r <= '0;
      read_pos_r <= '0;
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
        read_pos_r  <= issue_pos + 1'b1;
        if (issue_pos == LAST_WORD) begin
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
      ready_seq_r    <= '0;
      ready_head_r   <= '0;
      ready_base_r   <= '0;
      run_inverse_r  <= 1'b0;
      run_exponent_r <= '0;
      run_head_r     <= '0;
      run_base_r     <= '0;
      read_seq_r     <= '0;
    end else begin
      if (complete) begin
        ready_block_r.transform <= 1'b1;
        ready_block_r.inverse <= info_r[2].inverse;
        ready_block_r.disc <= info_r[2].disc;
        ready_block_r.partial <= info_r[2].head != '0;
        ready_block_r.tag <= info_r[2].tag;
        ready_block_r.exponent <= exponent_of(l1_r);
        ready_seq_r <= info_seq_r[2];
        ready_head_r <= info_r[2].head;
        ready_base_r <= info_base_r[2];
      end
      if (start_read) begin
        run_inverse_r  <= ready_block_r.inverse;
        run_exponent_r <= ready_block_r.exponent;
        run_head_r     <= ready_head_r;
        run_base_r     <= ready_base_r;
        read_seq_r     <= ready_seq_r;
      end else if (start_flush) begin
        run_inverse_r  <= 1'b0;
        run_exponent_r <= '0;
        run_head_r     <= '0;
      end
    end
  end

  // START ROOM
  // A new block first writes the word that the last completed block reads
  // first, a few cycles after its own first sample. That block must therefore
  // be taken for reading by then: either it is already being read, or the
  // reader is idle, or the run in progress has at most RUN_TAIL words left.
  logic untaken;
  logic reader_ends;

  assign untaken = (ready_r && !start_read) || complete || (mag_last_r[1:0] != '0)
                || (i_write.valid && i_write_last);
  assign reader_ends = (read_state_r == RD_IDLE && !start_read) || (read_state_r != RD_IDLE && read_pos_r >= TAIL_WORD);
  assign o_free = !untaken || reader_ends;
  assign o_waiting = pend_block;

  assign o_run_start = run_start;
  assign o_run = start_read ? ready_block_r : '0;

  // RAM
  logic ram_en;
  logic [RING_ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_rdata;

  assign ram_en   = issue_ram || write_now;
  assign ram_addr = write_now ? write_addr : issue_word;

  cup_ram_sp #(
      .DEPTH(RING_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (write_now),
      .i_addr (ram_addr),
      .i_wdata(write_word),
      .o_rdata(ram_rdata)
  );

  // HEAD MASK
  // Samples below the head of a block were never written and read as zero
  logic [POS_W-1:0] issue_head;
  logic issue_low;
  logic issue_high;

  assign issue_head = start_read ? ready_head_r : run_head_r;
  assign issue_low  = issue_ram && {issue_pos, 1'b0} >= issue_head;
  assign issue_high = issue_ram && {issue_pos, 1'b1} >= issue_head;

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
  // Position in a block's read order of the word being written
  logic [RING_ADDR_W-1:0] run_offset;
  logic [RING_ADDR_W-1:0] ready_offset;
  logic [RING_ADDR_W-1:0] lane0_pos_r;
  logic [RING_ADDR_W-1:0] lane1_pos_r;
  logic [POS_W-1:0] lane0_head_r;
  logic [POS_W-1:0] lane1_head_r;
  logic lane0_read_r;
  logic lane1_read_r;

  assign run_offset   = write_addr - run_base_r;
  assign ready_offset = write_addr - ready_base_r;

  always_ff @(posedge i_clk) begin
    lane0_pos_r  <= issue_pos;
    lane0_head_r <= issue_head;
    lane0_read_r <= issue_ram;
    lane1_pos_r  <= lane0_pos_r;
    lane1_head_r <= lane0_head_r;
    lane1_read_r <= lane0_read_r;
  end

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now && read_state_r == RD_READ && write_seq != read_seq_r
      |-> run_offset < read_pos_r || {run_offset, 1'b1} < run_head_r)
  else $error("cup_fft_ring: word overwritten before it was read");

  a_no_overwrite_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now && ready_r && write_seq != ready_seq_r |-> {ready_offset, 1'b1} < ready_head_r)
  else $error("cup_fft_ring: word of a block waiting to be read overwritten");

  a_masked_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane0_valid_r && lane0_read_r && {lane0_pos_r, 1'b0} < lane0_head_r |-> sample == '0)
  else $error("cup_fft_ring: sample below the block head fed to the pipeline");

  a_masked_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane1_valid_r && lane1_read_r && {lane1_pos_r, 1'b1} < lane1_head_r |-> sample == '0)
  else $error("cup_fft_ring: sample below the block head fed to the pipeline");

  a_pend_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_valid_r && fresh |-> phase_r)
  else $error("cup_fft_ring: pending word replaced before it was written");

  a_ready_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> !ready_r)
  else $error("cup_fft_ring: block completed while another waits");

  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue_ram && write_now))
  else $error("cup_fft_ring: read and write in one cycle");

  a_no_write_below_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write.valid |-> i_write.index >= i_write.head)
  else $error("cup_fft_ring: write below the block head");

  a_run_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && issue_pos == LAST_WORD && read_state_r == RD_READ |-> issue_word == run_base_r - 1'b1)
  else $error("cup_fft_ring: run does not end on the word before its start");

  a_partial_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_start && o_run.partial |-> o_run.disc && !o_run.inverse)
  else $error("cup_fft_ring: partial block that is not the first forward block after a re-anchor");
`endif

endmodule
