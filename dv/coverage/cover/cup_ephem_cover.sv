// Ephemeris predictor cover points of the test plan.
module cup_ephem_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sw_apply,
    input logic i_sw_load,
    input logic o_ev_rejected,
    input logic o_ev_activated,
    input logic o_ev_expired
);
  c_rejected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_rejected);
  c_activated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_activated);
  c_expired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_expired);
  c_switch_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_apply && i_sw_load);
endmodule

bind cup_ephem cup_ephem_cover u_cover (.*);
