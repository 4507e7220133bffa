// Sequential restoring divider of an unsigned numerator by a record count.
module cup_loops_div #(
    parameter int unsigned NUM_W = 33,
    parameter int unsigned DEN_W = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_abort,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,    // above zero
    output logic             o_done,   // pulse with the quotient
    output logic [NUM_W-1:0] o_quo     // floor(num / den)
);

  localparam int unsigned COUNT_W = $clog2(NUM_W + 1);

  logic               busy_r;
  logic [COUNT_W-1:0] count_r;
  logic [  DEN_W-1:0] den_r;
  logic [  DEN_W-1:0] rem_r;
  logic [  NUM_W-1:0] num_r;
  logic [    DEN_W:0] rem_shift;
  logic [    DEN_W:0] rem_sub;

  assign rem_shift = {rem_r, num_r[NUM_W-1]};
  assign rem_sub   = rem_shift - {1'b0, den_r};

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r  <= 1'b0;
      count_r <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= '0;
      end else if (busy_r) begin
        count_r <= count_r + COUNT_W'(1);
        if (count_r == COUNT_W'(NUM_W - 1)) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end
      end
    end
  end

  // QUOTIENT BITS
  // The numerator shifts out at the top while quotient bits shift in below.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      num_r <= i_num;
      den_r <= i_den;
      rem_r <= '0;
    end else if (busy_r) begin
      num_r <= {num_r[NUM_W-2:0], !rem_sub[DEN_W]};
      rem_r <= rem_sub[DEN_W] ? rem_shift[DEN_W-1:0] : rem_sub[DEN_W-1:0];
    end
  end

  assign o_quo = num_r;

`ifndef SYNTHESIS
  logic [NUM_W-1:0] check_num_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      check_num_r <= i_num;
    end
  end

  a_den_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_den != '0)
  else $error("division by a zero record count");

  a_quotient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_done |->
                   (80'(o_quo) * 80'(den_r) <= 80'(check_num_r)) &&
                   ((80'(o_quo) + 80'd1) * 80'(den_r) > 80'(check_num_r)))
  else $error("quotient %0d wrong for %0d / %0d", o_quo, check_num_r, den_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("division started while busy");
`endif

endmodule
