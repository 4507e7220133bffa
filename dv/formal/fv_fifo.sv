// Formal and simulation checks of the flop FIFO against a counting model.
module fv_fifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,
    input logic             i_track
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] data;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  cup_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_data (data),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  // COUNT MODEL
  logic [COUNT_W-1:0] model_count_r;
  logic               push_ok;
  logic               pop_ok;

  assign push_ok = i_push && (model_count_r != COUNT_W'(DEPTH));
  assign pop_ok  = i_pop && (model_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
    end
  end

  // TRACKED WORD
  // One pushed word, picked by i_track, is followed to its pop. Its place
  // counts the words ahead of it, so it must leave exactly when the place is
  // zero and with the data it went in with.
  logic               track_r;
  logic [  WIDTH-1:0] track_data_r;
  logic [COUNT_W-1:0] track_place_r;
  logic               track_start;
  logic               track_out;

  assign track_start = i_track && push_ok && !track_r;
  assign track_out   = track_r && pop_ok && (track_place_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r       <= 1'b0;
      track_data_r  <= '0;
      track_place_r <= '0;
    end else if (track_start) begin
      track_r       <= 1'b1;
      track_data_r  <= i_data;
      track_place_r <= model_count_r - COUNT_W'(pop_ok);
    end else if (track_out) begin
      track_r <= 1'b0;
    end else if (track_r && pop_ok) begin
      track_place_r <= track_place_r - 1'b1;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  p_count :
  assert property (@(posedge i_clk) !i_rst_n || (count == model_count_r));
  p_empty :
  assert property (@(posedge i_clk) !i_rst_n || (empty == (model_count_r == '0)));
  p_full :
  assert property (@(posedge i_clk) !i_rst_n || (full == (model_count_r == COUNT_W'(DEPTH))));
  p_order :
  assert property (@(posedge i_clk) !i_rst_n || !track_out || (data == track_data_r));
  p_kept :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || (track_place_r < model_count_r));
`else
  p_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == model_count_r);
  p_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (model_count_r == '0));
  p_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full == (model_count_r == COUNT_W'(DEPTH)));
  p_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_out |-> data == track_data_r);
  p_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_r |-> track_place_r < model_count_r);
`endif

endmodule
