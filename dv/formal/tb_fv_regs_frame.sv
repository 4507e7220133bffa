// Random shadow writes and commits to the frame-table check wrapper, for the simulation twins of its proofs.
module tb_fv_regs_frame;

  localparam int unsigned CYCLES = 20000;
  localparam logic [15:0] ADDRS[8] = '{
      16'h0300,
      16'h0304,
      16'h0308,
      16'h030C,
      16'h0310,
      16'h0314,
      16'h0004,
      16'h0400
  };

  logic        clk = 1'b0;
  logic        rst_n;
  logic        wr_en;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic [31:0] wr_mask;
  logic [15:0] rd_addr;
  logic        chain_off;
  logic        commit;
  logic        commit_gen;
  logic        root_apply;
  logic [10:0] root_value;
  int          commits = 0;
  int          commit_writes = 0;
  int          root_writes = 0;

  always #1 clk = !clk;

  fv_regs_frame u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_en     (wr_en),
      .i_wr_addr   (wr_addr),
      .i_wr_data   (wr_data),
      .i_wr_mask   (wr_mask),
      .i_rd_addr   (rd_addr),
      .i_chain_off (chain_off),
      .i_commit    (commit),
      .i_commit_gen(commit_gen),
      .i_root_apply(root_apply),
      .i_root_value(root_value)
  );

  // EVENT COUNTS
  // A commit that meets a shadow write in its own cycle is the case of interest
  always_ff @(posedge clk) begin
    if (rst_n && root_apply && wr_en && (wr_addr == 16'h0300)) root_writes <= root_writes + 1;
    if (rst_n && commit && !chain_off) begin
      commits <= commits + 1;
      if (wr_en && (wr_addr == 16'h0300 || wr_addr == 16'h0304)) begin
        commit_writes <= commit_writes + 1;
      end
    end
  end

  // Byte-lane masks as the APB slave builds them from PSTRB
  function automatic logic [31:0] lane_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // STIMULUS
  // Inputs change on the falling edge
  initial begin
    int off_run;
    rst_n      = 1'b0;
    wr_en      = 1'b0;
    wr_addr    = '0;
    wr_data    = '0;
    wr_mask    = '0;
    rd_addr    = '0;
    chain_off  = 1'b1;
    commit     = 1'b0;
    commit_gen = 1'b0;
    root_apply = 1'b0;
    root_value = '0;
    off_run    = 0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (off_run == 0) begin
        chain_off = ($urandom_range(3) == 0);
        off_run   = $urandom_range(1, 100);
      end
      off_run--;
      rst_n      = !(cycle % 4001 == 4000);
      wr_en      = ($urandom_range(2) == 0);
      wr_addr    = $urandom_range(1) ? ADDRS[$urandom_range(1)] : ADDRS[$urandom_range(7)];
      wr_data    = $urandom;
      wr_mask    = lane_mask(4'($urandom));
      rd_addr    = ADDRS[$urandom_range(7)];
      commit     = ($urandom_range(3) == 0);
      commit_gen = 1'($urandom);
      root_apply = ($urandom_range(9) == 0);
      root_value = 11'($urandom);
      @(negedge clk);
    end
    if (commits < 2000 || commit_writes < 500 || root_writes < 100) begin
      $error("too few checked events: %0d commits, %0d with a shadow write, %0d roots with a write",
             commits, commit_writes, root_writes);
    end
    $display("tb_fv_regs_frame: %0d commits, %0d with a shadow write in the same cycle", commits,
             commit_writes);
    $display("tb_fv_regs_frame: %0d switch roots with a FRAME_CFG0 write in the same cycle",
             root_writes);
    $finish;
  end

endmodule
