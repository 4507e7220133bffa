// Testbench that plays a cycle file into the acquisition unit and records every result.
module tb_acq;
  import cup_pkg::*;

  localparam int unsigned FIELDS = 18;

  logic           clk;
  logic           rst_n;
  eslot_t         eslot;
  tstamp_t        preamble_t;
  fbin_t          bin;
  finv_t          finv;
  frame_cfg_tab_t frame_cfg;
  mode_e          mode;
  logic           abort;
  acq_cfg_t       cfg;
  acq_result_t    result;
  acq_status_t    status;
  cplx16_t        plateau_p_unused;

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
      .o_plateau_p (plateau_p_unused)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STATUS CHECKS
  // Counters and the copies of the last result are checked here, the values
  // themselves by the script against the reference model.
  int unsigned results;
  int unsigned oks;
  int unsigned errors;
  logic        check_status = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      results <= 0;
      oks     <= 0;
    end else if (result.valid) begin
      results <= results + 1;
      oks     <= oks + int'(result.ok);
    end
    check_status <= rst_n && result.valid;
  end

  always @(negedge clk) begin
    if (check_status) begin
      if (status.success_count != oks || status.fail_count != results - oks) begin
        $error("tb_acq: counts %0d/%0d, expected %0d/%0d", status.success_count, status.fail_count,
               oks, results - oks);
        errors++;
      end
      if (status.cfo != 32'(result.cfo >>> 8) || status.timing != 32'(result.timing >>> 24) ||
          status.last_ok != result.ok) begin
        $error("tb_acq: status does not follow the last result");
        errors++;
      end
    end
  end

  // STIMULUS AND RECORD
  initial begin
    string dir;
    int    stim_file;
    int    out_file;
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
    stim_file = $fopen({dir, "/stim.txt"}, "r");
    out_file  = $fopen({dir, "/out.txt"}, "w");
    if (stim_file == 0 || out_file == 0) begin
      $fatal(1, "cannot open files in %s", dir);
    end

    cfg.window           = 10'(window);
    cfg.ac_threshold     = 16'(ac_thr);
    cfg.peak_threshold   = 16'(peak_thr);
    cfg.agree_tol        = 10'(tol);
    cfg.fp_threshold     = $value$plusargs("fp_thr=%d", fp_thr) ? 16'(fp_thr) : 16'h1000;
    frame_cfg            = '0;
    frame_cfg[0].backoff = 9'(backoff);
    frame_cfg[1].backoff = 9'(backoff);
    frame_cfg[0].zc_root = 11'(root);
    frame_cfg[1].zc_root = 11'(root);
    rst_n                = 1'b0;
    mode                 = MODE_DISABLED;
    abort                = 1'b0;
    eslot                = '0;
    preamble_t           = '0;
    bin                  = '0;
    finv                 = '0;
    errors               = 0;
    cycle                = 0;

    while (!$feof(
        stim_file
    )) begin
      fields = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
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
          word[13],
          word[14],
          word[15],
          word[16],
          word[17]
      );
      if (fields != FIELDS) begin
        break;
      end
      @(negedge clk);
      if (result.valid) begin
        $fwrite(out_file, "result %0d %0d %0h %0h %0h %0h\n", cycle, result.ok, result.cfo,
                result.timing, result.frame, result.offset);
      end
      if ((word[2][0] && !abort) || (!word[0][0] && rst_n) || (mode_e'(word[1][2:0]) != mode)) begin
        $fwrite(out_file, "event %0d %0d\n", cycle, status.busy);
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
      eslot.fcw         = fcw_t'(48'h0123_4567_89AB);
      eslot.delay       = delay_t'(cycle);
      preamble_t        = word[8];
      finv.valid        = word[9][0];
      finv.first        = word[9][1];
      finv.last         = word[9][2];
      finv.data.i       = word[10][15:0];
      finv.data.q       = word[11][15:0];
      bin.valid         = word[12][0];
      bin.first         = word[12][1];
      bin.last          = word[12][2];
      bin.inverse       = word[12][3];
      bin.disc          = 1'b0;
      bin.data.i        = word[13][15:0];
      bin.data.q        = word[14][15:0];
      bin.bin           = word[15][11:0];
      bin.tag.frame     = word[16][15:0];
      bin.tag.frame_gen = word[16][0];
      bin.tag.symbol    = '0;
      bin.exponent      = word[17][3:0];
      cycle++;
    end

    repeat (8) @(negedge clk);
    $fwrite(out_file, "status %0d %0d %0d %0d %0h %0h\n", status.busy, status.last_ok,
            status.success_count, status.fail_count, status.cfo, status.timing);
    $fwrite(out_file, "errors %0d\n", errors);
    $fclose(out_file);
    $display("tb_acq: %0d cycles played, %0d results, %0d status errors", cycle, results, errors);
    if (errors != 0) begin
      $error("tb_acq: status checks failed");
    end
    $finish;
  end

endmodule
