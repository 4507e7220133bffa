// Delay line of LANES * DEPTH valid samples in a one-port RAM of LANES samples a word.
module cup_acq_delay #(
    parameter int unsigned SAMPLE_W = 32,
    parameter int unsigned SIDE_W   = 1,
    parameter int unsigned LANES    = 4,
    parameter int unsigned DEPTH    = 512
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic [SAMPLE_W-1:0] i_sample,
    input  logic [  SIDE_W-1:0] i_side,
    output logic                o_valid,
    output logic [SAMPLE_W-1:0] o_sample,   // input sample, three cycles later
    output logic [SAMPLE_W-1:0] o_delayed,  // sample LANES * DEPTH valid samples earlier
    output logic [  SIDE_W-1:0] o_side
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORD_W = LANES * SAMPLE_W;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  typedef logic [LANES-1:0][SAMPLE_W-1:0] word_t;

  // WORD POSITION
  logic [LANE_W-1:0] lane_r;
  logic [ADDR_W-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r <= '0;
      word_r <= '0;
    end else if (i_valid) begin
      lane_r <= lane_r + LANE_W'(1);
      if (lane_r == LAST_LANE) begin
        word_r <= word_r + ADDR_W'(1);
      end
    end
  end

  // STAGE 1
  logic                 valid1_r;
  logic  [  LANE_W-1:0] lane1_r;
  logic  [  ADDR_W-1:0] word1_r;
  logic  [SAMPLE_W-1:0] sample1_r;
  logic  [  SIDE_W-1:0] side1_r;
  word_t                gather_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      lane1_r   <= lane_r;
      word1_r   <= word_r;
      sample1_r <= i_sample;
      side1_r   <= i_side;
    end
    if (valid1_r) begin
      gather_r[lane1_r] <= sample1_r;
    end
  end

  // RAM
  // The old word is read with lane 0 and the new one written with the last
  // lane, so the one port never sees two accesses in a cycle.
  logic  ram_en;
  logic  ram_we;
  word_t ram_wdata;
  word_t ram_rdata;

  assign ram_we = valid1_r && (lane1_r == LAST_LANE);
  assign ram_en = i_rst_n && valid1_r && (lane1_r == '0 || lane1_r == LAST_LANE);

  always_comb begin
    ram_wdata = gather_r;
    ram_wdata[LANES-1] = sample1_r;
  end

  cup_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (word1_r),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // STAGE 2
  logic                 valid2_r;
  logic  [  LANE_W-1:0] lane2_r;
  logic  [SAMPLE_W-1:0] sample2_r;
  logic  [  SIDE_W-1:0] side2_r;
  word_t                hold_r;
  logic  [SAMPLE_W-1:0] delayed2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      lane2_r   <= lane1_r;
      sample2_r <= sample1_r;
      side2_r   <= side1_r;
    end
    if (valid2_r && lane2_r == '0) begin
      hold_r <= ram_rdata;
    end
  end

  assign delayed2 = (lane2_r == '0) ? ram_rdata[0] : hold_r[lane2_r];

  // OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      o_sample  <= sample2_r;
      o_delayed <= delayed2;
      o_side    <= side2_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 2 && (1 << LANE_W) == LANES && (1 << ADDR_W) == DEPTH)
    else $error("cup_acq_delay: LANES and DEPTH must be powers of two, LANES at least 2");
  end

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> lane1_r != '0)
  else $error("cup_acq_delay: read and write in one cycle");

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid1_r && valid2_r |->
                   lane1_r == lane2_r + LANE_W'(1))
  else $error("cup_acq_delay: lanes out of order");
`endif

endmodule
