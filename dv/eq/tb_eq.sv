// Equalizer testbench: drives a stimulus file and records every demapped bin.
module tb_eq;
  timeunit 1ns; timeprecision 10ps;
  import cup_pkg::*;

  localparam int unsigned FIELDS = 25;
  localparam int unsigned CHAINS = 2;

  logic                        clk;
  logic                        rst_n;
  seleq_t                      eq_in;
  frame_cfg_tab_t [CHAINS-1:0] frame_cfg;
  llrbin_t                     llr;
  obs_t                        obs;

  cup_eq #(
      .RX_CHAINS(CHAINS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_eq       (eq_in),
      .i_frame_cfg(frame_cfg),
      .o_llr      (llr),
      .o_obs      (obs)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STIMULUS
  string dir;
  int stim_fd;
  int out_fd;
  int field[FIELDS];
  int lines;
  int outputs;
  int errors;
  bit done;

  task automatic apply_line();
    eq_in.eq.valid         = field[0][0];
    eq_in.eq.first         = field[1][0];
    eq_in.eq.last          = field[2][0];
    eq_in.eq.pilot         = field[3][0];
    eq_in.eq.demap         = field[4][0];
    eq_in.eq.y.i           = sample_t'(field[5]);
    eq_in.eq.y.q           = sample_t'(field[6]);
    eq_in.eq.h.i           = sample_t'(field[7]);
    eq_in.eq.h.q           = sample_t'(field[8]);
    eq_in.eq.nvar          = NVAR_W'(unsigned'(field[9]));
    eq_in.eq.bin           = BIN_W'(field[10]);
    eq_in.eq.tag.frame_gen = field[11][0];
    eq_in.eq.tag.frame     = FRAME_W'(field[12]);
    eq_in.eq.tag.symbol    = SYMBOL_W'(field[13]);
    rst_n                  = !field[18][0];
    eq_in.chain            = chain_t'(field[19]);
    eq_in.cut              = field[20][0];
    frame_cfg              = '0;
    for (int c = 0; c < CHAINS; c++) begin
      int base;
      base = (c == 0) ? 14 : 21;
      frame_cfg[c][0].modulation = mod_e'(field[base][1:0]);
      frame_cfg[c][0].llr_scale = LLR_SCALE_W'(field[base+1]);
      frame_cfg[c][1].modulation = mod_e'(field[base+2][1:0]);
      frame_cfg[c][1].llr_scale = LLR_SCALE_W'(field[base+3]);
    end
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "tb_eq: +dir missing");
    end
    stim_fd = $fopen({dir, "/stim.txt"}, "r");
    out_fd  = $fopen({dir, "/out.txt"}, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "tb_eq: cannot open files in %s", dir);
    end
    eq_in = '0;
    frame_cfg = '0;
    rst_n = 1'b0;
    done = 1'b0;
    lines = 0;
    while (!$feof(
        stim_fd
    )) begin
      int count;
      count = 0;
      for (int i = 0; i < FIELDS; i++) begin
        count += $fscanf(stim_fd, "%d", field[i]);
      end
      if (count != FIELDS) begin
        break;
      end
      apply_line();
      lines++;
      @(posedge clk);
      #0.1;
    end
    eq_in = '0;
    repeat (cup_eq_pkg::LATENCY + 4) @(posedge clk);
    done = 1'b1;
    $fclose(stim_fd);
    $fclose(out_fd);
    $display("tb_eq: %0d cycles, %0d demapped bins, %0d errors", lines, outputs, errors);
    if (errors != 0) begin
      $error("tb_eq: %0d errors", errors);
    end
    $finish;
  end

  // RECORD
  int value;
  int x_i;
  int x_q;

  always @(posedge clk) begin
    if (!done && rst_n && llr.cut) begin
      $fwrite(out_fd, "cut\n");
    end
    if (!done && rst_n && llr.valid) begin
      outputs++;
      $fwrite(out_fd, "%0d %0d %0d %0d %0d %0d %0d", obs.bin, llr.tag.frame, llr.tag.symbol,
              llr.tag.frame_gen, llr.first, llr.last, llr.modulation);
      for (int i = 0; i < LLRS_PER_BEAT; i++) begin
        value = int'($signed(llr.llr[i]));
        $fwrite(out_fd, " %0d", value);
      end
      x_i = int'(obs.data.i);
      x_q = int'(obs.data.q);
      $fwrite(out_fd, " %0d %0d %0d\n", x_i, x_q, llr.chain);
    end
    if (!done && rst_n && (obs.valid !== llr.valid ||
                           (llr.valid && (obs.tag !== llr.tag || obs.chain !== llr.chain)))) begin
      errors++;
      $error("tb_eq: trace and LLR outputs disagree");
    end
  end

endmodule
