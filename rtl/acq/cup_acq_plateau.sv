// Gate on candidate arrivals around the prediction and keep the strongest autocorrelation point.
module cup_acq_plateau
  import cup_pkg::*;
  import cup_acq_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic                    i_primed,
    input  logic signed [ACC_W-1:0] i_p_re,
    input  logic signed [ACC_W-1:0] i_p_im,
    input  logic signed [ACC_W-1:0] i_energy,
    input  tstamp_t                 i_t,
    input  tstamp_t                 i_gate_t,       // predicted arrival plus 4,095 samples
    input  logic        [     10:0] i_window,       // W, at most 1,000
    input  logic                    i_enable,       // attempt in its gate phase
    input  logic                    i_clear,        // forget the last attempt
    output logic                    o_done,         // pulse: first sample past the gate
    output logic                    o_found,        // a primed sample fell in the gate
    output logic signed [     15:0] o_best_re,      // P at the best point, normalized
    output logic signed [     15:0] o_best_im,
    output logic        [     15:0] o_best_energy,  // 2R at the best point, same scale
    output logic        [     31:0] o_best_mag2,    // |P|^2 in that scale
    output logic signed [     15:0] o_best_offset   // candidate arrival minus prediction
);

  typedef logic signed [ACC_W-1:0] acc_t;

  // GATE DIFFERENCE, LOW WORD
  // The energy sum is at least twice |P|, so one shift that brings it below
  // 2^16 brings both parts of P below 2^15.
  logic        s1_valid_r;
  logic        s1_primed_r;
  acc_t        s1_re_r;
  acc_t        s1_im_r;
  acc_t        s1_energy_r;
  logic [ 5:0] s1_shift_r;
  logic [31:0] s1_diff_lo_r;
  logic        s1_borrow_r;
  logic [31:0] s1_t_hi_r;
  logic [32:0] diff_lo;
  logic [ 6:0] energy_lead;

  assign diff_lo     = {1'b0, i_t[31:0]} - {1'b0, i_gate_t[31:0]};
  assign energy_lead = lead_one(64'(i_energy));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_primed_r  <= i_primed;
      s1_re_r      <= i_p_re;
      s1_im_r      <= i_p_im;
      s1_energy_r  <= i_energy;
      s1_shift_r   <= (energy_lead > 7'd15) ? 6'(energy_lead - 7'd15) : '0;
      s1_diff_lo_r <= diff_lo[31:0];
      s1_borrow_r  <= diff_lo[32];
      s1_t_hi_r    <= i_t[63:32];
    end
  end

  // GATE DIFFERENCE, HIGH WORD, AND NORMALIZATION
  logic               s2_valid_r;
  logic               s2_primed_r;
  logic signed [15:0] s2_re_r;
  logic signed [15:0] s2_im_r;
  logic        [15:0] s2_energy_r;
  logic        [ 5:0] s2_shift_r;
  logic        [31:0] s2_diff_lo_r;
  logic        [31:0] s2_diff_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_primed_r  <= s1_primed_r;
      s2_re_r      <= 16'(s1_re_r >>> s1_shift_r);
      s2_im_r      <= 16'(s1_im_r >>> s1_shift_r);
      s2_energy_r  <= 16'(s1_energy_r >>> s1_shift_r);
      s2_shift_r   <= s1_shift_r;
      s2_diff_lo_r <= s1_diff_lo_r;
      s2_diff_hi_r <= s1_t_hi_r - i_gate_t[63:32] - 32'(s1_borrow_r);
    end
  end

  // GATE TEST AND SQUARES
  logic               s3_valid_r;
  logic               s3_primed_r;
  logic               s3_in_gate_r;
  logic               s3_past_r;
  logic signed [15:0] s3_re_r;
  logic signed [15:0] s3_im_r;
  logic        [15:0] s3_energy_r;
  logic        [ 5:0] s3_shift_r;
  logic signed [15:0] s3_offset_r;
  logic signed [31:0] s3_re2_r;
  logic signed [31:0] s3_im2_r;
  logic        [31:0] window_t;
  logic               diff_zero_hi;
  logic               diff_ones_hi;

  assign window_t     = {5'd0, i_window, 16'd0};
  assign diff_zero_hi = s2_diff_hi_r == '0;
  assign diff_ones_hi = s2_diff_hi_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_primed_r <= s2_primed_r;
      s3_in_gate_r <= (diff_zero_hi && s2_diff_lo_r <= window_t) ||
                      (diff_ones_hi && window_t != '0 && s2_diff_lo_r >= (32'd0 - window_t));
      s3_past_r <= !s2_diff_hi_r[31] && !(diff_zero_hi && s2_diff_lo_r <= window_t);
      s3_re_r <= s2_re_r;
      s3_im_r <= s2_im_r;
      s3_energy_r <= s2_energy_r;
      s3_shift_r <= s2_shift_r;
      s3_offset_r <= s2_diff_lo_r[31:16];
      s3_re2_r <= s2_re_r * s2_re_r;
      s3_im2_r <= s2_im_r * s2_im_r;
    end
  end

  // MAGNITUDE
  logic               s4_valid_r;
  logic               s4_primed_r;
  logic               s4_in_gate_r;
  logic               s4_past_r;
  logic signed [15:0] s4_re_r;
  logic signed [15:0] s4_im_r;
  logic        [15:0] s4_energy_r;
  logic        [ 5:0] s4_shift_r;
  logic signed [15:0] s4_offset_r;
  logic        [31:0] s4_mag2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_primed_r  <= s3_primed_r;
      s4_in_gate_r <= s3_in_gate_r;
      s4_past_r    <= s3_past_r;
      s4_re_r      <= s3_re_r;
      s4_im_r      <= s3_im_r;
      s4_energy_r  <= s3_energy_r;
      s4_shift_r   <= s3_shift_r;
      s4_offset_r  <= s3_offset_r;
      s4_mag2_r    <= s3_re2_r + s3_im2_r;
    end
  end

  // KEY EXPONENT
  // The key orders points by |P|^2 = |P'|^2 * 4^shift as a float with a
  // 16-bit mantissa, which a single compare can rank.
  logic               s5_valid_r;
  logic               s5_primed_r;
  logic               s5_in_gate_r;
  logic               s5_past_r;
  logic signed [15:0] s5_re_r;
  logic signed [15:0] s5_im_r;
  logic        [15:0] s5_energy_r;
  logic signed [15:0] s5_offset_r;
  logic        [31:0] s5_mag2_r;
  logic        [ 4:0] s5_lead_r;
  logic        [ 6:0] s5_exponent_r;
  logic        [ 6:0] mag2_lead;

  assign mag2_lead = lead_one(64'(s4_mag2_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_primed_r   <= s4_primed_r;
      s5_in_gate_r  <= s4_in_gate_r;
      s5_past_r     <= s4_past_r;
      s5_re_r       <= s4_re_r;
      s5_im_r       <= s4_im_r;
      s5_energy_r   <= s4_energy_r;
      s5_offset_r   <= s4_offset_r;
      s5_mag2_r     <= s4_mag2_r;
      s5_lead_r     <= mag2_lead[4:0];
      s5_exponent_r <= (s4_mag2_r == '0) ? '0 : {s4_shift_r, 1'b0} + mag2_lead + 7'd1;
    end
  end

  // KEY MANTISSA
  logic                    s6_valid_r;
  logic                    s6_primed_r;
  logic                    s6_in_gate_r;
  logic                    s6_past_r;
  logic signed [     15:0] s6_re_r;
  logic signed [     15:0] s6_im_r;
  logic        [     15:0] s6_energy_r;
  logic signed [     15:0] s6_offset_r;
  logic        [     31:0] s6_mag2_r;
  logic        [KEY_W-1:0] s6_key_r;
  logic        [     15:0] mag2_mantissa;

  assign mag2_mantissa = 16'({s5_mag2_r, 15'd0} >> s5_lead_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      s6_primed_r  <= s5_primed_r;
      s6_in_gate_r <= s5_in_gate_r;
      s6_past_r    <= s5_past_r;
      s6_re_r      <= s5_re_r;
      s6_im_r      <= s5_im_r;
      s6_energy_r  <= s5_energy_r;
      s6_offset_r  <= s5_offset_r;
      s6_mag2_r    <= s5_mag2_r;
      s6_key_r     <= {s5_exponent_r, mag2_mantissa};
    end
  end

  // BEST POINT
  logic             candidate;
  logic [KEY_W-1:0] best_key_r;
  logic             done_r;

  assign candidate = s6_valid_r && s6_primed_r && s6_in_gate_r && i_enable && !done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_found    <= 1'b0;
      best_key_r <= '0;
      done_r     <= 1'b0;
      o_done     <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (i_clear) begin
        o_found    <= 1'b0;
        best_key_r <= '0;
        done_r     <= 1'b0;
      end else if (candidate && (!o_found || s6_key_r > best_key_r)) begin
        o_found    <= 1'b1;
        best_key_r <= s6_key_r;
      end else if (s6_valid_r && s6_past_r && i_enable && !done_r) begin
        done_r <= 1'b1;
        o_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_clear && candidate && (!o_found || s6_key_r > best_key_r)) begin
      o_best_re     <= s6_re_r;
      o_best_im     <= s6_im_r;
      o_best_energy <= s6_energy_r;
      o_best_mag2   <= s6_mag2_r;
      o_best_offset <= s6_offset_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |->
                   ((s1_energy_r >> s1_shift_r) >> 16) == '0)
  else $error("cup_acq_plateau: energy not normalized below 2^16");

  a_gate_or_past :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_valid_r |-> !(s6_in_gate_r && s6_past_r))
  else $error("cup_acq_plateau: sample both in and past the gate");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("cup_acq_plateau: gate closed twice");
`endif

endmodule
