// Block normalization of a wide complex sum to a short mantissa pair.
module cup_chest_norm #(
    parameter int unsigned IN_W  = 48,
    parameter int unsigned OUT_W = 24,
    parameter int unsigned SH_W  = 7
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [ IN_W-1:0] i_re,
    input  logic signed [ IN_W-1:0] i_im,
    output logic                    o_valid,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im,
    output logic signed [ SH_W-1:0] o_shift   // value = o * 2^o_shift
);

  localparam int unsigned POS_W = $clog2(IN_W);
  localparam int signed TARGET = OUT_W - 2;

  logic [2:0] valid_r;

  // MAGNITUDE BOUND
  logic [IN_W-1:0] abs_re;
  logic [IN_W-1:0] abs_im;
  logic [IN_W-1:0] bound_r;
  logic signed [IN_W-1:0] re_a_r;
  logic signed [IN_W-1:0] im_a_r;

  assign abs_re = i_re[IN_W-1] ? -i_re : i_re;
  assign abs_im = i_im[IN_W-1] ? -i_im : i_im;

  always_ff @(posedge i_clk) begin
    bound_r <= abs_re | abs_im;
    re_a_r  <= i_re;
    im_a_r  <= i_im;
  end

  // LEADING ONE
  logic [POS_W-1:0] msb;
  logic [POS_W-1:0] msb_r;
  logic signed [IN_W-1:0] re_b_r;
  logic signed [IN_W-1:0] im_b_r;

  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (bound_r[bit_index]) begin
        msb = POS_W'(bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    msb_r  <= msb;
    re_b_r <= re_a_r;
    im_b_r <= im_a_r;
  end

  // SHIFT
  logic signed [SH_W-1:0] shift;

  assign shift = $signed(SH_W'(msb_r)) - SH_W'(TARGET);

  always_ff @(posedge i_clk) begin
    if (shift > 0) begin
      o_re <= OUT_W'(re_b_r >>> shift);
      o_im <= OUT_W'(im_b_r >>> shift);
    end else begin
      o_re <= OUT_W'(re_b_r <<< (-shift));
      o_im <= OUT_W'(im_b_r <<< (-shift));
    end
    o_shift <= shift;
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  assign o_valid = valid_r[2];

endmodule
