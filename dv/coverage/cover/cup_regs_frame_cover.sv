// Frame configuration cover points of the test plan.
module cup_regs_frame_cover
  import cup_reg_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_wr_en,
    input reg_addr_t i_wr_addr,
    input logic      i_chain_off,
    input logic      i_commit
);
  logic shadow_write;

  assign shadow_write = i_wr_en && (i_wr_addr == ADDR_FRAME_CFG0 || i_wr_addr == ADDR_FRAME_CFG1);

  c_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit && !i_chain_off);
  c_shadow_write_in_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) shadow_write && i_commit && !i_chain_off);
  c_shadow_write_chain_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) shadow_write && i_chain_off);
endmodule

bind cup_regs_frame cup_regs_frame_cover u_cover (.*);
