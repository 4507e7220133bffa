// Window selection of the FFT input: CP removal and inverse blocks.
module cup_fft_window (
    input logic i_clk,
    input logic i_rst_n,
    input cup_pkg::txs_t i_txs,
    input cup_pkg::finv_t i_finv,
    input cup_pkg::frame_cfg_tab_t i_frame_cfg,
    input logic i_free,  // a new block may start
    input cup_fft_pkg::index_limit_t i_head_limit,  // a block may start at an index below this
    output cup_fft_pkg::fwrite_t o_write,
    output logic o_write_last,  // with o_write: block complete
    output logic o_busy,  // a block is being collected
    output logic [1:0] o_discards,  // windows or blocks dropped this cycle
    output logic o_anchor  // first sample after a re-anchor, none pending
);

  import cup_pkg::*;
  import cup_fft_pkg::*;

  typedef enum logic [1:0] {
    FWD_IDLE    = 2'd0,
    FWD_COLLECT = 2'd1,
    FWD_SKIP    = 2'd2
  } fwd_state_e;

  localparam logic [POS_W-1:0] LAST_INDEX = POS_W'(FFT_N - 1);
  localparam int unsigned OFFSET_W = SAMPLE_IDX_W + 1;

  // INPUT REGISTERS
  txs_t  txs_r;
  finv_t finv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txs_r.valid  <= 1'b0;
      txs_r.disc   <= 1'b0;
      txs_r.tag    <= '0;
      txs_r.sample <= '0;
      finv_r.valid <= 1'b0;
      finv_r.first <= 1'b0;
      finv_r.last  <= 1'b0;
    end else begin
      txs_r.valid  <= i_txs.valid;
      txs_r.disc   <= i_txs.disc;
      txs_r.tag    <= i_txs.tag;
      txs_r.sample <= i_txs.sample;
      finv_r.valid <= i_finv.valid;
      finv_r.first <= i_finv.first;
      finv_r.last  <= i_finv.last;
    end
    txs_r.data  <= i_txs.data;
    finv_r.data <= i_finv.data;
  end

  // WINDOW POSITION
  logic [BACKOFF_W-1:0] backoff;
  logic signed [OFFSET_W-1:0] offset;
  logic in_window;
  logic [POS_W-1:0] window_index;

  assign backoff = i_frame_cfg[txs_r.tag.frame_gen].backoff;
  assign offset = signed'(OFFSET_W'(txs_r.sample)) - signed'(OFFSET_W'(CP_LEN)) + signed'(OFFSET_W'(backoff));
  assign in_window = (offset >= 0) && (offset < signed'(OFFSET_W'(FFT_N)));
  assign window_index = POS_W'(offset);

  // STATE
  fwd_state_e fwd_state_r;
  fwd_state_e fwd_state_nxt;
  logic inv_active_r;
  logic inv_active_nxt;
  logic [POS_W-1:0] index_r;
  logic [POS_W-1:0] index_nxt;
  sym_tag_t tag_r;
  sym_tag_t tag_nxt;
  sym_tag_t skip_tag_r;
  sym_tag_t skip_tag_nxt;
  logic [POS_W-1:0] head_r;
  logic [POS_W-1:0] head_nxt;
  logic anchor_pending_r;  // re-anchor seen, its first forward block not yet complete
  logic anchor_pending_nxt;
  logic anchor_sample;

  // INVERSE BLOCKS
  logic inv_start;
  logic inv_continue;
  logic inv_abort;
  logic inv_accept;
  logic inv_refuse;

  assign inv_start = finv_r.valid && finv_r.first;
  assign inv_continue = inv_active_r && finv_r.valid && !finv_r.first
                     && (!finv_r.last || index_r == LAST_INDEX);
  assign inv_abort = inv_active_r && finv_r.valid && !inv_continue;
  assign inv_accept = inv_start && i_free;
  assign inv_refuse = inv_start && !i_free;

  // RESAMPLER WINDOWS
  logic fwd_continue;
  logic fwd_abort;
  logic fwd_fresh;
  logic fwd_start;
  logic fwd_new_loss;
  logic given_up;
  logic head_allowed;
  logic head_room;
  fwd_state_e state_after_abort;
  sym_tag_t skip_tag_after_abort;

  assign anchor_sample = txs_r.valid && txs_r.disc;
  assign fwd_continue = fwd_state_r == FWD_COLLECT && txs_r.valid && !txs_r.disc && !inv_start
                     && txs_r.tag == tag_r && in_window && window_index == index_r;
  assign fwd_abort = fwd_state_r == FWD_COLLECT && !fwd_continue && (txs_r.valid || inv_start);
  assign state_after_abort = fwd_abort ? FWD_SKIP : fwd_state_r;
  assign skip_tag_after_abort = fwd_abort ? tag_r : skip_tag_r;
  assign given_up = state_after_abort == FWD_SKIP && skip_tag_after_abort == txs_r.tag;
  assign fwd_fresh = txs_r.valid && !fwd_continue && in_window;

  // Head start
  // Only a disc sample takes up a preamble window that was already given up.
  // A later sample of that window would restart a window counted as lost.
  assign head_allowed = txs_r.tag.symbol == '0 && (anchor_sample || (anchor_pending_r && !given_up));
  assign head_room = index_limit_t'(window_index) < i_head_limit;
  assign fwd_start = fwd_fresh && (window_index == '0 || (head_allowed && head_room))
                  && !inv_start && !inv_active_r && i_free;
  assign fwd_new_loss = fwd_fresh && !fwd_start && !given_up;

  always_comb begin
    fwd_state_nxt = state_after_abort;
    skip_tag_nxt  = skip_tag_after_abort;
    if ((fwd_continue || fwd_start) && window_index == LAST_INDEX) begin
      fwd_state_nxt = FWD_IDLE;
    end else if (fwd_start) begin
      fwd_state_nxt = FWD_COLLECT;
    end else if (fwd_fresh) begin
      fwd_state_nxt = FWD_SKIP;
      skip_tag_nxt  = txs_r.tag;
    end else if (txs_r.valid && !fwd_continue) begin
      fwd_state_nxt = FWD_IDLE;
    end
  end

  // WRITE STREAM
  fwrite_t write_nxt;
  logic last_nxt;

  always_comb begin
    inv_active_nxt = inv_active_r;
    index_nxt = index_r;
    tag_nxt = tag_r;
    head_nxt = head_r;
    write_nxt = '0;
    write_nxt.tag = tag_r;
    write_nxt.head = head_r;
    if (inv_accept) begin
      inv_active_nxt = 1'b1;
      head_nxt = '0;
      write_nxt.valid = 1'b1;
      write_nxt.first = 1'b1;
      write_nxt.inverse = 1'b1;
      write_nxt.data = finv_r.data;
      write_nxt.index = '0;
      write_nxt.head = '0;
    end else if (inv_continue) begin
      write_nxt.valid = 1'b1;
      write_nxt.inverse = 1'b1;
      write_nxt.data = finv_r.data;
      write_nxt.index = index_r;
    end else if (fwd_start) begin
      head_nxt = window_index;
      write_nxt.valid = 1'b1;
      write_nxt.first = 1'b1;
      write_nxt.data = txs_r.data;
      write_nxt.index = window_index;
      write_nxt.head = window_index;
      write_nxt.tag = txs_r.tag;
      write_nxt.disc = anchor_pending_r || anchor_sample;
      tag_nxt = txs_r.tag;
    end else if (fwd_continue) begin
      write_nxt.valid = 1'b1;
      write_nxt.data  = txs_r.data;
      write_nxt.index = index_r;
      write_nxt.disc  = anchor_pending_r;
    end
    if ((inv_abort && !inv_accept) || inv_refuse) begin
      inv_active_nxt = 1'b0;
    end
    if (write_nxt.valid) begin
      index_nxt = write_nxt.index + 1'b1;
    end
    if (write_nxt.valid && write_nxt.inverse && write_nxt.index == LAST_INDEX) begin
      inv_active_nxt = 1'b0;
    end
  end

  assign last_nxt = write_nxt.valid && write_nxt.index == LAST_INDEX;

  // RE-ANCHOR
  // Only a re-anchor marks the next forward block. A dropped window costs its
  // own symbol and nothing else. The pulse goes out once per marked block, so
  // the estimator can pair the two.
  logic [1:0] losses;
  logic forward_last;

  assign losses = 2'(fwd_abort) + 2'(fwd_new_loss) + 2'(inv_abort || inv_refuse);
  assign forward_last = last_nxt && !write_nxt.inverse;
  // A head start on the last window index completes on its own disc sample
  assign anchor_pending_nxt = (anchor_pending_r || anchor_sample) && !forward_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_state_r <= FWD_IDLE;
      inv_active_r <= 1'b0;
      index_r <= '0;
      tag_r <= '0;
      skip_tag_r <= '0;
      head_r <= '0;
      anchor_pending_r <= 1'b0;
      o_write.valid <= 1'b0;
      o_write.first <= 1'b0;
      o_write.index <= '0;
      o_write.head <= '0;
      o_write.inverse <= 1'b0;
      o_write.tag <= '0;
      o_write.disc <= 1'b0;
      o_write_last <= 1'b0;
      o_discards <= '0;
      o_anchor <= 1'b0;
    end else begin
      fwd_state_r <= fwd_state_nxt;
      inv_active_r <= inv_active_nxt;
      index_r <= index_nxt;
      tag_r <= tag_nxt;
      skip_tag_r <= skip_tag_nxt;
      head_r <= head_nxt;
      anchor_pending_r <= anchor_pending_nxt;
      o_write.valid <= write_nxt.valid;
      o_write.first <= write_nxt.first;
      o_write.head <= write_nxt.head;
      o_write_last <= last_nxt;
      o_discards <= losses;
      o_anchor <= anchor_sample && !anchor_pending_r;
      o_write.index <= write_nxt.index;
      o_write.inverse <= write_nxt.inverse;
      o_write.tag <= write_nxt.tag;
      o_write.disc <= write_nxt.disc;
    end
    o_write.data <= write_nxt.data;
  end

  assign o_busy = fwd_state_r == FWD_COLLECT || inv_active_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(inv_active_r && fwd_state_r == FWD_COLLECT))
  else $error("cup_fft_window: inverse block and window collected together");

  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (inv_accept || fwd_start) |-> i_free)
  else $error("cup_fft_window: block started while the ring is not free");

  // The ring is busy only in a flush with a block waiting, and that block
  // completes after the flush ends, so the refusal path is a guard only.
  a_anchor_forward_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write.valid && o_write.inverse |-> !o_write.disc)
  else $error("cup_fft_window: inverse block marked as the first after a re-anchor");

  a_inv_never_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inv_refuse)
  else $error("cup_fft_window: inverse block refused");

  a_head_after_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write.valid && o_write.head != '0 |-> !o_write.inverse && o_write.disc && o_write.tag.symbol == '0)
  else $error("cup_fft_window: block started inside a window without a pending re-anchor");

  a_write_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write.valid |-> o_write.index >= o_write.head && (o_write.first == (o_write.index == o_write.head)))
  else $error("cup_fft_window: write below the block head");
`endif

endmodule
