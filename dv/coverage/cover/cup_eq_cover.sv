// Equalizer cover points of the test plan.
module cup_eq_cover
  import cup_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input seleq_t                         i_eq,
    input frame_cfg_tab_t [RX_CHAINS-1:0] i_frame_cfg
);
  logic symbol_start;
  mod_e modulation;
  int unsigned chain_index;

  assign symbol_start = i_eq.eq.valid && i_eq.eq.first && i_eq.eq.demap;
  assign chain_index  = (RX_CHAINS > 1) ? 32'(i_eq.chain) : 0;
  assign modulation   = i_frame_cfg[chain_index][i_eq.eq.tag.frame_gen].modulation;

  c_mod_qpsk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) symbol_start && modulation == MOD_QPSK);
  c_mod_16qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) symbol_start && modulation == MOD_16QAM);
  c_mod_64qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) symbol_start && modulation == MOD_64QAM);
  c_mod_256qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) symbol_start && modulation == MOD_256QAM);
endmodule

bind cup_eq cup_eq_cover #(.RX_CHAINS(RX_CHAINS)) u_cover (.*);
