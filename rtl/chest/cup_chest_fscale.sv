// Unsigned wide value times a constant, rounded and saturated to 32 bits.
module cup_chest_fscale #(
    parameter int unsigned IN_W = 56,
    parameter int unsigned OUT_W = 32,
    parameter int unsigned K_SHIFT = 20  // result = value * k / 2^K_SHIFT
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [ IN_W-1:0] i_value,
    input  logic [     15:0] i_k,
    output logic             o_valid,
    output logic [OUT_W-1:0] o_value
);

  localparam int unsigned POS_W = $clog2(IN_W);
  localparam int unsigned MANT_W = 16;
  localparam int unsigned SH_W = POS_W + 2;

  logic [4:0] valid_r;

  // LEADING ONE
  logic [POS_W-1:0] msb;
  logic [POS_W-1:0] msb_r;
  logic [IN_W-1:0] value_r;
  logic [15:0] k_a_r;

  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (i_value[bit_index]) begin
        msb = POS_W'(bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    msb_r   <= msb;
    value_r <= i_value;
    k_a_r   <= i_k;
  end

  // MANTISSA
  logic signed [SH_W-1:0] mant_shift;
  logic [MANT_W-1:0] mant_r;
  logic signed [SH_W-1:0] mant_shift_r;
  logic [15:0] k_b_r;

  assign mant_shift = SH_W'($signed({1'b0, msb_r})) - SH_W'(MANT_W - 1);

  always_ff @(posedge i_clk) begin
    if (mant_shift > 0) begin
      mant_r <= MANT_W'(value_r >> mant_shift);
    end else begin
      mant_r <= MANT_W'(value_r << (-mant_shift));
    end
    mant_shift_r <= mant_shift;
    k_b_r <= k_a_r;
  end

  // PRODUCT
  logic [31:0] product_r;
  logic signed [SH_W:0] out_shift_r;

  always_ff @(posedge i_clk) begin
    product_r   <= mant_r * k_b_r;
    out_shift_r <= (SH_W + 1)'(mant_shift_r) - (SH_W + 1)'(K_SHIFT);
  end

  // ROUNDING
  // The rounding half is added a stage ahead of the shift.
  logic [32:0] round_sum_r;
  logic signed [SH_W:0] final_shift_r;

  always_ff @(posedge i_clk) begin
    if (out_shift_r < 0 && out_shift_r > -33) begin
      round_sum_r <= 33'(product_r) + (33'd1 << (-out_shift_r - 1));
    end else begin
      round_sum_r <= 33'(product_r);
    end
    final_shift_r <= out_shift_r;
  end

  // DENORMALIZE
  logic [63:0] wide;
  logic [63:0] rounded;

  always_comb begin
    wide = 64'(round_sum_r);
    rounded = '0;
    if (final_shift_r >= 0) begin
      if (final_shift_r > 31 || (wide << final_shift_r) > 64'(OUT_W'('1))) begin
        rounded = 64'(OUT_W'('1));
      end else begin
        rounded = wide << final_shift_r;
      end
    end else if (final_shift_r > -33) begin
      rounded = wide >> (-final_shift_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rounded > 64'(OUT_W'('1))) begin
      o_value <= '1;
    end else begin
      o_value <= OUT_W'(rounded);
    end
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:0], i_valid};
    end
  end

  assign o_valid = valid_r[4];

endmodule
