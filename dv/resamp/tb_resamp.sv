// Testbench that plays a cycle file into the resampler, acts as the frame configuration table and records the outputs.
module tb_resamp;
  import cup_pkg::*;

  localparam int unsigned FIELDS = 15;

  logic           clk;
  logic           rst_n;
  eslot_t         eslot_in;
  logic           stale;
  tstamp_t        tx_epoch;
  loop_corr_t     loop;
  logic           anchor;
  logic           sw_apply;
  frame_cfg_tab_t frame_cfg;
  frame_cfg_t     shadow;
  txs_t           txs;
  logic           commit;
  logic           commit_gen;
  tstamp_t        commit_t;
  tstamp_t        preamble_t;
  logic           preamble_valid;
  count_t         skip_count;
  count_t         omit_count;
  count_t         anchor_count;
  count_t         window_error_count;

  cup_resamp u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_eslot             (eslot_in),
      .i_stale             (stale),
      .i_tx_epoch          (tx_epoch),
      .i_loop              (loop),
      .i_anchor            (anchor),
      .i_sw_apply          (sw_apply),
      .i_frame_cfg         (frame_cfg),
      .o_txs               (txs),
      .o_commit            (commit),
      .o_commit_gen        (commit_gen),
      .o_commit_t          (commit_t),
      .o_preamble_t        (preamble_t),
      .o_preamble_valid    (preamble_valid),
      .o_skip_count        (skip_count),
      .o_omit_count        (omit_count),
      .o_anchor_count      (anchor_count),
      .o_window_error_count(window_error_count)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // CONFIGURATION TABLE
  // The shadow is copied into the committed entry, visible from the next cycle.
  always @(posedge clk) begin
    if (commit) begin
      frame_cfg[commit_gen] <= shadow;
    end
  end

  // STIMULUS AND RECORD
  task automatic record(int out_file);
    $fwrite(out_file, "%0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h\n",
            txs.valid, txs.disc, txs.data.i[15:0], txs.data.q[15:0], txs.tag.frame, txs.tag.symbol,
            txs.sample, txs.tag.frame_gen, commit, commit_gen, preamble_t, skip_count, omit_count,
            {anchor_count[15:0], window_error_count[15:0]}, commit_t, preamble_valid);
  endtask

  initial begin
    string        dir;
    int           stim_file;
    int           out_file;
    int           fields;
    int           cycles;
    logic  [63:0] word      [FIELDS];

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "missing +dir");
    end
    stim_file = $fopen({dir, "/stim.txt"}, "r");
    out_file  = $fopen({dir, "/out.txt"}, "w");
    if (stim_file == 0 || out_file == 0) begin
      $fatal(1, "cannot open files in %s", dir);
    end

    rst_n    = 1'b0;
    eslot_in = '0;
    stale    = 1'b0;
    tx_epoch = '0;
    loop     = '0;
    anchor   = 1'b0;
    sw_apply = 1'b0;
    shadow   = '0;
    cycles   = 0;

    while (!$feof(
        stim_file
    )) begin
      fields = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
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
          word[14]
      );
      if (fields != FIELDS) begin
        break;
      end
      @(negedge clk);
      record(out_file);
      rst_n                = word[0][0];
      eslot_in.slot.valid  = word[1][0];
      eslot_in.slot.gap    = word[2][0];
      eslot_in.slot.data.i = word[3][15:0];
      eslot_in.slot.data.q = word[4][15:0];
      eslot_in.slot.t      = word[5];
      eslot_in.delay       = word[6];
      tx_epoch             = word[7];
      loop.delay           = word[8];
      loop.update          = word[11][0];
      eslot_in.slot.sw     = word[12][0];
      anchor               = word[9][0];
      sw_apply             = word[13][0];
      stale                = word[14][0];
      shadow.backoff       = word[10][BACKOFF_W-1:0];
      if (cycles == 0) begin
        frame_cfg[0] = shadow;
        frame_cfg[1] = shadow;
      end
      cycles++;
    end

    repeat (64) begin
      @(negedge clk);
      eslot_in.slot.valid = 1'b0;
      eslot_in.slot.sw = 1'b0;
      stale = 1'b0;
      loop.update = 1'b0;
      anchor = 1'b0;
      sw_apply = 1'b0;
      record(out_file);
    end
    $fclose(out_file);
    $display("tb_resamp: %0d cycles played", cycles);
    $finish;
  end

endmodule
