// Streaming 4,096-point FFT with CP removal and block floating point.
module cup_fft (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  cup_pkg::txs_t           i_txs,
    input  cup_pkg::finv_t          i_finv,
    input  cup_pkg::frame_cfg_tab_t i_frame_cfg,
    output cup_pkg::fbin_t          o_bin,
    output cup_pkg::count_t         o_sat_count,
    output cup_pkg::count_t         o_discard_count,
    output logic                    o_anchor          // a re-anchor reached the window input
);

  import cup_pkg::*;
  import cup_fft_pkg::*;

  localparam int unsigned RUN_QUEUE_DEPTH = 4;
  localparam int unsigned OUT_W = DATA_W - FRAC_W;
  localparam logic signed [OUT_W-1:0] OUT_MAX = OUT_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [OUT_W-1:0] OUT_MIN = -OUT_W'(1 << (SAMPLE_W - 1));

  // INPUT
  fwrite_t write;
  logic write_last;
  logic free;
  index_limit_t head_limit;
  logic busy;
  logic [1:0] discards;

  cup_fft_window u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_txs       (i_txs),
      .i_finv      (i_finv),
      .i_frame_cfg (i_frame_cfg),
      .i_free      (free),
      .i_head_limit(head_limit),
      .o_write     (write),
      .o_write_last(write_last),
      .o_busy      (busy),
      .o_discards  (discards),
      .o_anchor    (o_anchor)
  );

  fbeat_t feed;
  logic run_start;
  fblock_t run;

  cup_fft_ring u_ring (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write     (write),
      .i_write_last(write_last),
      .i_busy      (busy),
      .o_free      (free),
      .o_head_limit(head_limit),
      .o_beat      (feed),
      .o_run_start (run_start),
      .o_run       (run)
  );

  // PIPELINE
  fbeat_t result;

  cup_fft_core u_core (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_beat (feed),
      .o_beat (result)
  );

  // RUN QUEUE
  // A run leaves the pipeline during the next run's pushes, so at most two
  // are in flight.
  fblock_t queue_head;
  logic queue_empty;
  logic queue_full;
  logic queue_pop;
  logic [$clog2(RUN_QUEUE_DEPTH+1)-1:0] queue_count;

  cup_fifo #(
      .WIDTH($bits(fblock_t)),
      .DEPTH(RUN_QUEUE_DEPTH)
  ) u_run_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (run_start),
      .i_data (run),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_full (queue_full),
      .o_count(queue_count)
  );

  // OUTPUT ALIGNMENT
  // The pipeline delays total 4,095 pushes. One more push of delay here puts
  // every bin of a block inside the next run, so a block leaves without a gap.
  fcplx_t held_data_r;
  logic [FFT_EXP_W-1:0] held_exponent_r;
  fbeat_t aligned;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_exponent_r <= '0;
    end else if (result.valid) begin
      held_exponent_r <= result.exponent;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result.valid) begin
      held_data_r <= result.data;
    end
  end

  assign aligned.valid = result.valid;
  assign aligned.data = held_data_r;
  assign aligned.exponent = held_exponent_r;

  // OUTPUT POSITION
  logic [POS_W-1:0] position_r;
  logic block_start;
  fblock_t block_r;
  logic block_valid_r;
  fblock_t block;
  logic block_valid;
  logic primed_r;

  assign block_start = aligned.valid && position_r == '0;
  // The first output run after reset carries no block
  assign queue_pop = block_start && primed_r;
  assign block = block_start ? queue_head : block_r;
  assign block_valid = block_start ? primed_r : block_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      block_valid_r <= 1'b0;
      primed_r <= 1'b0;
      block_r <= '0;
    end else begin
      if (aligned.valid) begin
        position_r <= position_r + 1'b1;
      end
      if (block_start) begin
        block_valid_r <= primed_r;
        primed_r <= 1'b1;
        block_r <= queue_head;
      end
    end
  end

  // ROUNDING AND SATURATION
  function automatic logic signed [OUT_W-1:0] rounded(fdata_t value);
    logic signed [DATA_W:0] total;
    total = (DATA_W + 1)'(value) + (DATA_W + 1)'(1 << (FRAC_W - 1));
    return OUT_W'(total >>> FRAC_W);
  endfunction

  function automatic sample_t clipped(logic signed [OUT_W-1:0] value);
    if (value > OUT_MAX) begin
      return sample_t'(OUT_MAX);
    end else if (value < OUT_MIN) begin
      return sample_t'(OUT_MIN);
    end
    return sample_t'(value);
  endfunction

  logic signed [OUT_W-1:0] out_re;
  logic signed [OUT_W-1:0] out_im;
  logic saturated;
  logic emit;
  logic [BIN_W-1:0] natural_bin;

  assign out_re = rounded(aligned.data.re);
  assign out_im = rounded(aligned.data.im);
  assign saturated = out_re > OUT_MAX || out_re < OUT_MIN || out_im > OUT_MAX || out_im < OUT_MIN;
  assign emit = aligned.valid && block_valid && block.transform;

  always_comb begin
    for (int i = 0; i < BIN_W; i++) begin
      natural_bin[i] = position_r[BIN_W-1-i];
    end
  end

  fbin_t  bin_r;
  count_t sat_count_r;
  count_t discard_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_r.valid <= 1'b0;
      bin_r.first <= 1'b0;
      bin_r.last <= 1'b0;
      bin_r.inverse <= 1'b0;
      bin_r.disc <= 1'b0;
      bin_r.partial <= 1'b0;
      bin_r.bin <= '0;
      bin_r.tag <= '0;
      bin_r.exponent <= '0;
      sat_count_r <= '0;
      discard_count_r <= '0;
    end else begin
      bin_r.valid <= emit;
      bin_r.first <= position_r == '0;
      bin_r.last <= position_r == POS_W'(FFT_N - 1);
      bin_r.inverse <= block.inverse;
      bin_r.disc <= block.disc;
      bin_r.partial <= block.partial;
      bin_r.bin <= natural_bin;
      bin_r.tag <= block.tag;
      bin_r.exponent <= block.exponent;
      if (emit && saturated) begin
        sat_count_r <= sat_count_r + 1'b1;
      end
      discard_count_r <= discard_count_r + CNT_W'(discards);
    end
    bin_r.data.i <= block.inverse ? clipped(out_im) : clipped(out_re);
    bin_r.data.q <= block.inverse ? clipped(out_re) : clipped(out_im);
  end

  assign o_bin = bin_r;
  assign o_sat_count = sat_count_r;
  assign o_discard_count = discard_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_start |-> !queue_full)
  else $error("cup_fft: run queue overflow");

  a_run_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (block_start && primed_r) |-> !queue_empty)
  else $error("cup_fft: block leaves the pipeline without its run");

  // A block is emitted whole: a bin follows every bin until the last one
  a_two_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count <= 2)
  else $error("cup_fft: more than two runs in flight");

  // The exponent that scaled the stages is the one reported with the block
  a_exponent_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> aligned.exponent == block.exponent)
  else $error("cup_fft: stage scaling differs from the block exponent");

  a_block_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bin.valid && !o_bin.last) |=> o_bin.valid)
  else $error("cup_fft: block interrupted at the output");

  a_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bin.valid && o_bin.last) |=> (!o_bin.valid || o_bin.first))
  else $error("cup_fft: block does not start with its first bin");

  a_exponent_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bin.valid && !o_bin.last) |=> $stable(
      o_bin.exponent
  ) && $stable(
      o_bin.tag
  ) && $stable(
      o_bin.inverse
  ) && $stable(
      o_bin.disc
  ) && $stable(
      o_bin.partial
  ))
  else $error("cup_fft: block fields change inside a block");

  a_partial_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bin.valid && o_bin.partial |-> o_bin.disc && !o_bin.inverse)
  else $error("cup_fft: partial bin outside the first forward block after a re-anchor");
`endif

endmodule
