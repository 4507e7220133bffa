// Channel estimator cover points of the test plan.
module cup_chest_cover
  import cup_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input fbin_t  i_bin,
    input count_t o_overrun_count
);
  logic data_start;
  logic [1:0] phase;

  assign data_start = i_bin.valid && i_bin.first && !i_bin.inverse && (i_bin.tag.symbol != '0);
  assign phase = pilot_phase(i_bin.tag.symbol);

  c_pilot_phase0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) data_start && phase == 2'd0);
  c_pilot_phase1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) data_start && phase == 2'd1);
  c_pilot_phase2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) data_start && phase == 2'd2);
  c_pilot_phase3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) data_start && phase == 2'd3);
  c_preamble :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bin.valid && i_bin.first && (i_bin.tag.symbol == '0));
  c_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overrun_count != $past(
      o_overrun_count
  ));
endmodule

bind cup_chest cup_chest_cover u_cover (.*);
