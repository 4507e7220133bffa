// Wiener coefficient store, reset to the default sets and written halfword by halfword.
module cup_chest_coef
  import cup_chest_tables_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_we,
    input  logic [            9:0]       i_addr,      // {set, position, tap, imag}
    input  logic [           15:0]       i_wdata,
    input  logic                         i_set,
    input  logic [            4:0]       i_position,
    output logic [WIENER_TAPS-1:0][31:0] o_row        // {im, re} per tap, one cycle later
);

  typedef logic [WIENER_TAPS-1:0][31:0] row_t;

  // WRITE DECODE
  logic wr_set;
  logic [4:0] wr_position;
  logic [2:0] wr_tap;
  logic wr_imag;

  assign wr_set = i_addr[9];
  assign wr_position = i_addr[8:4];
  assign wr_tap = i_addr[3:1];
  assign wr_imag = i_addr[0];

  // STORE
  // Packed, so that synthesis keeps the sets in flops with their reset values
  row_t [1:0][WIENER_POSITIONS-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int set = 0; set < 2; set++) begin
        for (int position = 0; position < WIENER_POSITIONS; position++) begin
          coef_r[set][position] <= WIENER_DEFAULT[set][position];
        end
      end
    end else if (i_we && (32'(wr_position) < WIENER_POSITIONS)) begin
      if (wr_imag) begin
        coef_r[wr_set][wr_position][wr_tap][31:16] <= i_wdata;
      end else begin
        coef_r[wr_set][wr_position][wr_tap][15:0] <= i_wdata;
      end
    end
  end

  // READ
  always_ff @(posedge i_clk) begin
    if (32'(i_position) < WIENER_POSITIONS) begin
      o_row <= coef_r[i_set][i_position];
    end else begin
      o_row <= '0;
    end
  end

endmodule
