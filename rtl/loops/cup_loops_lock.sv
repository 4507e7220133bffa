// Lock and loss-of-lock detector on one per-record test pair.
module cup_loops_lock (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_clear,
    input  logic       i_valid,
    input  logic       i_lock_pass,   // on the lock side of the lock threshold
    input  logic       i_lol_pass,    // on the lock side of the loss-of-lock threshold
    input  logic       i_lose,        // loss of lock at once
    input  logic [7:0] i_lock_count,
    input  logic [7:0] i_lol_count,
    output logic       o_locked,
    output logic       o_lol
);

  logic [7:0] good_run_r;
  logic [7:0] good_run_nxt;
  logic [7:0] bad_run_r;
  logic [7:0] bad_run_nxt;
  logic       locked_r;
  logic       locked_nxt;
  logic       lol_r;
  logic       lol_nxt;
  logic [8:0] good_next_len;
  logic [8:0] bad_next_len;

  assign good_next_len = 9'(good_run_r) + 9'd1;
  assign bad_next_len  = 9'(bad_run_r) + 9'd1;

  // RUN COUNTERS
  // A count of zero behaves as one.
  always_comb begin
    good_run_nxt = good_run_r;
    bad_run_nxt  = bad_run_r;
    locked_nxt   = locked_r;
    lol_nxt      = 1'b0;
    if (i_clear) begin
      good_run_nxt = '0;
      bad_run_nxt  = '0;
      locked_nxt   = 1'b0;
    end else if (i_lose) begin
      lol_nxt      = 1'b1;
      good_run_nxt = '0;
      bad_run_nxt  = '0;
      locked_nxt   = 1'b0;
    end else if (i_valid) begin
      if (i_lock_pass) begin
        good_run_nxt = (good_run_r == 8'hFF) ? good_run_r : good_next_len[7:0];
        if (good_next_len >= 9'(i_lock_count)) begin
          locked_nxt = 1'b1;
        end
      end else begin
        good_run_nxt = '0;
      end
      if (!i_lol_pass) begin
        bad_run_nxt = bad_next_len[7:0];
        if (bad_next_len >= 9'(i_lol_count)) begin
          lol_nxt      = 1'b1;
          bad_run_nxt  = '0;
          good_run_nxt = '0;
          locked_nxt   = 1'b0;
        end
      end else begin
        bad_run_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      good_run_r <= '0;
      bad_run_r  <= '0;
      locked_r   <= 1'b0;
      lol_r      <= 1'b0;
    end else begin
      good_run_r <= good_run_nxt;
      bad_run_r  <= bad_run_nxt;
      locked_r   <= locked_nxt;
      lol_r      <= lol_nxt;
    end
  end

  assign o_locked = locked_r;
  assign o_lol    = lol_r;

`ifndef SYNTHESIS
  a_lol_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lol |=> !o_lol)
  else $error("loss of lock longer than one cycle");
`endif

endmodule
