// Testbench of the FFT: replays a cycle-by-cycle stimulus and records every output bin.
module tb_fft;

  import cup_pkg::*;

  localparam time PERIOD = 2.5ns;

  logic i_clk;
  logic i_rst_n;
  txs_t i_txs;
  finv_t i_finv;
  frame_cfg_tab_t i_frame_cfg;
  fbin_t o_bin;
  count_t o_sat_count;
  count_t o_discard_count;
  logic o_anchor;

  cup_fft u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_txs          (i_txs),
      .i_finv         (i_finv),
      .i_frame_cfg    (i_frame_cfg),
      .o_bin          (o_bin),
      .o_sat_count    (o_sat_count),
      .o_discard_count(o_discard_count),
      .o_anchor       (o_anchor)
  );

  // CLOCK
  initial begin
    i_clk = 1'b0;
    forever #(PERIOD / 2) i_clk = !i_clk;
  end

  // OUTPUT RECORD
  int out_file;
  int bins_in_block;
  logic [BIN_W-1:0] expected_bin;
  logic in_block;

  function automatic logic [BIN_W-1:0] bit_reversed(int unsigned position);
    logic [BIN_W-1:0] result;
    for (int i = 0; i < BIN_W; i++) begin
      result[i] = position[BIN_W-1-i];
    end
    return result;
  endfunction

  // A reset cuts the block in flight
  always @(posedge i_clk) begin
    if (!i_rst_n && in_block) begin
      $fdisplay(out_file, "RESET");
      in_block = 1'b0;
    end
    if (i_rst_n && o_anchor) begin
      $fdisplay(out_file, "ANCHOR");
    end
    if (i_rst_n && o_bin.valid) begin
      $fdisplay(out_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", o_bin.first,
                o_bin.last, o_bin.inverse, o_bin.disc, o_bin.partial, int'(o_bin.data.i),
                int'(o_bin.data.q), o_bin.bin, o_bin.tag.frame_gen, o_bin.tag.frame,
                o_bin.tag.symbol, o_bin.exponent);
      if (o_bin.first) begin
        if (in_block) $error("tb_fft: first bin inside a block");
        in_block = 1'b1;
        bins_in_block = 0;
      end
      if (!in_block) $error("tb_fft: bin outside a block");
      if (o_bin.bin != bit_reversed(bins_in_block)) begin
        $error("tb_fft: bin %0d at position %0d", o_bin.bin, bins_in_block);
      end
      bins_in_block++;
      if (o_bin.last) begin
        if (bins_in_block != FFT_N) $error("tb_fft: block of %0d bins", bins_in_block);
        in_block = 1'b0;
      end
    end
  end

  // STIMULUS
  string dir;
  int stim_file;
  int code;
  int reset_bit;
  int values[13];
  int drain;
  int backoff[2];
  int errors_at_end;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_fft: +dir missing");
    stim_file = $fopen({dir, "/stim.txt"}, "r");
    out_file  = $fopen({dir, "/out.txt"}, "w");
    if (stim_file == 0 || out_file == 0) $fatal(1, "tb_fft: cannot open files in %s", dir);
    code = $fscanf(stim_file, "%d %d %d\n", backoff[0], backoff[1], drain);
    in_block = 1'b0;
    i_rst_n = 1'b0;
    i_txs = '0;
    i_finv = '0;
    i_frame_cfg = '0;
    i_frame_cfg[0].backoff = BACKOFF_W'(backoff[0]);
    i_frame_cfg[1].backoff = BACKOFF_W'(backoff[1]);
    repeat (4) @(posedge i_clk);
    while (!$feof(
        stim_file
    )) begin
      code = $fscanf(
          stim_file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          reset_bit,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10],
          values[11],
          values[12]
      );
      if (code != 14) break;
      #(PERIOD / 4);
      i_rst_n = !reset_bit[0];
      i_txs.valid = values[0][0];
      i_txs.disc = values[1][0];
      i_txs.data.i = sample_t'(values[2]);
      i_txs.data.q = sample_t'(values[3]);
      i_txs.tag.frame_gen = values[4][0];
      i_txs.tag.frame = FRAME_W'(values[5]);
      i_txs.tag.symbol = SYMBOL_W'(values[6]);
      i_txs.sample = SAMPLE_IDX_W'(values[7]);
      i_finv.valid = values[8][0];
      i_finv.first = values[9][0];
      i_finv.last = values[10][0];
      i_finv.data.i = sample_t'(values[11]);
      i_finv.data.q = sample_t'(values[12]);
      @(posedge i_clk);
    end
    #(PERIOD / 4);
    i_rst_n = 1'b1;
    i_txs   = '0;
    i_finv  = '0;
    repeat (drain) @(posedge i_clk);
    if (in_block) $error("tb_fft: simulation ended inside a block");
    $fdisplay(out_file, "COUNTS %0d %0d", o_sat_count, o_discard_count);
    $fclose(out_file);
    $fclose(stim_file);
    $finish;
  end

endmodule
