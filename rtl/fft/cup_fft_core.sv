// Radix-2^2 single-delay-feedback pipeline of twelve butterfly stages.
module cup_fft_core (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  cup_fft_pkg::fbeat_t i_beat,
    output cup_fft_pkg::fbeat_t o_beat
);

  import cup_pkg::*;
  import cup_fft_pkg::*;

  fbeat_t stage_in[STAGES+1];
  fbeat_t pair_out[PAIRS];

  assign stage_in[0] = i_beat;

  // STAGE PAIRS
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    localparam int unsigned FIRST = 2 * pair;

    cup_fft_bf #(
        .STAGE (FIRST + 1),
        .DELAY (FFT_N >> (FIRST + 1)),
        .SECOND(1'b0)
    ) u_bf_first (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_beat (stage_in[FIRST]),
        .o_beat (stage_in[FIRST+1])
    );

    cup_fft_bf #(
        .STAGE (FIRST + 2),
        .DELAY (FFT_N >> (FIRST + 2)),
        .SECOND(1'b1)
    ) u_bf_second (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_beat (stage_in[FIRST+1]),
        .o_beat (pair_out[pair])
    );

    if (pair < PAIRS - 1) begin : g_twiddle
      cup_fft_twiddle #(
          .PAIR(pair)
      ) u_twiddle (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_beat (pair_out[pair]),
          .o_beat (stage_in[FIRST+2])
      );
    end else begin : g_last
      assign stage_in[FIRST+2] = pair_out[pair];
    end
  end

  assign o_beat = stage_in[STAGES];

endmodule
