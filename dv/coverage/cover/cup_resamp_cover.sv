// Resampler cover points of the test plan.
module cup_resamp_cover
  import cup_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     do_skip,
    input logic                                     do_emit,
    input logic                                     do_anchor,
    input logic                                     use_prev,
    input logic [                              1:0] omitted,
    input logic [FRAME_W+SYMBOL_W+SAMPLE_IDX_W-1:0] tag_r
);
  logic next_first;  // next TX sample opens a symbol

  assign next_first = tag_r[SAMPLE_IDX_W-1:0] == '0;

  c_skip_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) do_skip && next_first);
  c_insert_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) omitted != 2'd0 && next_first);
  c_insert_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) do_emit && use_prev);
  c_anchor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) do_anchor);
endmodule

bind cup_resamp cup_resamp_cover u_cover (.*);
