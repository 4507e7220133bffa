// Testbench of the channel estimator: drives a block script, logs every output stream.
module tb_chest;
  import cup_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic coef_rst_n;  // block reset, which alone returns the coefficients to their defaults
  fbin_t bin;
  logic anchor;
  logic anchor_request;
  frame_cfg_tab_t frame_cfg;
  mode_e mode;
  logic coef_we;
  logic [9:0] coef_addr;
  logic [15:0] coef_wdata;
  eqin_t eq;
  finv_t finv;
  disc_t disc;
  logic signed [TIMING_WRAPPED_W-1:0] timing_wrapped;
  logic comb_init;
  logic comb_valid;
  count_t overrun_count;
  sym_tag_t overrun_tag;
  prof_in_t prof;

  always #1 clk = !clk;

  cup_chest u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_coef_rst_n    (coef_rst_n),
      .i_bin           (bin),
      .i_fft_anchor    (anchor),
      .i_mode_anchor   (anchor_request),
      .i_frame_cfg     (frame_cfg),
      .i_mode          (mode),
      .i_plateau_p     ('0),
      .i_coef_we       (coef_we),
      .i_coef_addr     (coef_addr),
      .i_coef_wdata    (coef_wdata),
      .o_eq            (eq),
      .o_prof          (prof),
      .o_finv          (finv),
      .o_disc          (disc),
      .o_timing_wrapped(timing_wrapped),
      .o_comb_init     (comb_init),
      .o_comb_valid    (comb_valid),
      .o_overrun_count (overrun_count),
      .o_overrun_tag   (overrun_tag)
  );

  // DELAY PROFILE
  // The profile runs on the estimator's output only in the cases that enable
  // it, and stays in reset otherwise.
  logic profile_on;
  logic profile_rst_n;
  logic [15:0] threshold;
  txs_t txs;
  logic commit;
  prof_result_t profile_result;

  assign profile_rst_n = rst_n && profile_on;

  cup_profile u_profile (
      .i_clk       (clk),
      .i_rst_n     (profile_rst_n),
      .i_prof      (prof),
      .i_frame_cfg (frame_cfg),
      .i_comb_valid(comb_valid),
      .i_threshold (threshold),
      .i_txs       (txs),
      .i_commit    (commit),
      .i_loop      ('0),
      .i_tl        ('0),
      .o_result    (profile_result)
  );

  // OUTPUT LOG
  integer out_fd;
  longint cycle = 0;

  // Outputs stay quiet in the cycle after every reset cycle
  logic   in_reset_d = 1'b0;

  always @(posedge clk) begin
    in_reset_d <= !rst_n;
    if (in_reset_d && (eq.valid || disc.valid || finv.valid || comb_init))
      $error("output valid at cycle %0d, right after a reset cycle", cycle);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && eq.valid) begin
      $fdisplay(out_fd, "Q %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", eq.tag.frame_gen,
                eq.tag.frame, eq.tag.symbol, eq.bin, eq.pilot, eq.demap, eq.first, eq.last,
                int'(eq.y.i), int'(eq.y.q), int'(eq.h.i), int'(eq.h.q), eq.nvar);
    end
    if (rst_n && disc.valid) begin
      $fdisplay(out_fd, "D %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", disc.preamble,
                disc.tag.frame_gen, disc.tag.frame, disc.tag.symbol, int'(disc.cpe),
                int'(disc.timing), disc.nvar, disc.pilot_power, int'(timing_wrapped), cycle);
    end
    if (rst_n && finv.valid) begin
      $fdisplay(out_fd, "V %0d %0d %0d %0d", finv.first, finv.last, int'(finv.data.i),
                int'(finv.data.q));
    end
    if (rst_n && bin.valid && bin.last) begin
      $fdisplay(out_fd, "L %0d %0d", bin.tag.symbol, cycle);
    end
    if (rst_n && eq.valid && (eq.first || eq.last)) begin
      $fdisplay(out_fd, "T %0d %0d %0d", eq.tag.symbol, eq.first, cycle);
    end
    if (rst_n && finv.valid && (finv.first || finv.last)) begin
      $fdisplay(out_fd, "U %0d %0d", finv.first, cycle);
    end
    if (rst_n && comb_init) begin
      $fdisplay(out_fd, "I %0d", cycle);
    end
  end

  // Profile passes, the estimates of those offered to the profile, its
  // accepts and its results
  always @(posedge clk) begin
    if (profile_rst_n && prof.valid && prof.first) begin
      $fdisplay(out_fd, "J %0d %0d %0d %0d", prof.tag.frame, prof.tag.symbol, prof.refresh, cycle);
    end
    if (profile_rst_n && prof.valid && prof.refresh) begin
      $fdisplay(out_fd, "H %0d %0d", int'(prof.h.i), int'(prof.h.q));
    end
    if (profile_rst_n && u_profile.accept) begin
      $fdisplay(out_fd, "N %0d %0d", prof.tag.symbol, cycle);
    end
    if (profile_rst_n && u_profile.power_done) begin
      $fdisplay(out_fd, "S %0d", cycle);
    end
    if (profile_rst_n && profile_result.valid) begin
      $fdisplay(out_fd, "Y %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", profile_result.frame,
                profile_result.found, profile_result.outside, profile_result.count,
                profile_result.backoff, profile_result.first_path, profile_result.mean_path,
                profile_result.last_tap, profile_result.kept_power, profile_result.offset, cycle);
    end
  end

  // OVERRUNS
  count_t overrun_count_d;

  always @(posedge clk) begin
    overrun_count_d <= overrun_count;
    if (rst_n && overrun_count !== overrun_count_d) begin
      $fdisplay(out_fd, "X %0d %0d %0d %0d", overrun_count, overrun_tag.frame_gen,
                overrun_tag.frame, overrun_tag.symbol);
    end
  end

  // PREAMBLE COMB WRITES
  // Probed inside the pass, because the comb itself is not visible at the ports
  cplx16_t pre_value;

  assign pre_value = u_dut.u_pass.pre_wdata;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_pass.pre_we) begin
      $fdisplay(out_fd, "P %0d %0d %0d", u_dut.u_pass.pre_addr, int'(pre_value.i),
                int'(pre_value.q));
    end
  end

  // COMB VALID TRACE
  logic comb_valid_d;
  always @(posedge clk) begin
    comb_valid_d <= comb_valid;
    if (rst_n && comb_valid !== comb_valid_d) begin
      $fdisplay(out_fd, "C %0d %0d", comb_valid, cycle);
    end
  end

  // SCRIPT
  string dir;
  integer in_fd;
  string cmd;
  integer code;
  integer value[8];
  integer bin_index;
  integer re;
  integer im;

  task automatic idle_bin();
    bin <= '0;
  endtask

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
    coef_rst_n = 1'b0;
    bin = '0;
    anchor = 1'b0;
    anchor_request = 1'b0;
    mode = MODE_TRACK;
    coef_we = 1'b0;
    coef_addr = '0;
    coef_wdata = '0;
    profile_on = 1'b0;
    threshold = '0;
    txs = '0;
    commit = 1'b0;
    for (int entry = 0; entry < 2; entry++) begin
      frame_cfg[entry] = '{
          modulation: MOD_QPSK,
          zc_root: 11'd1,
          wiener_set: 1'b0,
          llr_scale: 12'd64,
          backoff: 9'd128
      };
    end
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    coef_rst_n <= 1'b1;
    @(posedge clk);
    while (!$feof(
        in_fd
    )) begin
      // Strobes and the bin are cleared here, ahead of their sets in the
      // source, and the frame table is written with constant indices. Version
      // 5.052 of Verilator commits the nonblocking writes of one time step in
      // source order and takes a variable index at the commit.
      coef_we <= 1'b0;
      bin <= '0;
      anchor <= 1'b0;
      anchor_request <= 1'b0;
      commit <= 1'b0;
      txs <= '0;
      code = $fscanf(in_fd, "%s", cmd);
      if (code != 1) begin
        break;
      end
      case (cmd)
        "R": begin
          code = $fscanf(in_fd, "%d", value[0]);
          rst_n <= 1'b0;
          idle_bin();
          repeat (value[0]) @(posedge clk);
          rst_n <= 1'b1;
        end
        "Z": begin
          code = $fscanf(in_fd, "%d", value[0]);
          rst_n <= 1'b0;
          coef_rst_n <= 1'b0;
          idle_bin();
          repeat (value[0]) @(posedge clk);
          rst_n <= 1'b1;
          coef_rst_n <= 1'b1;
        end
        "G": begin
          code = $fscanf(in_fd, "%d", value[0]);
          idle_bin();
          repeat (value[0]) @(posedge clk);
        end
        "M": begin
          code = $fscanf(in_fd, "%d", value[0]);
          mode <= mode_e'(value[0]);
        end
        // re-anchor request of the mode machine, with the mode it enters
        "A": begin
          code = $fscanf(in_fd, "%d", value[0]);
          mode <= mode_e'(value[0]);
          anchor_request <= 1'b1;
          @(posedge clk);
        end
        // the FFT's pulse of a re-anchor's first sample
        "K": begin
          anchor <= 1'b1;
          @(posedge clk);
        end
        "F": begin
          code = $fscanf(in_fd, "%d %d %d %d", value[0], value[1], value[2], value[3]);
          for (int entry = 0; entry < 2; entry++) begin
            if (entry == value[0]) begin
              frame_cfg[entry].zc_root <= 11'(value[1]);
              frame_cfg[entry].wiener_set <= value[2][0];
              frame_cfg[entry].backoff <= 9'(value[3]);
            end
          end
        end
        // profile out of reset, with its threshold
        "E": begin
          code = $fscanf(in_fd, "%d", value[0]);
          threshold  <= 16'(value[0]);
          profile_on <= 1'b1;
        end
        // frame commit on a resampler sample of the given frame
        "C": begin
          code = $fscanf(in_fd, "%d", value[0]);
          txs.valid <= 1'b1;
          txs.tag.frame <= 16'(value[0]);
          commit <= 1'b1;
          @(posedge clk);
        end
        "W": begin
          code = $fscanf(in_fd, "%d %d", value[0], value[1]);
          coef_we <= 1'b1;
          coef_addr <= 10'(value[0]);
          coef_wdata <= 16'(value[1]);
          @(posedge clk);
        end
        "B": begin
          code = $fscanf(
              in_fd,
              "%d %d %d %d %d %d %d %d",
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              value[5],
              value[6],
              value[7]
          );
          for (int index = 0; index < value[6]; index++) begin
            code = $fscanf(in_fd, "%d %d %d", bin_index, re, im);
            bin.valid <= 1'b1;
            bin.first <= index == 0;
            bin.last <= index == FFT_N - 1;
            bin.inverse <= value[0][0];
            bin.disc <= value[1][0];
            bin.partial <= value[7][0];
            bin.data.i <= 16'(re);
            bin.data.q <= 16'(im);
            bin.bin <= 12'(bin_index);
            bin.tag.frame_gen <= value[2][0];
            bin.tag.frame <= 16'(value[3]);
            bin.tag.symbol <= 7'(value[4]);
            bin.exponent <= 4'(value[5]);
            @(posedge clk);
          end
        end
        default: begin
          $fatal(1, "unknown script command %s", cmd);
        end
      endcase
    end
    idle_bin();
    repeat (12000) @(posedge clk);
    $fdisplay(out_fd, "O %0d %0d", overrun_count, comb_valid);
    $fclose(out_fd);
    $display("tb_chest: script done after %0d cycles", cycle);
    $finish;
  end

endmodule
