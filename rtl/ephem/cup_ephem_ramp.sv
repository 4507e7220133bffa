// Per-slot ramp accumulator with 24 fraction bits in split-carry form.
module cup_ephem_ramp #(
    parameter logic [31:0] ROUND = 32'd0  // added to bits 55:24 on a load
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_load,   // this slot takes i_value, then steps by i_slope
    input  logic signed [63:0] i_value,
    input  logic signed [63:0] i_slope,  // per slot, 24 fraction bits
    input  logic               i_hold,   // this slot keeps the last value, slope becomes zero
    output logic signed [63:0] o_value   // integer part, three cycles after the slot
);

  // The 88-bit accumulator is three chunks of 24, 32 and 32 bits that work
  // on one slot in successive cycles, each taking the registered carry of
  // the chunk below. A load or a hold travels down with its slot.
  localparam int unsigned LOW_W = 24;
  localparam int unsigned CHUNK_W = 32;

  logic signed [       63:0] slope_r;
  logic signed [       87:0] slope_wide;
  logic signed [       87:0] load_wide;

  // CHUNK 0
  logic        [  LOW_W-1:0] chunk0_r;
  logic        [  LOW_W-1:0] chunk0_nxt;
  logic                      carry0_r;
  logic                      carry0_nxt;
  logic                      load1_r;
  logic                      load2_r;
  logic        [CHUNK_W-1:0] step1_r;
  logic        [CHUNK_W-1:0] step2_r;
  logic        [CHUNK_W-1:0] step2_d_r;
  logic        [CHUNK_W-1:0] value1_r;
  logic        [CHUNK_W-1:0] value2_r;
  logic        [CHUNK_W-1:0] value2_d_r;
  logic signed [       63:0] slope_nxt;

  assign slope_nxt  = i_load ? i_slope : (i_hold ? '0 : slope_r);
  assign slope_wide = {{24{slope_nxt[63]}}, slope_nxt};
  assign load_wide  = {i_value, 24'b0};

  always_comb begin
    if (i_load) begin
      {carry0_nxt, chunk0_nxt} = {1'b0, load_wide[LOW_W-1:0]};
    end else begin
      {carry0_nxt, chunk0_nxt} = {1'b0, chunk0_r} + {1'b0, slope_wide[LOW_W-1:0]};
    end
  end

  // CHUNK 1
  logic [CHUNK_W-1:0] chunk1_r;
  logic [CHUNK_W-1:0] chunk1_nxt;
  logic               carry1_r;
  logic               carry1_nxt;

  always_comb begin
    if (load1_r) begin
      {carry1_nxt, chunk1_nxt} = {1'b0, value1_r} + {1'b0, ROUND};
    end else begin
      {carry1_nxt, chunk1_nxt} = {1'b0, chunk1_r} + {1'b0, step1_r} + {32'b0, carry0_r};
    end
  end

  // CHUNK 2
  logic [CHUNK_W-1:0] chunk2_r;
  logic [CHUNK_W-1:0] chunk2_nxt;

  always_comb begin
    if (load2_r) begin
      chunk2_nxt = value2_d_r + {31'b0, carry1_r};
    end else begin
      chunk2_nxt = chunk2_r + step2_d_r + {31'b0, carry1_r};
    end
  end

  // REGISTERS
  logic [CHUNK_W-1:0] chunk1_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slope_r    <= '0;
      chunk0_r   <= '0;
      carry0_r   <= 1'b0;
      chunk1_r   <= '0;
      carry1_r   <= 1'b0;
      chunk2_r   <= '0;
      load1_r    <= 1'b0;
      load2_r    <= 1'b0;
      step1_r    <= '0;
      step2_r    <= '0;
      step2_d_r  <= '0;
      value1_r   <= '0;
      value2_r   <= '0;
      value2_d_r <= '0;
      chunk1_d_r <= '0;
    end else begin
      slope_r    <= slope_nxt;
      chunk0_r   <= chunk0_nxt;
      carry0_r   <= carry0_nxt;
      chunk1_r   <= chunk1_nxt;
      carry1_r   <= carry1_nxt;
      chunk2_r   <= chunk2_nxt;
      load1_r    <= i_load;
      load2_r    <= load1_r;
      step1_r    <= slope_wide[55:24];
      step2_r    <= slope_wide[87:56];
      step2_d_r  <= step2_r;
      value1_r   <= load_wide[55:24];
      value2_r   <= load_wide[87:56];
      value2_d_r <= value2_r;
      chunk1_d_r <= chunk1_r;
    end
  end

  // chunk 2 holds the slot of two cycles back; the lower chunks are delayed to match
  assign o_value = {chunk2_r, chunk1_d_r};

endmodule
