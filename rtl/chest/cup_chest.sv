// Channel estimator: symbol buffer, pilot engine, natural-order pass and their schedule.
module cup_chest
  import cup_pkg::*;
  import cup_chest_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_coef_rst_n,  // block reset of the Wiener coefficient store
    input fbin_t i_bin,
    input logic i_fft_anchor,  // a re-anchor reached the FFT input
    input logic i_mode_anchor,  // the mode machine re-anchors the resampler
    input frame_cfg_tab_t i_frame_cfg,
    input mode_e i_mode,
    input cplx16_t i_plateau_p,  // sets the CFO shift of the product
    input logic i_coef_we,
    input logic [9:0] i_coef_addr,
    input logic [15:0] i_coef_wdata,
    output eqin_t o_eq,
    output prof_in_t o_prof,
    output finv_t o_finv,
    output disc_t o_disc,
    output logic signed [TIMING_WRAPPED_W-1:0] o_timing_wrapped,
    output logic o_comb_init,
    output logic o_comb_valid,
    output count_t o_overrun_count,
    output sym_tag_t o_overrun_tag
);

  // RE-ANCHOR
  // Everything in the unit when a re-anchor is requested or reaches the FFT
  // is older than the re-anchor. Queued jobs are dropped, and a job already
  // in the pilot engine or the pass runs on without initializing the comb or
  // sending its discriminators.
  logic drop;

  assign drop = i_fft_anchor || i_mode_anchor;

  // WRITE SIDE
  logic [1:0] wr_we;
  logic [BIN_W-1:0] wr_addr;
  logic [31:0] wr_wdata;
  logic [1:0] bank_full;
  logic [1:0] bank_writing;
  job_t [1:0] bank_job;
  logic release_bank;
  logic release_index;
  logic pass_bank_r;
  logic job_bank_r;
  logic [1:0] claimed_r;

  cup_chest_wr u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bin          (i_bin),
      .i_release      (release_bank),
      .i_release_bank (release_index),
      .i_drop         (drop),
      .i_claimed      (claimed_r),
      .i_next_bank    (job_bank_r),
      .i_fft_anchor   (i_fft_anchor),
      .o_we           (wr_we),
      .o_addr         (wr_addr),
      .o_wdata        (wr_wdata),
      .o_full         (bank_full),
      .o_writing      (bank_writing),
      .o_job          (bank_job),
      .o_overrun_count(o_overrun_count),
      .o_overrun_tag  (o_overrun_tag)
  );

  // SCHEDULE
  // Jobs take the banks in turn. The pilot engine of a symbol starts only once the
  // previous pass has made its last comb access, so its sums see the comb as left
  // by every earlier symbol.
  logic pilot_bank_r;
  logic pilot_start;
  logic pilot_busy;
  logic pilot_reading;
  logic cfg_valid;
  pass_cfg_t cfg;
  logic pass_start;
  logic pass_busy;
  logic pass_comb_busy;
  logic [FFT_EXP_W-1:0] comb_exp;
  logic comb_written;
  job_t next_job;
  logic pilot_stale_r;  // the pilot engine's job is older than a re-anchor
  logic cfg_discard;
  logic pass_done;

  assign next_job = bank_job[job_bank_r];
  assign pilot_start = bank_full[job_bank_r] && !claimed_r[job_bank_r] && !pilot_busy && !pass_comb_busy
                    && !drop;
  assign pass_start = cfg_valid && !pass_busy && !pilot_stale_r && !drop;

  // A stale job leaves the pilot engine without a pass and frees its bank
  assign cfg_discard = cfg_valid && !pass_busy && pilot_stale_r;
  assign release_bank = pass_done || cfg_discard;
  assign release_index = cfg_discard ? pilot_bank_r : pass_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_bank_r <= 1'b0;
      pilot_bank_r <= 1'b0;
      pass_bank_r <= 1'b0;
      claimed_r <= '0;
      pilot_stale_r <= 1'b0;
    end else begin
      if (pilot_start) begin
        pilot_stale_r <= 1'b0;
      end else if (drop && pilot_busy) begin
        pilot_stale_r <= 1'b1;
      end
      if (pilot_start) begin
        job_bank_r   <= !job_bank_r;
        pilot_bank_r <= job_bank_r;
      end
      if (pass_start) begin
        pass_bank_r <= pilot_bank_r;
      end
      for (int bank = 0; bank < 2; bank++) begin
        if (pilot_start && job_bank_r == 1'(bank)) begin
          claimed_r[bank] <= 1'b1;
        end else if (release_bank && release_index == 1'(bank)) begin
          claimed_r[bank] <= 1'b0;
        end
      end
    end
  end

  // SYMBOL BUFFER
  // RAM enables are held low in reset, so a random power-up state writes nothing
  logic pilot_rd;
  logic [BIN_W-1:0] pilot_addr;
  logic pass_rd;
  logic [BIN_W-1:0] pass_addr;
  logic [1:0][31:0] bank_rdata;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic read_pilot;
    logic read_pass;

    assign read_pilot = pilot_rd && (pilot_bank_r == 1'(bank));
    assign read_pass  = pass_rd && (pass_bank_r == 1'(bank));

    cup_ram_sp #(
        .DEPTH(FFT_N),
        .WIDTH(32)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_rst_n && (wr_we[bank] || read_pilot || read_pass)),
        .i_we   (wr_we[bank]),
        .i_addr (wr_we[bank] ? wr_addr : (read_pilot ? pilot_addr : pass_addr)),
        .i_wdata(wr_wdata),
        .o_rdata(bank_rdata[bank])
    );
  end

  // COMB
  logic pilot_comb_rd;
  logic [COMB_W-1:0] pilot_comb_addr;
  logic pass_comb_en;
  logic pass_comb_we;
  logic [COMB_W-1:0] pass_comb_addr;
  logic [31:0] pass_comb_wdata;
  logic [31:0] comb_rdata;

  cup_ram_sp #(
      .DEPTH(COMB_ENTRIES),
      .WIDTH(32)
  ) u_comb (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (pilot_comb_rd || pass_comb_en)),
      .i_we   (pass_comb_we),
      .i_addr (pilot_comb_rd ? pilot_comb_addr : pass_comb_addr),
      .i_wdata(pass_comb_wdata),
      .o_rdata(comb_rdata)
  );

  // PILOT ENGINE
  disc_t pilot_disc;
  logic signed [TIMING_WRAPPED_W-1:0] pilot_timing_wrapped;

  cup_chest_pilot u_pilot (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (pilot_start),
      .i_job           (next_job),
      .i_backoff       (i_frame_cfg[next_job.tag.frame_gen].backoff),
      .i_comb_exp      (comb_exp),
      .i_comb_written  (comb_written),
      .o_bank_rd       (pilot_rd),
      .o_bank_addr     (pilot_addr),
      .i_bank_rdata    (bank_rdata[pilot_bank_r]),
      .o_comb_rd       (pilot_comb_rd),
      .o_comb_addr     (pilot_comb_addr),
      .i_comb_rdata    (comb_rdata),
      .o_busy          (pilot_busy),
      .o_reading       (pilot_reading),
      .o_cfg_valid     (cfg_valid),
      .o_cfg           (cfg),
      .i_cfg_take      (pass_start || cfg_discard),
      .o_disc          (pilot_disc),
      .o_timing_wrapped(pilot_timing_wrapped)
  );

  // PASS
  /* verilator lint_off UNUSEDSIGNAL */
  finv_t pre_est;  // the slope counts the bins itself and needs no last
  /* verilator lint_on UNUSEDSIGNAL */

  cup_chest_pass u_pass (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (pass_start),
      .i_cfg         (cfg),
      .i_frame_cfg   (i_frame_cfg),
      .i_mode        (i_mode),
      .i_drop        (drop),
      .i_disc_clear  (pilot_start && next_job.disc),
      .i_plateau_p   (i_plateau_p),
      .o_bank_rd     (pass_rd),
      .o_bank_addr   (pass_addr),
      .i_bank_rdata  (bank_rdata[pass_bank_r]),
      .o_comb_en     (pass_comb_en),
      .o_comb_we     (pass_comb_we),
      .o_comb_addr   (pass_comb_addr),
      .o_comb_wdata  (pass_comb_wdata),
      .i_comb_rdata  (comb_rdata),
      .i_coef_rst_n  (i_coef_rst_n),
      .i_coef_we     (i_coef_we),
      .i_coef_addr   (i_coef_addr),
      .i_coef_wdata  (i_coef_wdata),
      .o_eq          (o_eq),
      .o_prof        (o_prof),
      .o_finv        (o_finv),
      .o_pre_est     (pre_est),
      .o_comb_init   (o_comb_init),
      .o_comb_valid  (o_comb_valid),
      .o_comb_written(comb_written),
      .o_comb_exp    (comb_exp),
      .o_busy        (pass_busy),
      .o_comb_busy   (pass_comb_busy),
      .o_bank_done   (pass_done)
  );

  // PREAMBLE TIMING
  // The pilot engine raises the preamble's set when the job starts, before the
  // pass has an estimate. The set is held and leaves with the timing instead.
  logic               slope_valid;
  logic signed [15:0] slope_timing;
  disc_t              preamble_set_r;
  logic               preamble_held_r;
  logic               slope_owed_r;  // a preamble pass has started, its timing is still to come
  logic               slope_stale_r;  // that timing belongs to a job older than a re-anchor
  logic               slope_live;
  logic               pilot_disc_live;

  assign pilot_disc_live = pilot_disc.valid && !pilot_stale_r && !drop;
  assign slope_live = slope_valid && !slope_stale_r && !drop;

  cup_chest_slope u_slope (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (pre_est.valid),
      .i_first  (pre_est.first),
      .i_hp     (pre_est.data),
      .i_backoff(i_frame_cfg[preamble_set_r.tag.frame_gen].backoff),
      .o_valid  (slope_valid),
      .o_timing (slope_timing)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preamble_set_r <= '0;
    end else if (pilot_disc_live && pilot_disc.preamble) begin
      preamble_set_r <= pilot_disc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preamble_held_r <= 1'b0;
      slope_owed_r <= 1'b0;
      slope_stale_r <= 1'b0;
    end else begin
      if (drop) begin
        preamble_held_r <= 1'b0;
      end else if (pilot_disc_live && pilot_disc.preamble) begin
        preamble_held_r <= 1'b1;
      end else if (slope_live) begin
        preamble_held_r <= 1'b0;
      end

      if (pass_start && cfg.job.preamble && !cfg.job.partial) begin
        slope_owed_r <= 1'b1;
      end else if (slope_valid) begin
        slope_owed_r <= 1'b0;
      end

      if (slope_valid) begin
        slope_stale_r <= 1'b0;
      end else if (drop && slope_owed_r) begin
        slope_stale_r <= 1'b1;
      end
    end
  end

  always_comb begin
    o_disc = pilot_disc;
    o_disc.valid = pilot_disc_live && !pilot_disc.preamble;
    o_timing_wrapped = pilot_timing_wrapped;
    if (slope_live) begin
      o_disc = preamble_set_r;
      o_disc.valid = 1'b1;
      o_disc.timing = slope_timing;
      o_timing_wrapped = '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_preamble_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slope_live |-> preamble_held_r);
  a_slope_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slope_valid |-> slope_owed_r);
  a_one_slope_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_start && cfg.job.preamble |-> !slope_owed_r);
  a_release_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pass_done && cfg_discard));
  a_partial_no_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_disc.valid && pilot_disc.preamble |->
      !cfg.job.partial);
  a_disc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slope_valid |-> !pilot_disc.valid);
  a_pass_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_rd |-> !bank_writing[pass_bank_r]);
  a_pilot_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_rd |-> !bank_writing[pilot_bank_r]);
  a_banks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_rd && pass_rd |-> pilot_bank_r != pass_bank_r);
  a_comb_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pilot_comb_rd && pass_comb_en));
  a_pilot_reads_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_reading |-> bank_full[pilot_bank_r]);
`endif

endmodule
