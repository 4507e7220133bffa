// Right shift of a wide complex sum until its larger part fits a short word.
module cup_norm #(
    parameter int unsigned IN_W  = 44,
    parameter int unsigned OUT_W = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_take,   // registers the shifted pair
    input  logic signed [ IN_W-1:0] i_re,     // held still in the cycle before i_take
    input  logic signed [ IN_W-1:0] i_im,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  // Two bits of headroom are left above the leading one for the CORDIC gain
  localparam logic [6:0] LEAD_MAX = 7'(OUT_W - 3);

  function automatic logic [6:0] lead_one(logic [IN_W-1:0] value);
    logic [6:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (value[bit_index]) begin
        position = 7'(bit_index);
      end
    end
    return position;
  endfunction

  logic [IN_W-1:0] magnitude_bits;
  logic [     6:0] lead_r;
  logic [     5:0] shift;

  // LEADING ONE
  // The one's complement of a negative part bounds its magnitude well enough here.
  assign magnitude_bits = (i_re[IN_W-1] ? ~i_re : i_re) | (i_im[IN_W-1] ? ~i_im : i_im);

  always_ff @(posedge i_clk) begin
    lead_r <= lead_one(magnitude_bits);
  end

  // SHIFT
  assign shift = (lead_r > LEAD_MAX) ? 6'(lead_r - LEAD_MAX) : '0;

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      o_re <= OUT_W'(i_re >>> shift);
      o_im <= OUT_W'(i_im >>> shift);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |->
                   ((i_re >>> shift) >>> (OUT_W - 2)) == (i_re[IN_W-1] ? -1 : 0) &&
                   ((i_im >>> shift) >>> (OUT_W - 2)) == (i_im[IN_W-1] ? -1 : 0))
  else $error("normalized pair out of range");

  a_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> $stable({i_re, i_im}))
  else $error("sum moved under the leading-one search");
`endif

endmodule
