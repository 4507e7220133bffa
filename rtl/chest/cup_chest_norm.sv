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

  localparam int signed TARGET = OUT_W - 2;

  localparam int unsigned LOW_W = IN_W / 2;
  localparam int unsigned HIGH_W = IN_W - LOW_W;

  logic [3:0] valid_r;

  // MAGNITUDE BOUND
  // The negation of a negative part is split into halves over two stages.
  function automatic logic [LOW_W:0] low_magnitude(logic signed [IN_W-1:0] value);
    logic negative;
    negative = value[IN_W-1];
    return {1'b0, value[LOW_W-1:0] ^ {LOW_W{negative}}} + (LOW_W + 1)'(negative);
  endfunction

  logic [LOW_W:0] low_re_r;
  logic [LOW_W:0] low_im_r;
  logic [HIGH_W-1:0] high_re_r;
  logic [HIGH_W-1:0] high_im_r;
  logic signed [IN_W-1:0] re_a_r;
  logic signed [IN_W-1:0] im_a_r;

  always_ff @(posedge i_clk) begin
    low_re_r  <= low_magnitude(i_re);
    low_im_r  <= low_magnitude(i_im);
    high_re_r <= i_re[IN_W-1:LOW_W] ^ {HIGH_W{i_re[IN_W-1]}};
    high_im_r <= i_im[IN_W-1:LOW_W] ^ {HIGH_W{i_im[IN_W-1]}};
    re_a_r    <= i_re;
    im_a_r    <= i_im;
  end

  logic [IN_W-1:0] bound_r;
  logic signed [IN_W-1:0] re_b_r;
  logic signed [IN_W-1:0] im_b_r;

  always_ff @(posedge i_clk) begin
    bound_r <= {high_re_r + HIGH_W'(low_re_r[LOW_W]), low_re_r[LOW_W-1:0]} |
        {high_im_r + HIGH_W'(low_im_r[LOW_W]), low_im_r[LOW_W-1:0]};
    re_b_r <= re_a_r;
    im_b_r <= im_a_r;
  end

  // LEADING ONE
  logic signed [SH_W-1:0] shift;
  logic signed [SH_W-1:0] shift_r;
  logic signed [IN_W-1:0] re_c_r;
  logic signed [IN_W-1:0] im_c_r;

  always_comb begin
    shift = -SH_W'(TARGET);
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (bound_r[bit_index]) begin
        shift = SH_W'(bit_index - TARGET);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r <= shift;
    re_c_r  <= re_b_r;
    im_c_r  <= im_b_r;
  end

  // SHIFT
  always_ff @(posedge i_clk) begin
    if (shift_r > 0) begin
      o_re <= OUT_W'(re_c_r >>> shift_r);
      o_im <= OUT_W'(im_c_r >>> shift_r);
    end else begin
      o_re <= OUT_W'(re_c_r <<< (-shift_r));
      o_im <= OUT_W'(im_c_r <<< (-shift_r));
    end
    o_shift <= shift_r;
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  assign o_valid = valid_r[3];

endmodule
