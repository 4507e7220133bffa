// Sequential restoring divider for a quotient below one, one quotient bit per cycle.
module cup_acq_div #(
    parameter int unsigned DEN_W = 19,
    parameter int unsigned QUO_W = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [DEN_W-1:0] i_num,    // below i_den
    input  logic [DEN_W-1:0] i_den,
    output logic             o_done,   // pulse with the quotient
    output logic [QUO_W-1:0] o_quo     // floor(num * 2^QUO_W / den)
);

  localparam int unsigned COUNT_W = $clog2(QUO_W + 1);

  logic               busy_r;
  logic [COUNT_W-1:0] count_r;
  logic [  DEN_W-1:0] rem_r;
  logic [    DEN_W:0] rem_shift;
  logic [    DEN_W:0] rem_sub;

  assign rem_shift = {rem_r, 1'b0};
  assign rem_sub   = rem_shift - {1'b0, i_den};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
        if (count_r == COUNT_W'(QUO_W - 1)) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rem_r <= i_num;
      o_quo <= '0;
    end else if (busy_r) begin
      if (!rem_sub[DEN_W]) begin
        rem_r <= rem_sub[DEN_W-1:0];
        o_quo <= {o_quo[QUO_W-2:0], 1'b1};
      end else begin
        rem_r <= rem_shift[DEN_W-1:0];
        o_quo <= {o_quo[QUO_W-2:0], 1'b0};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fraction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_num < i_den)
  else $error("cup_acq_div: quotient not below one");

  logic [DEN_W-1:0] check_num_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      check_num_r <= i_num;
    end
  end

  a_quotient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |->
                   (64'(o_quo) * 64'(i_den) <= (64'(check_num_r) << QUO_W)) &&
                   ((64'(o_quo) + 64'd1) * 64'(i_den) > (64'(check_num_r) << QUO_W)))
  else $error("cup_acq_div: quotient %0d wrong for %0d / %0d", o_quo, check_num_r, i_den);

  a_stable_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && !i_start |-> $stable(i_den))
  else $error("cup_acq_div: divisor changed during a division");
`endif

endmodule
