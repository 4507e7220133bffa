// Equalizer cover points of the test plan.
module cup_eq_cover
  import cup_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input eqin_t          i_eq,
    input frame_cfg_tab_t i_frame_cfg
);
  logic symbol_start;
  mod_e modulation;

  assign symbol_start = i_eq.valid && i_eq.first && i_eq.demap;
  assign modulation   = i_frame_cfg[i_eq.tag.frame_gen].modulation;

  c_mod_qpsk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) symbol_start && modulation == MOD_QPSK);
  c_mod_16qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) symbol_start && modulation == MOD_16QAM);
  c_mod_64qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) symbol_start && modulation == MOD_64QAM);
  c_mod_256qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) symbol_start && modulation == MOD_256QAM);
endmodule

bind cup_eq cup_eq_cover u_cover (.*);
