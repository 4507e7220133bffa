// Radix-2 butterfly stage of the SDF pipeline with its feedback delay line.
module cup_fft_bf #(
    parameter int unsigned STAGE  = 1,     // 1..12, scaled when the block exponent reaches it
    parameter int unsigned DELAY  = 2048,
    parameter bit          SECOND = 1'b0   // second butterfly of a radix-2^2 pair
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  cup_fft_pkg::fbeat_t i_beat,
    output cup_fft_pkg::fbeat_t o_beat
);

  import cup_pkg::*;
  import cup_fft_pkg::*;

  localparam int unsigned DELAY_LOG2 = $clog2(DELAY);
  localparam int unsigned SUM_W = DATA_W + 2;

  logic [POS_W-1:0] count_r;
  logic butterfly;
  logic rotate;
  logic scale;
  fcplx_t line_out;
  fcplx_t line_in;
  fcplx_t operand;
  fcplx_t sum;
  fcplx_t difference;
  logic [FFT_EXP_W-1:0] stored_exponent_r;
  fbeat_t beat_nxt;
  fbeat_t beat_r;

  // PHASE
  assign butterfly = count_r[DELAY_LOG2];
  // Every stage counts its own pushes, and the delays ahead of a second
  // butterfly leave its quarter bit inverted.
  if (SECOND) begin : g_rotate
    assign rotate = !count_r[DELAY_LOG2+1];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end
  assign scale = i_beat.exponent >= FFT_EXP_W'(STAGE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_beat.valid) begin
      count_r <= count_r + 1'b1;
    end
  end

  // TRIVIAL ROTATION
  // The rotation by -j swaps the parts and turns the add of the negated real
  // part into a subtraction and the reverse, so no negation precedes the add.
  always_comb begin
    operand = i_beat.data;
    if (rotate) begin
      operand.re = i_beat.data.im;
      operand.im = i_beat.data.re;
    end
  end

  // BUTTERFLY
  function automatic fdata_t add_scaled(fdata_t a, fdata_t b, logic subtract, logic halve);
    logic signed [SUM_W-1:0] total;
    total = subtract ? SUM_W'(a) - SUM_W'(b) + SUM_W'(halve) : SUM_W'(a) + SUM_W'(b) + SUM_W'(halve);
    return halve ? fdata_t'(total >>> 1) : fdata_t'(total);
  endfunction

  assign sum.re = add_scaled(line_out.re, operand.re, 1'b0, scale);
  assign sum.im = add_scaled(line_out.im, operand.im, rotate, scale);
  assign difference.re = add_scaled(line_out.re, operand.re, 1'b1, scale);
  assign difference.im = add_scaled(line_out.im, operand.im, !rotate, scale);

  // DELAY LINE
  assign line_in = butterfly ? difference : i_beat.data;

  cup_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH($bits(fcplx_t))
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_beat.valid),
      .i_data (line_in),
      .o_data (line_out)
  );

  // OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_exponent_r <= '0;
    end else if (i_beat.valid && butterfly) begin
      stored_exponent_r <= i_beat.exponent;
    end
  end

  always_comb begin
    beat_nxt.valid = i_beat.valid;
    beat_nxt.data = butterfly ? sum : line_out;
    beat_nxt.exponent = butterfly ? i_beat.exponent : stored_exponent_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r.valid <= 1'b0;
      beat_r.exponent <= '0;
    end else begin
      beat_r.valid <= beat_nxt.valid;
      beat_r.exponent <= beat_nxt.exponent;
    end
    beat_r.data <= beat_nxt.data;
  end

  assign o_beat = beat_r;

endmodule
