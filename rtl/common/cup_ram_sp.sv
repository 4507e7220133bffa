// One-port RAM with registered read, tiled onto macros above 4,096 bits.
module cup_ram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned BITS = DEPTH * WIDTH;

  // MACRO GEOMETRY
  localparam bit USE_BIG = DEPTH > 512;
  localparam int unsigned TILE_DEPTH = USE_BIG ? 2048 : 256;
  localparam int unsigned TILE_WIDTH = USE_BIG ? 39 : 32;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (BITS <= 4096) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    // TILES
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;
    logic [COLS*TILE_WIDTH-1:0] wdata_pad;
    logic [ROW_W-1:0] row_sel;
    logic [TILE_ADDR_W-1:0] tile_addr;

    always_comb begin
      wdata_pad            = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
    end
    assign tile_addr = TILE_ADDR_W'({{TILE_ADDR_W{1'b0}}, i_addr});

    // ROW SELECT
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] row_sel_r;

      assign row_sel = ROW_W'(i_addr >> TILE_ADDR_W);

      always_ff @(posedge i_clk) begin
        if (i_en) begin
          row_sel_r <= row_sel;
        end
      end

      assign o_rdata = tile_rdata[row_sel_r][WIDTH-1:0];
    end else begin : g_one_row
      assign row_sel = '0;
      assign o_rdata = tile_rdata[0][WIDTH-1:0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic tile_ce;
        assign tile_ce = i_en && (row_sel == ROW_W'(row));
        if (USE_BIG) begin : g_big
          fakeram7_2048x39 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_small
          fakeram7_256x32 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end


  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("cup_ram_sp: DEPTH %0d too small", DEPTH);
  end

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("cup_ram_sp: address %0d out of range", i_addr);
`endif

endmodule
