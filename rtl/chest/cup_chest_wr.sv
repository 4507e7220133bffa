// Symbol-buffer write side: bank choice, per-bank job descriptor and overrun count.
module cup_chest_wr
  import cup_pkg::*;
  import cup_chest_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  fbin_t                i_bin,
    input  logic                 i_release,        // pass has finished reading i_release_bank
    input  logic                 i_release_bank,
    input  logic                 i_drop,           // drop every block not yet claimed
    input  logic     [      1:0] i_claimed,        // banks taken by the pilot engine or the pass
    input  logic                 i_next_bank,      // bank of the next job
    input  logic                 i_fft_anchor,     // a re-anchor reached the FFT input
    output logic     [      1:0] o_we,
    output logic     [BIN_W-1:0] o_addr,
    output logic     [     31:0] o_wdata,
    output logic     [      1:0] o_full,           // bank holds a whole symbol not yet released
    output logic     [      1:0] o_writing,
    output job_t     [      1:0] o_job,
    output count_t               o_overrun_count,
    output sym_tag_t             o_overrun_tag     // symbol of the last overrun
);

  // BLOCK STATE
  logic wr_bank_r;
  logic writing_r;
  logic disc_pending_r;
  logic [1:0] full_r;
  job_t [1:0] job_r;
  count_t overrun_count_r;
  sym_tag_t overrun_tag_r;

  // ANCHOR WAIT
  // Every re-anchor pulse of the FFT is followed by exactly one block with
  // disc, and the blocks ahead of that one were completed before the
  // re-anchor. They are dropped here, and so is every block that starts in a
  // cycle with a drop.
  logic [ANCHOR_WAIT_W-1:0] anchor_wait_r;
  logic [ANCHOR_WAIT_W-1:0] anchor_wait_nxt;
  logic anchor_match;

  logic data_bin;
  logic block_start;
  logic block_stale;
  logic block_drop;
  logic block_accept;

  assign data_bin = i_bin.valid && !i_bin.inverse;
  assign block_start = data_bin && i_bin.first;
  assign anchor_match = block_start && i_bin.disc && (anchor_wait_r != '0);
  assign anchor_wait_nxt = anchor_wait_r + ANCHOR_WAIT_W'(i_fft_anchor) - ANCHOR_WAIT_W'(anchor_match);
  assign block_stale = block_start && (i_drop || (anchor_wait_nxt != '0));
  assign block_drop = block_start && !block_stale && full_r[wr_bank_r];
  assign block_accept = block_start && !block_stale && !full_r[wr_bank_r];

  // BLOCK SPACING
  // Cycles since the first bin of the previous forward block, held at the
  // limit. The count starts at the limit, so the first block is never prompt.
  logic [GAP_W-1:0] gap_r;
  logic prompt;

  assign prompt = gap_r <= GAP_W'(PROMPT_GAP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '1;
    end else if (block_start) begin
      gap_r <= GAP_W'(1);
    end else if (gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // WRITE PORT
  logic we_r;
  logic last_r;
  logic bank_r;
  logic write_now;

  assign write_now = !i_drop && data_bin && (block_accept || (!i_bin.first && writing_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r   <= 1'b0;
      last_r <= 1'b0;
      bank_r <= 1'b0;
    end else begin
      we_r   <= write_now;
      last_r <= write_now && i_bin.last;
      bank_r <= wr_bank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_addr  <= i_bin.bin;
    o_wdata <= i_bin.data;
  end

  assign o_we = {we_r && bank_r, we_r && !bank_r};

  // BANK BOOKKEEPING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_r <= 1'b0;
      writing_r <= 1'b0;
      disc_pending_r <= 1'b0;
      full_r <= '0;
      job_r <= '0;
      overrun_count_r <= '0;
      overrun_tag_r <= '0;
      anchor_wait_r <= '0;
    end else begin
      anchor_wait_r <= anchor_wait_nxt;

      if (i_release) begin
        full_r[i_release_bank] <= 1'b0;
      end

      if (i_bin.valid && i_bin.inverse && i_bin.disc) begin
        disc_pending_r <= 1'b1;
      end

      if (block_drop) begin
        writing_r <= 1'b0;
        disc_pending_r <= disc_pending_r || i_bin.disc;
        overrun_count_r <= overrun_count_r + 1'b1;
        overrun_tag_r <= i_bin.tag;
      end else if (block_accept) begin
        writing_r <= !i_bin.last;
        wr_bank_r <= i_bin.last ? !wr_bank_r : wr_bank_r;
        disc_pending_r <= 1'b0;
        job_r[wr_bank_r].preamble <= i_bin.tag.symbol == '0;
        job_r[wr_bank_r].disc <= i_bin.disc || disc_pending_r;
        job_r[wr_bank_r].partial <= i_bin.partial;
        job_r[wr_bank_r].prompt <= prompt;
        job_r[wr_bank_r].exponent <= i_bin.exponent;
        job_r[wr_bank_r].tag <= i_bin.tag;
      end else if (block_start) begin
        writing_r <= 1'b0;
      end else if (data_bin && i_bin.last && writing_r) begin
        writing_r <= 1'b0;
        wr_bank_r <= !wr_bank_r;
      end

      // Full only once the last write has landed
      if (last_r) begin
        full_r[bank_r] <= 1'b1;
      end

      // A drop keeps the banks in use and restarts the writes on the next job's bank
      if (i_drop) begin
        writing_r <= 1'b0;
        wr_bank_r <= i_next_bank;
        for (int bank = 0; bank < 2; bank++) begin
          if (!i_claimed[bank]) begin
            full_r[bank] <= 1'b0;
          end
        end
      end
    end
  end

  assign o_full = full_r;
  assign o_writing = {writing_r && wr_bank_r, writing_r && !wr_bank_r} | o_we;
  assign o_job = job_r;
  assign o_overrun_count = overrun_count_r;
  assign o_overrun_tag = overrun_tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> full_r[i_release_bank]);
  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((o_we & full_r) != '0));
  a_anchor_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fft_anchor |-> anchor_wait_r != '1);
  a_drop_with_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fft_anchor |-> i_drop);
  a_partial_preamble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_start && i_bin.partial |->
      i_bin.tag.symbol == '0 && i_bin.disc);
`endif

endmodule
