// Formal and simulation checks of the frame-configuration shadow and table commit.
module fv_regs_frame
  import cup_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_wr_en,
    input logic [15:0] i_wr_addr,
    input logic [31:0] i_wr_data,
    input logic [31:0] i_wr_mask,
    input logic [15:0] i_rd_addr,
    input logic        i_chain_off,
    input logic        i_commit,
    input logic        i_commit_gen,
    input logic        i_root_apply,
    input logic [10:0] i_root_value
);

  // Register map of the interface specification, section Per-frame configuration
  localparam logic [15:0] CFG0_ADDR = 16'h0300;
  localparam logic [15:0] CFG1_ADDR = 16'h0304;
  localparam logic [31:0] CFG0_RESET = 32'h0001_0000;
  localparam logic [31:0] CFG1_RESET = 32'h0020_0040;
  localparam logic [31:0] CFG0_FIELDS = 32'h07FF_0013;
  localparam logic [31:0] CFG1_FIELDS = 32'h01FF_0FFF;

  logic [31:0] rd_data;
  frame_cfg_tab_t frame_cfg;

  cup_regs_frame u_frame (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_en     (i_wr_en),
      .i_wr_addr   (i_wr_addr),
      .i_wr_data   (i_wr_data),
      .i_wr_mask   (i_wr_mask),
      .i_rd_addr   (i_rd_addr),
      .o_rd_data   (rd_data),
      .i_chain_off (i_chain_off),
      .i_commit    (i_commit),
      .i_commit_gen(i_commit_gen),
      .i_root_apply(i_root_apply),
      .i_root_value(i_root_value),
      .o_frame_cfg (frame_cfg)
  );

  function automatic frame_cfg_t to_cfg(logic [31:0] cfg0, logic [31:0] cfg1);
    frame_cfg_t cfg;
    cfg.modulation = mod_e'(cfg0[1:0]);
    cfg.wiener_set = cfg0[4];
    cfg.zc_root    = cfg0[26:16];
    cfg.llr_scale  = cfg1[11:0];
    cfg.backoff    = cfg1[24:16];
    return cfg;
  endfunction

  // SHADOW MODEL
  logic [31:0] model0_r;
  logic [31:0] model1_r;
  logic [31:0] keep0;
  logic [31:0] keep1;

  assign keep0 = ~(i_wr_mask & CFG0_FIELDS);
  assign keep1 = ~(i_wr_mask & CFG1_FIELDS);

  // A switch root wins its field over a host write in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model0_r <= CFG0_RESET;
      model1_r <= CFG1_RESET;
    end else begin
      if (i_wr_en && (i_wr_addr == CFG0_ADDR)) begin
        model0_r <= (model0_r & keep0) | (i_wr_data & ~keep0);
      end
      if (i_root_apply) model0_r[26:16] <= i_root_value;
      if (i_wr_en && (i_wr_addr == CFG1_ADDR)) begin
        model1_r <= (model1_r & keep1) | (i_wr_data & ~keep1);
      end
    end
  end

  // HISTORY
  // The shadow held in the commit cycle is the one before that cycle's write
  logic           run_r;
  logic           commit_r;
  logic           off_r;
  logic           gen_r;
  frame_cfg_t     before_r;
  frame_cfg_tab_t table_r;
  logic           commit_lands;
  logic           other_kept;
  logic           follows;
  logic           holds;

  always_ff @(posedge i_clk) begin
    run_r    <= i_rst_n;
    commit_r <= i_commit;
    off_r    <= i_chain_off;
    gen_r    <= i_commit_gen;
    before_r <= to_cfg(model0_r, model1_r);
    table_r  <= frame_cfg;
  end

  assign commit_lands = frame_cfg[gen_r] == before_r;
  assign other_kept = frame_cfg[!gen_r] == table_r[!gen_r];
  assign follows = (frame_cfg[0] == before_r) && (frame_cfg[1] == before_r);
  assign holds = frame_cfg == table_r;

  // PROPERTIES
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  p_shadow0 :
  assert property (@(posedge i_clk) !i_rst_n || (i_rd_addr != CFG0_ADDR) || (rd_data == model0_r));
  p_shadow1 :
  assert property (@(posedge i_clk) !i_rst_n || (i_rd_addr != CFG1_ADDR) || (rd_data == model1_r));
  p_commit :
  assert property (@(posedge i_clk) init_r || !run_r || !commit_r || off_r || commit_lands);
  p_commit_other :
  assert property (@(posedge i_clk) init_r || !run_r || !commit_r || off_r || other_kept);
  p_follow :
  assert property (@(posedge i_clk) init_r || !run_r || !off_r || follows);
  p_hold :
  assert property (@(posedge i_clk) init_r || !run_r || commit_r || off_r || holds);
`else
  p_shadow0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_addr == CFG0_ADDR |-> rd_data == model0_r);
  p_shadow1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_addr == CFG1_ADDR |-> rd_data == model1_r);
  p_commit :
  assert property (@(posedge i_clk) i_rst_n && i_commit && !i_chain_off |=> frame_cfg[$past(
      i_commit_gen
  )] == before_r);
  p_commit_other :
  assert property (@(posedge i_clk) i_rst_n && i_commit && !i_chain_off |=> other_kept);
  p_follow :
  assert property (@(posedge i_clk)
      i_rst_n && i_chain_off |=> frame_cfg[0] == before_r && frame_cfg[1] == before_r);
  p_hold :
  assert property (@(posedge i_clk) i_rst_n && !i_commit && !i_chain_off |=> $stable(frame_cfg));
`endif

endmodule
