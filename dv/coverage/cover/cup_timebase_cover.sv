// Time base cover points of the test plan.
module cup_timebase_cover
  import cup_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input tb_status_t o_status,
    input logic       o_ev_pps_missing,
    input logic       o_ev_pps_outlier,
    input logic       o_ev_epoch_loaded
);
  c_pps_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_pps_missing);
  c_pps_outlier :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_pps_outlier);
  c_holdover :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_status.holdover);
  c_locked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_status.locked);
  c_epoch_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_epoch_loaded);
endmodule

bind cup_timebase cup_timebase_cover u_cover (.*);
