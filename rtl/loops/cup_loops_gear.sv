// Gear of one loop from the count of its updates since the loop started.
module cup_loops_gear (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_step,
    input  logic [2:0][15:0] i_length,  // updates in gears 0, 1 and 2
    output logic [1:0]       o_gear
);

  localparam int unsigned COUNT_W = 18;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] bound0_r;
  logic [COUNT_W-1:0] bound1_r;
  logic [COUNT_W-1:0] bound2_r;
  logic [       15:0] length2_r;
  logic [        1:0] gear_r;
  logic [        1:0] gear_nxt;

  // UPDATE COUNT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else if (i_step && (count_r != COUNT_MAX)) begin
      count_r <= count_r + 1'b1;
    end
  end

  // GEAR BOUNDS
  // A schedule change takes two cycles to reach the upper bounds; updates
  // are thousands of cycles apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound0_r  <= '0;
      bound1_r  <= '0;
      bound2_r  <= '0;
      length2_r <= '0;
    end else begin
      bound0_r  <= COUNT_W'(i_length[0]);
      bound1_r  <= COUNT_W'(i_length[0]) + COUNT_W'(i_length[1]);
      length2_r <= i_length[2];
      bound2_r  <= bound1_r + COUNT_W'(length2_r);
    end
  end

  // GEAR
  always_comb begin
    if (count_r < bound0_r) begin
      gear_nxt = 2'd0;
    end else if (count_r < bound1_r) begin
      gear_nxt = 2'd1;
    end else if (count_r < bound2_r) begin
      gear_nxt = 2'd2;
    end else begin
      gear_nxt = 2'd3;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gear_r <= 2'd0;
    end else begin
      gear_r <= gear_nxt;
    end
  end

  assign o_gear = gear_r;

`ifndef SYNTHESIS
  a_count_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_clear
  ) && $past(
      i_rst_n
  ) |-> count_r >= $past(
      count_r
  ))
  else $error("gear count went back without a clear");
`endif

endmodule
