// LLR output cover points of the test plan.
module cup_llr_out_cover
  import cup_pkg::*;
  import cup_llr_out_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic   [RX_CHAINS-1:0] i_flush,
    input logic                   o_tvalid,
    input logic                   i_tready,
    input logic                   o_tlast,
    input logic   [         31:0] o_tuser,
    input count_t [RX_CHAINS-1:0] o_drop_count
);
  logic beat;
  logic open_r;  // a packet has started and not ended

  assign beat = o_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (beat) begin
      open_r <= !o_tlast;
    end
  end

  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_drop_count != $past(o_drop_count));
  c_drop_flag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) beat && o_tuser[TUSER_DROP_BIT]);
  c_dp_reset_mid_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) open_r && i_flush != '0);
  c_block_reset_mid_packet :
  cover property (@(posedge i_clk) open_r && !i_rst_n);
endmodule

bind cup_llr_out cup_llr_out_cover #(.RX_CHAINS(RX_CHAINS)) u_cover (.*);
