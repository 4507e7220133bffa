// Testbench of the delay-profile unit: drives a profile script and logs every result.
module tb_profile;
  import cup_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  prof_in_t prof;
  frame_cfg_tab_t frame_cfg;
  logic comb_valid;
  logic [15:0] threshold;
  txs_t txs;
  logic commit;
  loop_corr_t loop_corr;
  tl_state_t tl;
  prof_result_t result;

  always #1 clk = !clk;

  cup_profile u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_prof      (prof),
      .i_frame_cfg (frame_cfg),
      .i_comb_valid(comb_valid),
      .i_threshold (threshold),
      .i_txs       (txs),
      .i_commit    (commit),
      .i_loop      (loop_corr),
      .i_tl        (tl),
      .o_result    (result)
  );

  // OUTPUT LOG
  integer out_fd;
  longint cycle = 0;
  logic   in_reset_d = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset_d <= !rst_n;
    if (in_reset_d && result.valid) begin
      $error("result valid at cycle %0d, right after a reset cycle", cycle);
    end
    if (rst_n && result.valid) begin
      $fdisplay(out_fd, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", result.frame,
                result.found, result.outside, result.count, result.backoff, result.first_path,
                result.mean_path, result.last_tap, result.kept_power, result.offset, cycle);
    end
  end

  // Internal milestones of each profile, for the log only
  always @(posedge clk) begin
    if (rst_n && u_dut.accept) $fdisplay(out_fd, "A accept %0d", cycle);
    if (rst_n && u_dut.in_done) $fdisplay(out_fd, "A loaded %0d", cycle);
    if (rst_n && u_dut.fft_done) $fdisplay(out_fd, "A transformed %0d", cycle);
    if (rst_n && u_dut.power_done) $fdisplay(out_fd, "A accumulated %0d", cycle);
    if (rst_n && u_dut.eval_start) $fdisplay(out_fd, "A evaluate %0d", cycle);
    if (rst_n && commit) $fdisplay(out_fd, "A commit %0d", cycle);
  end

  // Word 0 of the transform input holds the DC fill and the entry of m = 1
  logic signed [19:0] dc_part[4];

  assign dc_part[0] = u_dut.load_wdata[0].re;
  assign dc_part[1] = u_dut.load_wdata[0].im;
  assign dc_part[2] = u_dut.load_wdata[1].re;
  assign dc_part[3] = u_dut.load_wdata[1].im;

  always @(posedge clk) begin
    if (rst_n && u_dut.load_we && u_dut.load_addr == '0) begin
      $fdisplay(out_fd, "D %0d %0d %0d %0d", int'(dc_part[0]), int'(dc_part[1]), int'(dc_part[2]),
                int'(dc_part[3]));
    end
  end

  // SCRIPT
  string dir;
  string cmd;
  integer in_fd;
  integer code;
  integer value[4];
  longint wide;
  integer re;
  integer im;
  integer commit_at = -1;  // bin of the next pass on which a commit is driven
  integer commit_frame;

  function automatic logic [BIN_W-1:0] bin_of(int active);
    return (active < ACTIVE_HALF) ? BIN_W'(active + FFT_N - ACTIVE_HALF) :
        BIN_W'(active - ACTIVE_HALF + 1);
  endfunction

  initial begin
    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "missing +dir");
    end
    in_fd  = $fopen({dir, "/stim.txt"}, "r");
    out_fd = $fopen({dir, "/out.txt"}, "w");
    if (in_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open files in %s", dir);
    end
    rst_n = 1'b0;
    prof = '0;
    comb_valid = 1'b0;
    threshold = 16'h1000;
    txs = '0;
    commit = 1'b0;
    loop_corr = '0;
    tl = '0;
    for (int entry = 0; entry < 2; entry++) begin
      frame_cfg[entry] = '{
          modulation: MOD_QPSK,
          zc_root: 11'd1,
          wiener_set: 1'b0,
          llr_scale: 12'd64,
          backoff: 9'd32
      };
    end
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!$feof(
        in_fd
    )) begin
      // Strobes are cleared ahead of their sets in the source, because version
      // 5.052 of Verilator commits the nonblocking writes of one step in order.
      prof <= '0;
      txs <= '0;
      commit <= 1'b0;
      loop_corr.update <= 1'b0;
      tl.update <= 1'b0;
      code = $fscanf(in_fd, "%s", cmd);
      if (code != 1) begin
        break;
      end
      case (cmd)
        "R": begin
          code = $fscanf(in_fd, "%d", value[0]);
          rst_n <= 1'b0;
          repeat (value[0]) @(posedge clk);
          rst_n <= 1'b1;
        end
        "W": begin
          code = $fscanf(in_fd, "%d", value[0]);
          repeat (value[0]) @(posedge clk);
        end
        "G": begin
          code = $fscanf(in_fd, "%d %d", value[0], value[1]);
          frame_cfg[0].backoff <= 9'(value[0]);
          frame_cfg[1].backoff <= 9'(value[1]);
        end
        "H": begin
          code = $fscanf(in_fd, "%d", value[0]);
          threshold <= 16'(value[0]);
        end
        "V": begin
          code = $fscanf(in_fd, "%d", value[0]);
          comb_valid <= value[0][0];
        end
        "C": begin
          code = $fscanf(in_fd, "%d", value[0]);
          txs.valid <= 1'b1;
          txs.tag.frame <= 16'(value[0]);
          txs.tag.frame_gen <= value[0][0];
          txs.tag.symbol <= '0;
          txs.sample <= '0;
          commit <= 1'b1;
          @(posedge clk);
        end
        // commit of the first sample after a re-anchor
        "D": begin
          code = $fscanf(in_fd, "%d", value[0]);
          txs.valid <= 1'b1;
          txs.disc <= 1'b1;
          txs.tag.frame <= 16'(value[0]);
          txs.tag.frame_gen <= value[0][0];
          txs.tag.symbol <= '0;
          txs.sample <= '0;
          commit <= 1'b1;
          @(posedge clk);
        end
        "S": begin
          code = $fscanf(in_fd, "%d %d", value[0], value[1]);
          txs.valid <= 1'b1;
          txs.tag.frame <= 16'(value[0]);
          txs.tag.frame_gen <= value[0][0];
          txs.tag.symbol <= 7'(value[1]);
          txs.sample <= 13'd512;
          @(posedge clk);
        end
        "L": begin
          code = $fscanf(in_fd, "%d", wide);
          loop_corr.update <= 1'b1;
          loop_corr.delay  <= wide;
          @(posedge clk);
        end
        "T": begin
          code = $fscanf(in_fd, "%d", wide);
          tl.update <= 1'b1;
          tl.rate   <= wide;
          @(posedge clk);
        end
        "P": begin
          code = $fscanf(in_fd, "%d %d %d %d", value[0], value[1], value[2], value[3]);
          for (int active = 0; active < ACTIVE_BINS; active++) begin
            code = $fscanf(in_fd, "%d %d", re, im);
            prof.valid <= 1'b1;
            prof.first <= active == 0;
            prof.last <= active == ACTIVE_BINS - 1;
            prof.refresh <= value[3][0];
            prof.h.i <= 16'(re);
            prof.h.q <= 16'(im);
            prof.bin <= bin_of(active);
            prof.tag.frame_gen <= value[0][0];
            prof.tag.frame <= 16'(value[1]);
            prof.tag.symbol <= 7'(value[2]);
            commit <= active == commit_at;
            txs.valid <= active == commit_at;
            txs.tag.frame <= 16'(commit_frame);
            txs.tag.frame_gen <= commit_frame[0];
            txs.tag.symbol <= '0;
            txs.sample <= '0;
            @(posedge clk);
          end
          commit_at = -1;
        end
        "K": begin
          code = $fscanf(in_fd, "%d %d", commit_at, commit_frame);
        end
        default: begin
          $fatal(1, "unknown script command %s", cmd);
        end
      endcase
    end
    prof <= '0;
    txs <= '0;
    commit <= 1'b0;
    loop_corr.update <= 1'b0;
    tl.update <= 1'b0;
    repeat (100) @(posedge clk);
    $fdisplay(out_fd, "E %0d", cycle);
    $fclose(out_fd);
    $display("tb_profile: script done after %0d cycles", cycle);
    $finish;
  end

endmodule
