// Per-frame configuration shadow and the two-entry frame table.
module cup_regs_frame
  import cup_pkg::*;
  import cup_reg_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // register access
    input  logic                  i_wr_en,
    input  reg_addr_t             i_wr_addr,
    input  reg_data_t             i_wr_data,
    input  reg_data_t             i_wr_mask,
    input  reg_addr_t             i_rd_addr,
    output reg_data_t             o_rd_data,
    // commit from the resampler
    input  logic                  i_chain_off,
    input  logic                  i_commit,
    input  logic                  i_commit_gen,
    // switch apply
    input  logic                  i_root_apply,
    input  logic           [10:0] i_root_value,
    output frame_cfg_tab_t        o_frame_cfg
);

  localparam reg_data_t CFG0_FIELDS = field_mask(
      FRAME_CFG0_MODULATION_LSB, FRAME_CFG0_MODULATION_W
  ) | field_mask(
      FRAME_CFG0_WIENER_SET_LSB, FRAME_CFG0_WIENER_SET_W
  ) | field_mask(
      FRAME_CFG0_ZC_ROOT_LSB, FRAME_CFG0_ZC_ROOT_W
  );
  localparam reg_data_t CFG1_FIELDS = field_mask(
      FRAME_CFG1_LLR_SCALE_LSB, FRAME_CFG1_LLR_SCALE_W
  ) | field_mask(
      FRAME_CFG1_BACKOFF_LSB, FRAME_CFG1_BACKOFF_W
  );

  // Register words to the configuration record and back
  // Reserved bits of the words are unused on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic frame_cfg_t unpack_cfg(reg_data_t cfg0, reg_data_t cfg1);
    frame_cfg_t cfg;
    cfg.modulation = mod_e'(cfg0[FRAME_CFG0_MODULATION_LSB+:FRAME_CFG0_MODULATION_W]);
    cfg.wiener_set = cfg0[FRAME_CFG0_WIENER_SET_LSB];
    cfg.zc_root    = cfg0[FRAME_CFG0_ZC_ROOT_LSB+:FRAME_CFG0_ZC_ROOT_W];
    cfg.llr_scale  = cfg1[FRAME_CFG1_LLR_SCALE_LSB+:FRAME_CFG1_LLR_SCALE_W];
    cfg.backoff    = cfg1[FRAME_CFG1_BACKOFF_LSB+:FRAME_CFG1_BACKOFF_W];
    return cfg;
  endfunction

  function automatic reg_data_t pack_cfg0(frame_cfg_t cfg);
    reg_data_t word;
    word                                                     = '0;
    word[FRAME_CFG0_MODULATION_LSB+:FRAME_CFG0_MODULATION_W] = cfg.modulation;
    word[FRAME_CFG0_WIENER_SET_LSB]                          = cfg.wiener_set;
    word[FRAME_CFG0_ZC_ROOT_LSB+:FRAME_CFG0_ZC_ROOT_W]       = cfg.zc_root;
    return word;
  endfunction

  function automatic reg_data_t pack_cfg1(frame_cfg_t cfg);
    reg_data_t word;
    word                                                   = '0;
    word[FRAME_CFG1_LLR_SCALE_LSB+:FRAME_CFG1_LLR_SCALE_W] = cfg.llr_scale;
    word[FRAME_CFG1_BACKOFF_LSB+:FRAME_CFG1_BACKOFF_W]     = cfg.backoff;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam reg_data_t ROOT_FIELD = field_mask(FRAME_CFG0_ZC_ROOT_LSB, FRAME_CFG0_ZC_ROOT_W);

  // SHADOW
  // A switch root and a host write in one cycle: the root wins its field,
  // the write lands in the others
  reg_data_t  shadow0_r;
  reg_data_t  shadow0_written;
  reg_data_t  shadow1_r;
  reg_data_t  root_word;
  frame_cfg_t shadow;

  assign shadow0_written = (i_wr_en && (i_wr_addr == ADDR_FRAME_CFG0)) ?
      ((shadow0_r & ~(i_wr_mask & CFG0_FIELDS)) | (i_wr_data & i_wr_mask & CFG0_FIELDS)) :
      shadow0_r;
  assign root_word = DATA_W'(i_root_value) << FRAME_CFG0_ZC_ROOT_LSB;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow0_r <= RST_FRAME_CFG0;
      shadow1_r <= RST_FRAME_CFG1;
    end else begin
      shadow0_r <= i_root_apply ? ((shadow0_written & ~ROOT_FIELD) | root_word) : shadow0_written;
      if (i_wr_en && (i_wr_addr == ADDR_FRAME_CFG1)) begin
        shadow1_r <= (shadow1_r & ~(i_wr_mask & CFG1_FIELDS)) | (i_wr_data & i_wr_mask & CFG1_FIELDS);
      end
    end
  end

  assign shadow = unpack_cfg(shadow0_r, shadow1_r);

  // TABLE
  // The copy takes the shadow before a write of the same cycle lands
  frame_cfg_tab_t table_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r[0] <= unpack_cfg(RST_FRAME_CFG0, RST_FRAME_CFG1);
      table_r[1] <= unpack_cfg(RST_FRAME_CFG0, RST_FRAME_CFG1);
    end else if (i_chain_off) begin
      table_r[0] <= shadow;
      table_r[1] <= shadow;
    end else if (i_commit) begin
      table_r[i_commit_gen] <= shadow;
    end
  end

  assign o_frame_cfg = table_r;

  // READ
  always_comb begin
    case (i_rd_addr)
      ADDR_FRAME_CFG0: o_rd_data = shadow0_r;
      ADDR_FRAME_CFG1: o_rd_data = shadow1_r;
      ADDR_FRAME_TAB0_CFG0: o_rd_data = pack_cfg0(table_r[0]);
      ADDR_FRAME_TAB0_CFG1: o_rd_data = pack_cfg1(table_r[0]);
      ADDR_FRAME_TAB1_CFG0: o_rd_data = pack_cfg0(table_r[1]);
      ADDR_FRAME_TAB1_CFG1: o_rd_data = pack_cfg1(table_r[1]);
      default: o_rd_data = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_commit))
  else $error("commit pulse unknown");

  a_commit_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_commit && !i_chain_off) |=> (o_frame_cfg[$past(
      i_commit_gen
  )] == $past(
      shadow
  )))
  else $error("commit did not copy the shadow");
`endif

endmodule
