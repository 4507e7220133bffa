// Preamble timing from the phase slope of the even-bin estimate over bins two apart.
module cup_chest_slope
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,    // one bin of a preamble pass
    input  logic                        i_first,    // bin 0
    input  cplx16_t                     i_hp,       // zero off the even active bins
    input  logic        [BACKOFF_W-1:0] i_backoff,
    output logic                        o_valid,
    output logic signed [         15:0] o_timing    // samples, Q8.8
);

  localparam int unsigned STEP = 2;
  localparam int unsigned SUM_W = 44;  // 33-bit terms over 1,598 pairs
  localparam int unsigned VEC_W = 24;  // CORDIC input
  localparam logic [BIN_W-1:0] POS_FIRST = BIN_W'(2 + STEP);
  localparam logic [BIN_W-1:0] POS_LAST = BIN_W'(ACTIVE_HALF);
  localparam logic [BIN_W-1:0] NEG_FIRST = BIN_W'(FFT_N - ACTIVE_HALF + STEP);
  localparam logic [BIN_W-1:0] NEG_LAST = BIN_W'(FFT_N - 2);
  localparam int unsigned TAU_W = ANGLE_W + 1;

  // INPUT AND PAIR DELAY
  // The partner two bins down on the same side of DC is two bins back.
  logic                in_valid_r;
  logic                in_pair_r;
  logic                in_last_r;
  logic    [BIN_W-1:0] bin_r;
  cplx16_t             in_data_r;
  cplx16_t [ STEP-1:0] history_r;
  logic    [BIN_W-1:0] bin;

  assign bin = i_first ? '0 : bin_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      bin_r      <= '0;
    end else begin
      in_valid_r <= i_valid;
      if (i_valid) begin
        bin_r <= bin;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_data_r <= i_hp;
      in_pair_r <= !bin[0] && ((bin >= POS_FIRST && bin <= POS_LAST) ||
                               (bin >= NEG_FIRST && bin <= NEG_LAST));
      in_last_r <= bin == BIN_W'(FFT_N - 1);
      history_r <= {history_r[STEP-2:0], in_data_r};
    end
  end

  // SLOPE SUM
  // Cleared with bin 0 of every pass, which never carries a term.
  logic                    clear;
  logic                    norm_r;
  logic signed [VEC_W-1:0] vec_re_r;
  logic signed [VEC_W-1:0] vec_im_r;

  assign clear = i_valid && i_first;

  cup_slope_sum #(
      .SUM_W(SUM_W),
      .OUT_W(VEC_W)
  ) u_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(in_valid_r && in_pair_r),
      .i_flush(1'b0),
      .i_a    (in_data_r),
      .i_b    (history_r[STEP-1]),
      .i_take (norm_r),
      .o_re   (vec_re_r),
      .o_im   (vec_im_r)
  );

  // LAST BIN
  logic last_r;
  logic term_last_r;
  logic high_last_r;
  logic done_r;
  logic vec_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r      <= 1'b0;
      term_last_r <= 1'b0;
      done_r      <= 1'b0;
      norm_r      <= 1'b0;
      vec_valid_r <= 1'b0;
    end else begin
      last_r      <= in_valid_r && in_last_r;
      term_last_r <= last_r;
      done_r      <= high_last_r;
      norm_r      <= done_r;
      vec_valid_r <= norm_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      high_last_r <= 1'b0;
    end else begin
      high_last_r <= term_last_r;
    end
  end

  // ANGLE
  logic                      angle_valid;
  logic signed [  VEC_W+1:0] angle_x_unused;
  logic signed [  VEC_W+1:0] angle_y_unused;
  logic signed [ANGLE_W-1:0] angle;

  cup_chest_cordic #(
      .DATA_W   (VEC_W),
      .VECTORING(1'b1)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vec_valid_r),
      .i_x    (vec_re_r),
      .i_y    (vec_im_r),
      .i_z    ('0),
      .o_valid(angle_valid),
      .o_x    (angle_x_unused),
      .o_y    (angle_y_unused),
      .o_z    (angle)
  );

  // DELAY AND BACKOFF
  // tau = -angle * 4096 / (2 * pi * 2) is -angle / 2^13 samples for an angle
  // in 2^-24 cycles, so Q8.8 is -angle / 2^5, rounded.
  logic        [BACKOFF_W-1:0] backoff_r;
  logic                        tau_valid_r;
  logic signed [    TAU_W-1:0] tau_r;  // 2^-5 of the Q8.8 unit
  logic signed [         20:0] disc;

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) begin
      backoff_r <= i_backoff;
    end
    if (angle_valid) begin
      tau_r <= TAU_W'(16) - TAU_W'(angle);
    end
  end

  assign disc = 21'(tau_r >>> 5) - 21'({backoff_r, 8'd0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tau_valid_r <= 1'b0;
      o_valid     <= 1'b0;
    end else begin
      tau_valid_r <= angle_valid;
      o_valid     <= tau_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tau_valid_r) begin
      if (disc > 21'sd32767) begin
        o_timing <= 16'sh7FFF;
      end else if (disc < -21'sd32768) begin
        o_timing <= 16'sh8000;
      end else begin
        o_timing <= 16'(disc);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_timing_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_timing))
  else $error("preamble timing unknown");
`endif

endmodule
