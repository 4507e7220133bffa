// Delay slope of the ephemeris prediction and the receive time of the next preamble.
module cup_resamp_predict
  import cup_pkg::*;
  import cup_resamp_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,        // the input slot is a sample
    input  logic    [      31:0] i_delay,        // bits 47:16 of its delay
    input  logic    [   T_W-1:0] i_delay_sum,    // delay plus loop correction, Q48.16
    input  logic    [LEAD_W-1:0] i_tx_sample,    // whole samples of the TX time u
    input  tstamp_t              i_epoch,
    input  logic    [      31:0] i_frame_start,  // predicted frame start, 2^16 samples
    input  logic                 i_anchor,       // re-anchor decision
    input  logic                 i_anchor_done,  // i_frame_start loaded next cycle
    input  logic                 i_spoiled,      // apply, switch hold, new epoch or break
    output tstamp_t              o_preamble_t,
    output logic                 o_valid
);

  localparam int unsigned SPAN_W = 12;  // slots per delay-slope span, log2
  localparam int unsigned VALID_DELAY = 6;  // frame start to the extended prediction

  // DELAY SLOPE
  // The ephemeris delay of every 4,096th valid slot. The difference over the
  // span is the slope in 2^-28 samples per slot, saturated to 16 bits, which
  // holds 122 ppm.
  logic        [SPAN_W-1:0] span_count_r;
  logic                     span_primed_r;
  logic                     span_done_r;
  logic        [      31:0] span_delay_r;  // delay bits 47:16 at the last checkpoint
  logic signed [      31:0] span_diff_r;
  logic signed [      23:0] span_slope;
  logic signed [      15:0] slope_r;

  assign span_slope = 24'(span_diff_r >>> 8);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_count_r  <= '0;
      span_primed_r <= 1'b0;
      span_done_r   <= 1'b0;
      slope_r       <= '0;
    end else begin
      span_done_r <= 1'b0;
      if (i_valid) begin
        span_count_r <= span_count_r + 1'b1;
        if (span_count_r == '0) begin
          span_primed_r <= 1'b1;
          span_done_r   <= span_primed_r;
        end
      end
      if (span_done_r) begin
        if (span_slope > 24'sd32767) begin
          slope_r <= 16'sd32767;
        end else if (span_slope < -24'sd32768) begin
          slope_r <= -16'sd32768;
        end else begin
          slope_r <= 16'(span_slope);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && (span_count_r == '0)) begin
      span_diff_r  <= i_delay - span_delay_r;
      span_delay_r <= i_delay;
    end
  end

  // PREAMBLE PREDICTION
  // The latest slot's delay is carried to the frame start M by the slope over
  // the lead M - u, taken in whole samples and counted in steps of 32.
  logic        [LEAD_W-1:0] lead_r;
  logic        [      14:0] lead_steps;
  logic signed [      31:0] extension_r;  // 2^-23 samples
  logic        [   T_W-1:0] extension_q;
  logic        [   T_W-1:0] delay_ahead;
  logic        [   T_W-1:0] preamble_base;

  assign lead_steps  = lead_r[LEAD_W-1] ? '0 : lead_r[LEAD_W-2:5];
  assign extension_q = T_W'(extension_r >>> 7);

  always_ff @(posedge i_clk) begin
    lead_r      <= {i_frame_start[4:0], 16'd0} - i_tx_sample;
    extension_r <= slope_r * $signed({1'b0, lead_steps});
  end

  cup_resamp_add64 #(
      .SUBTRACT(1'b0)
  ) u_delay_ahead (
      .i_clk(i_clk),
      .i_a  (i_delay_sum),
      .i_b  (extension_q),
      .o_sum(delay_ahead)
  );

  cup_resamp_add64 #(
      .SUBTRACT(1'b0)
  ) u_preamble_base (
      .i_clk(i_clk),
      .i_a  (i_epoch),
      .i_b  ({i_frame_start, 32'd0}),
      .o_sum(preamble_base)
  );

  cup_resamp_add64 #(
      .SUBTRACT(1'b0)
  ) u_preamble (
      .i_clk(i_clk),
      .i_a  (preamble_base),
      .i_b  (delay_ahead),
      .o_sum(o_preamble_t)
  );

  // VALID
  // The frame start holds for the epoch of a re-anchor that nothing spoiled
  // before its division finished. The output rises once that frame start
  // has passed the lead, the extension and both adders.
  logic anchor_current_r;
  logic start_valid_r;
  logic delay_valid_r[1:VALID_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchor_current_r <= 1'b0;
      start_valid_r    <= 1'b0;
    end else begin
      if (i_spoiled) begin
        anchor_current_r <= 1'b0;
      end else if (i_anchor) begin
        anchor_current_r <= 1'b1;
      end
      if (i_spoiled || i_anchor) begin
        start_valid_r <= 1'b0;
      end else if (i_anchor_done) begin
        start_valid_r <= anchor_current_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= VALID_DELAY; stage++) begin
        delay_valid_r[stage] <= 1'b0;
      end
    end else begin
      delay_valid_r[1] <= start_valid_r;
      for (int stage = 2; stage <= VALID_DELAY; stage++) begin
        delay_valid_r[stage] <= delay_valid_r[stage-1] && start_valid_r;
      end
    end
  end

  assign o_valid = delay_valid_r[VALID_DELAY] && start_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The slope stays zero until the second checkpoint
  a_slope_after_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !span_primed_r |-> slope_r == '0);
  a_checkpoint_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) span_done_r |-> span_count_r == 1);
`endif

endmodule
