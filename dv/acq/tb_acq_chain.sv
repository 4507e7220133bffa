// Testbench that runs the acquisition unit behind the real FFT and channel estimator.
module tb_acq_chain;
  import cup_pkg::*;

  localparam int unsigned FIELDS = 14;

  logic           clk;
  logic           rst_n;
  eslot_t         eslot;
  txs_t           txs;
  tstamp_t        preamble_t;
  fbin_t          bin;
  finv_t          finv;
  frame_cfg_tab_t frame_cfg;
  mode_e          mode;
  logic           abort;
  acq_cfg_t       cfg;
  acq_result_t    result;
  acq_status_t    status;
  cplx16_t        plateau_p;
  eqin_t          eq_unused;
  disc_t          disc_unused;
  logic           comb_init_unused;
  logic           comb_valid_unused;
  count_t         overrun_count;
  sym_tag_t       overrun_tag_unused;
  count_t         sat_count_unused;
  count_t         discard_count_unused;
  logic           fft_anchor;

  cup_fft u_fft (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_txs          (txs),
      .i_finv         (finv),
      .i_frame_cfg    (frame_cfg),
      .o_bin          (bin),
      .o_sat_count    (sat_count_unused),
      .o_discard_count(discard_count_unused),
      .o_anchor       (fft_anchor)
  );

  cup_chest u_chest (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_coef_rst_n   (rst_n),
      .i_bin          (bin),
      .i_fft_anchor   (fft_anchor),
      .i_mode_anchor  (1'b0),
      .i_frame_cfg    (frame_cfg),
      .i_mode         (mode),
      .i_plateau_p    (plateau_p),
      .i_coef_we      (1'b0),
      .i_coef_addr    ('0),
      .i_coef_wdata   ('0),
      .o_eq           (eq_unused),
      .o_finv         (finv),
      .o_disc         (disc_unused),
      .o_comb_init    (comb_init_unused),
      .o_comb_valid   (comb_valid_unused),
      .o_overrun_count(overrun_count),
      .o_overrun_tag  (overrun_tag_unused)
  );

  cup_acq u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_eslot     (eslot),
      .i_preamble_t(preamble_t),
      .i_bin       (bin),
      .i_finv      (finv),
      .i_frame_cfg (frame_cfg),
      .i_mode      (mode),
      .i_abort     (abort),
      .i_cfg       (cfg),
      .o_result    (result),
      .o_status    (status),
      .o_plateau_p (plateau_p)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STIMULUS AND RECORD
  initial begin
    string dir;
    int    stim_file;
    int    out_file;
    int    block_file;
    int    fields;
    int    cycle;
    int    window;
    int    ac_thr;
    int    peak_thr;
    int    tol;
    int fp_thr;
    int    backoff;
    int    root;
    logic [63:0] word[FIELDS];

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "missing +dir");
    end
    fields = $value$plusargs("window=%d", window) + $value$plusargs("ac_thr=%d", ac_thr) +
        $value$plusargs("peak_thr=%d", peak_thr) + $value$plusargs("tol=%d", tol) +
        $value$plusargs("backoff=%d", backoff) + $value$plusargs("root=%d", root);
    if (fields != 6) begin
      $fatal(1, "missing configuration plusargs");
    end
    stim_file  = $fopen({dir, "/stim.txt"}, "r");
    out_file   = $fopen({dir, "/out.txt"}, "w");
    block_file = $fopen({dir, "/blocks.txt"}, "w");
    if (stim_file == 0 || out_file == 0 || block_file == 0) begin
      $fatal(1, "cannot open files in %s", dir);
    end

    cfg.window         = 10'(window);
    cfg.ac_threshold   = 16'(ac_thr);
    cfg.peak_threshold = 16'(peak_thr);
    cfg.agree_tol      = 10'(tol);
    cfg.fp_threshold   = $value$plusargs("fp_thr=%d", fp_thr) ? 16'(fp_thr) : 16'h1000;
    frame_cfg          = '0;
    for (int gen = 0; gen < 2; gen++) begin
      frame_cfg[gen].modulation = MOD_QPSK;
      frame_cfg[gen].zc_root    = 11'(root);
      frame_cfg[gen].llr_scale  = 12'd64;
      frame_cfg[gen].backoff    = 9'(backoff);
    end
    rst_n      = 1'b0;
    mode       = MODE_DISABLED;
    abort      = 1'b0;
    eslot      = '0;
    txs        = '0;
    preamble_t = '0;
    cycle      = 0;

    while (!$feof(
        stim_file
    )) begin
      fields = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          word[0],
          word[1],
          word[2],
          word[3],
          word[4],
          word[5],
          word[6],
          word[7],
          word[8],
          word[9],
          word[10],
          word[11],
          word[12],
          word[13]
      );
      if (fields != FIELDS) begin
        break;
      end
      @(negedge clk);
      if (result.valid) begin
        $fwrite(out_file, "result %0d %0d %0h %0h %0h %0h\n", cycle, result.ok, result.cfo,
                result.timing, result.frame, result.offset);
      end
      if (finv.valid) begin
        $fwrite(block_file, "f %0d %0d %0d %0h %0h\n", cycle, finv.first, finv.last, finv.data.i,
                finv.data.q);
      end
      if (bin.valid && !bin.inverse && bin.tag.symbol == '0) begin
        $fwrite(block_file, "y %0d %0d %0d %0h %0h %0h\n", cycle, bin.first, bin.last, bin.bin,
                bin.data.i, bin.data.q);
      end
      if (bin.valid && bin.inverse) begin
        $fwrite(block_file, "c %0d %0d %0d %0h %0h %0h\n", cycle, bin.first, bin.last, bin.bin,
                bin.data.i, bin.data.q);
      end
      rst_n             = word[0][0];
      mode              = mode_e'(word[1][2:0]);
      abort             = word[2][0];
      eslot.slot.valid  = word[3][0];
      eslot.slot.gap    = word[4][0];
      eslot.slot.data.i = word[5][15:0];
      eslot.slot.data.q = word[6][15:0];
      eslot.slot.t      = word[7];
      eslot.slot.sw     = 1'b0;
      eslot.fcw         = '0;
      eslot.delay       = '0;
      preamble_t        = word[8];
      txs.valid         = word[9][0];
      txs.disc          = word[10][0];
      txs.data          = eslot.slot.gap ? '0 : eslot.slot.data;
      txs.tag.frame     = word[11][15:0];
      txs.tag.frame_gen = word[11][0];
      txs.tag.symbol    = word[12][6:0];
      txs.sample        = word[13][12:0];
      cycle++;
    end

    repeat (8) @(negedge clk);
    $fwrite(out_file, "status %0d %0d %0d %0d %0h %0h\n", status.busy, status.last_ok,
            status.success_count, status.fail_count, status.cfo, status.timing);
    $fwrite(out_file, "errors 0\n");
    $fclose(out_file);
    $fclose(block_file);
    $display("tb_acq_chain: %0d cycles played, %0d estimator overruns", cycle, overrun_count);
    $finish;
  end

endmodule
