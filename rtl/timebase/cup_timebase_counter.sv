// Split-carry time-base accumulator with 40 fraction bits and a rate word.
module cup_timebase_counter
  import cup_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic signed [31:0] i_rate_offset,  // rate minus 1.0, 2^-40 units
    input  logic               i_load,
    input  tstamp_t            i_load_value,
    output tstamp_t            o_t
);

  // The accumulator X is 88 bits (48 integer, 40 fraction), kept as three
  // chunks that step one cycle apart: chunk 0 holds X[23:0] of step n, chunk 1
  // X[55:24] of step n - 1 and chunk 2 X[87:56] of step n - 2. Each chunk adds
  // the registered carry of the one below, so no add is wider than 32 bits
  // and T still advances every cycle. o_t of cycle n is X(n - 2)[87:24].
  localparam int unsigned LOW_W = 24;
  localparam int unsigned CHUNK_W = 32;
  localparam logic [CHUNK_W-1:0] ONE_CHUNK = 32'h0001_0000;  // 1.0 in chunk 1

  // RATE INCREMENT
  logic [  LOW_W-1:0] inc0_r;
  logic [CHUNK_W-1:0] inc1_r;
  logic [CHUNK_W-1:0] inc1_nxt;
  logic [  LOW_W-1:0] load0;
  logic [CHUNK_W-1:0] load1;

  assign inc1_nxt = ONE_CHUNK + {{(CHUNK_W - 8) {i_rate_offset[31]}}, i_rate_offset[31:24]};

  // A load at step m sets X(m + 1) = value * 2^24 + 8 * increment, so that the
  // load edge, five cycles before, reads exactly the loaded value
  assign load0 = {inc0_r[LOW_W-4:0], 3'b000};
  assign load1 = {inc1_r[CHUNK_W-4:0], inc0_r[LOW_W-1:LOW_W-3]};

  // CHUNK STATE
  logic [  LOW_W-1:0] chunk0_r;
  logic [  LOW_W-1:0] chunk0_nxt;
  logic               carry0_r;
  logic               carry0_nxt;
  logic [CHUNK_W-1:0] chunk1_r;
  logic [CHUNK_W-1:0] chunk1_nxt;
  logic               carry1_r;
  logic               carry1_nxt;
  logic [CHUNK_W-1:0] chunk2_r;
  logic [CHUNK_W-1:0] chunk2_nxt;
  logic [CHUNK_W-1:0] chunk1_out_r;

  // load and increment travelling with the step
  logic               load1_r;
  logic               load2_r;
  logic [CHUNK_W-1:0] inc1_step_r;
  logic [CHUNK_W-1:0] load1_step_r;
  logic [CHUNK_W-1:0] value1_r;
  logic [CHUNK_W-1:0] value2_r;
  logic [CHUNK_W-1:0] value2_step_r;

  // CHUNK 0
  always_comb begin
    if (i_load) begin
      {carry0_nxt, chunk0_nxt} = {1'b0, load0};
    end else begin
      {carry0_nxt, chunk0_nxt} = {1'b0, chunk0_r} + {1'b0, inc0_r};
    end
  end

  // CHUNK 1
  always_comb begin
    if (load1_r) begin
      {carry1_nxt, chunk1_nxt} = {1'b0, value1_r} + {1'b0, load1_step_r} + {32'b0, carry0_r};
    end else begin
      {carry1_nxt, chunk1_nxt} = {1'b0, chunk1_r} + {1'b0, inc1_step_r} + {32'b0, carry0_r};
    end
  end

  // CHUNK 2
  always_comb begin
    if (load2_r) begin
      chunk2_nxt = value2_step_r + {31'b0, carry1_r};
    end else begin
      chunk2_nxt = chunk2_r + {31'b0, carry1_r};
    end
  end

  // REGISTERS
  // After reset X(n) = (n + 2) * 2^40, so o_t reads 0 in the first cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc0_r        <= '0;
      inc1_r        <= ONE_CHUNK;
      chunk0_r      <= '0;
      carry0_r      <= 1'b0;
      chunk1_r      <= ONE_CHUNK;
      carry1_r      <= 1'b0;
      chunk2_r      <= '0;
      chunk1_out_r  <= '0;
      load1_r       <= 1'b0;
      load2_r       <= 1'b0;
      inc1_step_r   <= ONE_CHUNK;
      load1_step_r  <= '0;
      value1_r      <= '0;
      value2_r      <= '0;
      value2_step_r <= '0;
    end else begin
      inc0_r        <= i_rate_offset[LOW_W-1:0];
      inc1_r        <= inc1_nxt;
      chunk0_r      <= chunk0_nxt;
      carry0_r      <= carry0_nxt;
      chunk1_r      <= chunk1_nxt;
      carry1_r      <= carry1_nxt;
      chunk2_r      <= chunk2_nxt;
      chunk1_out_r  <= chunk1_r;
      load1_r       <= i_load;
      load2_r       <= load1_r;
      inc1_step_r   <= inc1_r;
      load1_step_r  <= load1;
      value1_r      <= i_load_value[CHUNK_W-1:0];
      value2_r      <= i_load_value[T_W-1:CHUNK_W];
      value2_step_r <= value2_r;
    end
  end

  assign o_t = {chunk2_r, chunk1_out_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  tstamp_t t_q;
  logic    running_q;

  always_ff @(posedge i_clk) begin
    t_q       <= o_t;
    running_q <= i_rst_n;
  end

  // T advances every cycle except across a load
  a_t_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_q && !load2_r && !$past(
      load2_r
  ) |-> o_t != t_q);
`endif

endmodule
