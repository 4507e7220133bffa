// Delay profile: per-frame first path, kept taps and arrival offset from the comb refreshes.
module cup_profile
  import cup_pkg::*;
  import cup_profile_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  prof_in_t              i_prof,
    input  frame_cfg_tab_t        i_frame_cfg,
    input  logic                  i_comb_valid,
    input  logic           [15:0] i_threshold,
    input  txs_t                  i_txs,
    input  logic                  i_commit,      // first sample of a newer frame
    input  loop_corr_t            i_loop,
    input  tl_state_t             i_tl,
    output prof_result_t          o_result
);

  // INVALIDATION
  logic comb_valid_r;
  logic invalidate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_valid_r <= 1'b0;
    end else begin
      comb_valid_r <= i_comb_valid;
    end
  end

  assign invalidate = comb_valid_r && !i_comb_valid;

  // PROFILE PIPELINE
  // One profile at a time in each of load, transform and power pass. Every
  // profile carries the tag of the frame it was accepted in, so a frame
  // close waits only for its own profiles. Two bits tell apart the open
  // frame and the two frames whose closes can wait.
  localparam int unsigned FRAME_TAG_W = 2;

  logic [FRAME_TAG_W-1:0] frame_tag_r;
  logic in_busy;
  logic in_done;
  logic fft_busy;
  logic fft_done;
  logic power_busy;
  logic power_done;
  logic eval_busy;
  logic eval_done;
  logic accept;
  logic fft_start;
  logic power_start;
  logic loaded_r;
  logic power_pending_r;
  logic [FRAME_TAG_W-1:0] in_tag_r;
  logic [FRAME_TAG_W-1:0] loaded_tag_r;
  logic [FRAME_TAG_W-1:0] fft_tag_r;
  logic [FRAME_TAG_W-1:0] power_tag_r;
  logic [SYMBOL_W-1:0] in_symbol_r;
  logic [SYMBOL_W-1:0] loaded_symbol_r;
  logic in_group_r;
  logic loaded_group_r;
  logic fft_group_r;
  logic power_group_r;
  logic [BACKOFF_W-1:0] in_backoff_r;
  logic [BACKOFF_W-1:0] loaded_backoff_r;
  logic [BACKOFF_W-1:0] fft_backoff_r;
  logic [BACKOFF_W-1:0] power_backoff_r;
  logic close_pending_r;
  logic [FRAME_TAG_W-1:0] closing_tag_r;
  logic close_queued_r;
  logic [FRAME_TAG_W-1:0] queued_tag_r;
  logic frame_commit;
  logic old_in_flight;
  logic eval_start;
  logic abort;

  assign abort = invalidate;
  assign accept = i_prof.valid && i_prof.first && i_prof.refresh && i_comb_valid && !in_busy &&
      !loaded_r && !fft_busy && !power_pending_r && !power_busy && !invalidate;
  assign fft_start = loaded_r && !fft_busy && !power_busy && !power_pending_r && !abort;
  assign power_start = power_pending_r && !power_busy && !eval_busy && !abort &&
      (!close_pending_r || fft_tag_r == closing_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      loaded_r <= 1'b0;
      power_pending_r <= 1'b0;
    end else begin
      if (in_done) begin
        loaded_r <= 1'b1;
      end else if (fft_start) begin
        loaded_r <= 1'b0;
      end
      if (fft_done) begin
        power_pending_r <= 1'b1;
      end else if (power_start) begin
        power_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tag_r         <= '0;
      in_symbol_r      <= '0;
      in_group_r       <= 1'b0;
      in_backoff_r     <= '0;
      loaded_tag_r     <= '0;
      loaded_symbol_r  <= '0;
      loaded_group_r   <= 1'b0;
      loaded_backoff_r <= '0;
      fft_tag_r        <= '0;
      fft_group_r      <= 1'b0;
      fft_backoff_r    <= '0;
      power_tag_r      <= '0;
      power_group_r    <= 1'b0;
      power_backoff_r  <= '0;
    end else begin
      if (accept) begin
        in_tag_r <= frame_tag_r;
        in_symbol_r <= i_prof.tag.symbol;
        in_group_r <= i_prof.tag.symbol >= SYMBOL_W'(LATE_SYMBOL);
        in_backoff_r <= i_frame_cfg[i_prof.tag.frame_gen].backoff;
      end
      if (in_done) begin
        loaded_tag_r <= in_tag_r;
        loaded_symbol_r <= in_symbol_r;
        loaded_group_r <= in_group_r;
        loaded_backoff_r <= in_backoff_r;
      end
      if (fft_start) begin
        fft_tag_r <= loaded_tag_r;
        fft_group_r <= loaded_group_r;
        fft_backoff_r <= loaded_backoff_r;
      end
      if (power_start) begin
        power_tag_r <= fft_tag_r;
        power_group_r <= fft_group_r;
        power_backoff_r <= fft_backoff_r;
      end
    end
  end

  // LOAD
  logic load_we;
  logic [WORD_W-1:0] load_addr;
  pword_t load_wdata;

  cup_profile_in u_in (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_prof   (i_prof),
      .i_start  (accept),
      .i_backoff(i_frame_cfg[i_prof.tag.frame_gen].backoff),
      .i_abort  (abort),
      .o_we     (load_we),
      .o_addr   (load_addr),
      .o_wdata  (load_wdata),
      .o_busy   (in_busy),
      .o_done   (in_done)
  );

  // TRANSFORM
  logic power_rd_en;
  logic [WORD_W-1:0] power_rd_addr;
  pword_t power_rd_data;

  cup_profile_fft u_fft (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (abort),
      .i_load_we   (load_we),
      .i_load_addr (load_addr),
      .i_load_wdata(load_wdata),
      .i_start     (fft_start),
      .o_busy      (fft_busy),
      .o_done      (fft_done),
      .i_rd_en     (power_rd_en),
      .i_rd_addr   (power_rd_addr),
      .o_rd_data   (power_rd_data)
  );

  // POWERS AND ACCUMULATORS
  logic [COUNT_W-1:0] count_r;
  logic [GROUPS-1:0][COUNT_W-1:0] group_count_r;
  logic [GROUPS-1:0] group_empty;
  logic [WEIGHT_W-1:0] weight;
  logic eval_group;
  logic eval_rd_en;
  logic [WORD_W-1:0] eval_rd_addr;
  acc_t [WORD_POINTS-1:0] eval_rd_data;

  cup_profile_power u_power (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (abort),
      .i_start     (power_start),
      .i_first     (group_count_r[fft_group_r] == '0),
      .i_group     (fft_group_r),
      .o_rd_en     (power_rd_en),
      .o_rd_addr   (power_rd_addr),
      .i_rd_data   (power_rd_data),
      .o_busy      (power_busy),
      .o_done      (power_done),
      .o_weight    (weight),
      .i_eval_en   (eval_rd_en),
      .i_eval_group(eval_group),
      .i_eval_addr (eval_rd_addr),
      .o_eval_data (eval_rd_data)
  );

  // FRAME STATE
  logic [FRAME_W-1:0] closing_frame_r;
  logic [FRAME_W-1:0] queued_frame_r;
  logic [FRAME_W-1:0] eval_frame_r;
  logic [BACKOFF_W-1:0] frame_backoff_r;
  logic [COUNT_W-1:0] eval_count_r;
  logic frame_clear;

  assign frame_clear = eval_done || (invalidate && !eval_busy);
  assign old_in_flight = ((in_busy || in_done) && in_tag_r == closing_tag_r) ||
      (loaded_r && loaded_tag_r == closing_tag_r) ||
      ((fft_busy || fft_done || power_pending_r) && fft_tag_r == closing_tag_r) ||
      (power_busy && power_tag_r == closing_tag_r) || power_done;
  // A close never starts in the cycle that clears the previous frame, which
  // would also clear the loop terms' close request.
  assign eval_start = close_pending_r && !old_in_flight && !eval_busy && !eval_done && !invalidate;

  // A re-anchor's commit while a close waits opens no frame, so the pending
  // close keeps its frame and the profiles since the last frame commit stay
  // in the open frame.
  assign frame_commit = i_commit && !(close_pending_r && i_txs.disc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_tag_r <= '0;
      closing_tag_r <= '0;
      close_pending_r <= 1'b0;
      close_queued_r <= 1'b0;
      queued_tag_r <= '0;
      count_r <= '0;
      group_count_r <= '0;
      eval_count_r <= '0;
      closing_frame_r <= '0;
      queued_frame_r <= '0;
      eval_frame_r <= '0;
      frame_backoff_r <= '0;
    end else begin
      // CLOSE QUEUE
      // A frame commit takes the pending close if it is free or starts in
      // this cycle, and waits behind it otherwise.
      if (frame_commit) begin
        frame_tag_r <= frame_tag_r + 1'b1;
      end
      if (eval_start) begin
        eval_frame_r <= closing_frame_r;
      end
      if (frame_commit && (!close_pending_r || (eval_start && !close_queued_r))) begin
        closing_tag_r   <= frame_tag_r;
        close_pending_r <= 1'b1;
        closing_frame_r <= i_txs.tag.frame - 1'b1;
      end else if (eval_start && close_queued_r) begin
        closing_tag_r   <= queued_tag_r;
        closing_frame_r <= queued_frame_r;
      end else if (eval_start) begin
        close_pending_r <= 1'b0;
      end
      if (frame_commit && close_pending_r && (close_queued_r || !eval_start)) begin
        queued_tag_r   <= frame_tag_r;
        close_queued_r <= 1'b1;
        queued_frame_r <= i_txs.tag.frame - 1'b1;
      end else if (eval_start) begin
        close_queued_r <= 1'b0;
      end

      if (eval_start) begin
        eval_count_r <= count_r;
      end
      if (frame_clear) begin
        count_r <= '0;
        group_count_r <= '0;
      end else if (power_done) begin
        if (count_r != '1) begin
          count_r <= count_r + 1'b1;
        end
        if (group_count_r[power_group_r] != '1) begin
          group_count_r[power_group_r] <= group_count_r[power_group_r] + 1'b1;
        end
        frame_backoff_r <= power_backoff_r;
      end
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_empty
    assign group_empty[group] = group_count_r[group] == '0;
  end

  // LOOP TERMS
  logic corr_ready;
  logic [GROUPS-1:0][30:0] sum_w;
  logic [GROUPS-1:0][63:0] sum_u;
  logic [GROUPS-1:0][63:0] sum_c;
  logic [GROUPS-1:0][31:0] sum_n;
  logic [30:0] late_weight;
  logic [30:0] frame_weight;

  cup_profile_corr u_corr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_loop        (i_loop),
      .i_tl          (i_tl),
      .i_txs         (i_txs),
      .i_commit      (i_commit),
      .i_take        (fft_start),
      .i_take_symbol (loaded_symbol_r),
      .i_store       (power_done && !frame_clear),
      .i_store_group (power_group_r),
      .i_weight      (weight),
      .i_clear       (frame_clear),
      .i_close       (eval_start),
      .o_ready       (corr_ready),
      .o_sum_w       (sum_w),
      .o_sum_u       (sum_u),
      .o_sum_c       (sum_c),
      .o_sum_n       (sum_n),
      .o_late_weight (late_weight),
      .o_frame_weight(frame_weight)
  );

  // GROUP EVALUATION
  logic group_start;
  logic group_busy;
  logic group_done;
  logic group_found;
  logic group_outside;
  logic signed [31:0] group_path;
  logic signed [31:0] group_last;
  logic [31:0] group_kept;
  logic eval_mul_start;
  logic [63:0] eval_mul_value;
  logic [15:0] eval_mul_factor;
  logic eval_div_start;
  logic [63:0] eval_div_dividend;
  logic [30:0] eval_div_divisor;
  logic mul_done;
  logic [79:0] mul_product;
  logic div_done;
  logic [63:0] div_quotient;

  cup_profile_eval u_eval (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (group_start),
      .i_threshold   (i_threshold),
      .o_rd_en       (eval_rd_en),
      .o_rd_addr     (eval_rd_addr),
      .i_rd_data     (eval_rd_data),
      .o_mul_start   (eval_mul_start),
      .o_mul_value   (eval_mul_value),
      .o_mul_factor  (eval_mul_factor),
      .i_mul_done    (mul_done),
      .i_mul_product (mul_product),
      .o_div_start   (eval_div_start),
      .o_div_dividend(eval_div_dividend),
      .o_div_divisor (eval_div_divisor),
      .i_div_done    (div_done),
      .i_div_quotient(div_quotient),
      .o_busy        (group_busy),
      .o_done        (group_done),
      .o_found       (group_found),
      .o_outside     (group_outside),
      .o_first_path  (group_path),
      .o_last_tap    (group_last),
      .o_kept_power  (group_kept)
  );

  // FRAME ARRIVAL
  logic found;
  logic outside;
  logic signed [31:0] first_path;
  logic signed [31:0] mean_path;
  logic signed [31:0] last_tap;
  logic [31:0] kept_power;
  logic signed [31:0] offset;

  cup_profile_arrival u_arrival (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (eval_start),
      .i_empty            (group_empty),
      .i_backoff          (frame_backoff_r),
      .o_eval_start       (group_start),
      .o_eval_group       (eval_group),
      .i_eval_done        (group_done),
      .i_eval_found       (group_found),
      .i_eval_outside     (group_outside),
      .i_eval_path        (group_path),
      .i_eval_last        (group_last),
      .i_eval_kept        (group_kept),
      .i_eval_mul_start   (eval_mul_start),
      .i_eval_mul_value   (eval_mul_value),
      .i_eval_mul_factor  (eval_mul_factor),
      .i_eval_div_start   (eval_div_start),
      .i_eval_div_dividend(eval_div_dividend),
      .i_eval_div_divisor (eval_div_divisor),
      .o_mul_done         (mul_done),
      .o_mul_product      (mul_product),
      .o_div_done         (div_done),
      .o_div_quotient     (div_quotient),
      .i_corr_ready       (corr_ready),
      .i_sum_w            (sum_w),
      .i_sum_u            (sum_u),
      .i_sum_c            (sum_c),
      .i_sum_n            (sum_n),
      .i_late_weight      (late_weight),
      .i_frame_weight     (frame_weight),
      .o_busy             (eval_busy),
      .o_done             (eval_done),
      .o_found            (found),
      .o_outside          (outside),
      .o_first_path       (first_path),
      .o_mean_path        (mean_path),
      .o_last_tap         (last_tap),
      .o_kept_power       (kept_power),
      .o_offset           (offset)
  );

  // RESULT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result <= '0;
    end else begin
      o_result.valid <= eval_done;
      if (eval_done) begin
        o_result.frame <= eval_frame_r;
        o_result.found <= found;
        o_result.outside <= outside;
        o_result.count <= eval_count_r;
        o_result.backoff <= frame_backoff_r;
        o_result.first_path <= first_path;
        o_result.mean_path <= mean_path;
        o_result.last_tap <= last_tap;
        o_result.kept_power <= kept_power;
        o_result.offset <= offset;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_refresh_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prof.valid && i_prof.first && i_prof.refresh && i_comb_valid |-> accept);
  // Every frame commit finds a free close
  a_close_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_commit && close_queued_r |-> eval_start);
  a_queue_behind_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_queued_r |-> close_pending_r);
  a_commit_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> i_txs.valid);
  a_power_outside_eval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) power_busy |-> !eval_busy);
  a_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result.valid |=> !o_result.valid);
  a_group_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_busy |-> eval_busy);
  a_found_has_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result.valid && o_result.found |-> o_result.count != '0);
`endif

endmodule
