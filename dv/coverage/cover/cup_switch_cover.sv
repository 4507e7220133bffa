// Switch table cover points of entries applied on one sample for both chains.
module cup_switch_cover
  import cup_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic      [RX_CHAINS-1:0] o_mark,
    input handover_t                 o_handover
);
  // The single-chain build has no second chain to meet
  if (RX_CHAINS > 1) begin : g_chains
    c_same_time_switches :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) o_mark[0] && o_mark[1]);
    c_same_time_handover :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) o_handover.apply && o_mark != '0);
  end
endmodule

bind cup_switch cup_switch_cover #(.RX_CHAINS(RX_CHAINS)) u_cover (.*);
