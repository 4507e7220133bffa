// Wiener interpolation over the comb stream, common phase and scale to the symbol.
module cup_chest_fir
  import cup_pkg::*;
  import cup_chest_pkg::*;
  import cup_chest_tables_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,        // pass start: output front back to a = 0
    input  logic                       i_set,
    input  logic signed [  TRIG_W-1:0] i_cos,
    input  logic signed [  TRIG_W-1:0] i_sin,
    input  logic signed [         4:0] i_diff,         // symbol exponent minus comb exponent
    input  logic                       i_shift,        // a new comb value in entry order
    input  logic        [        31:0] i_shift_value,
    input  logic                       i_bin,          // one output bin, in increasing a
    input  logic                       i_coef_we,
    input  logic        [         9:0] i_coef_addr,
    input  logic        [        15:0] i_coef_wdata,
    output logic                       o_valid,
    output cplx16_t                    o_h,
    output logic        [ACTIVE_W-1:0] o_a
);

  localparam int unsigned BASE_W = $clog2(SR_DEPTH);
  localparam int unsigned STAGES = 11;

  logic [STAGES-1:0] valid_r;
  logic [ACTIVE_W-1:0] a_pipe_r[STAGES];

  // COMB WINDOW STORE
  logic [SR_DEPTH-1:0][31:0] sr_r;

  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      sr_r <= {sr_r[SR_DEPTH-2:0], i_shift_value};
    end
  end

  // OUTPUT FRONT
  logic [ACTIVE_W-1:0] a_r;
  logic [COMB_W-1:0] q3_r;
  logic [1:0] r3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      a_r  <= '0;
      q3_r <= '0;
      r3_r <= '0;
    end else if (i_bin) begin
      a_r  <= a_r + 1'b1;
      r3_r <= (r3_r == 2'd2) ? 2'd0 : r3_r + 2'd1;
      q3_r <= (r3_r == 2'd2) ? q3_r + 1'b1 : q3_r;
    end
  end

  // WINDOW PLACEMENT
  // The window is clamped inside its own half of the band, so DC is a band edge.
  logic neg_half;
  logic signed [COMB_W+1:0] start_raw;
  logic signed [COMB_W+1:0] start_lo;
  logic signed [COMB_W+1:0] start_hi;
  logic signed [COMB_W+1:0] start_clamped;
  logic signed [COMB_W+1:0] newest;
  logic signed [COMB_W+1:0] lead;
  logic [BASE_W-1:0] base_r;
  logic [4:0] position_r;

  assign neg_half = a_r < ACTIVE_W'(ACTIVE_HALF);
  assign start_raw = $signed({2'b0, q3_r}) - 13'sd3;
  assign start_lo = neg_half ? 13'sd0 : 13'(COMB_POS_FIRST);
  assign start_hi = neg_half ? 13'(COMB_NEG_LAST - WIENER_TAPS + 1) : 13'(COMB_ENTRIES - WIENER_TAPS);

  always_comb begin
    if (start_raw < start_lo) begin
      start_clamped = start_lo;
    end else if (start_raw > start_hi) begin
      start_clamped = start_hi;
    end else begin
      start_clamped = start_raw;
    end
    newest = $signed({2'b0, q3_r}) + 13'sd8;
    if (newest > 13'(COMB_ENTRIES - 1)) begin
      newest = 13'(COMB_ENTRIES - 1);
    end
    lead = $signed({2'b0, q3_r}) - start_clamped;
  end

  always_ff @(posedge i_clk) begin
    base_r <= BASE_W'(newest - start_clamped);
    position_r <= 5'(lead * 13'sd3 + $signed({11'b0, r3_r}) + 13'sd2);
  end

  // TAPS AND COEFFICIENTS
  logic [WIENER_TAPS-1:0][31:0] taps_r;
  logic [WIENER_TAPS-1:0][31:0] coef_row;

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < WIENER_TAPS; tap++) begin
      taps_r[tap] <= sr_r[base_r-BASE_W'(tap)];
    end
  end

  cup_chest_coef u_coef (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_we      (i_coef_we),
      .i_addr    (i_coef_addr),
      .i_wdata   (i_coef_wdata),
      .i_set     (i_set),
      .i_position(position_r),
      .o_row     (coef_row)
  );

  // PRODUCTS
  logic signed [31:0] prod_rr_r[WIENER_TAPS];
  logic signed [31:0] prod_ii_r[WIENER_TAPS];
  logic signed [31:0] prod_ri_r[WIENER_TAPS];
  logic signed [31:0] prod_ir_r[WIENER_TAPS];

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < WIENER_TAPS; tap++) begin
      prod_rr_r[tap] <= $signed(taps_r[tap][15:0]) * $signed(coef_row[tap][15:0]);
      prod_ii_r[tap] <= $signed(taps_r[tap][31:16]) * $signed(coef_row[tap][31:16]);
      prod_ri_r[tap] <= $signed(taps_r[tap][15:0]) * $signed(coef_row[tap][31:16]);
      prod_ir_r[tap] <= $signed(taps_r[tap][31:16]) * $signed(coef_row[tap][15:0]);
    end
  end

  // ADDER TREE
  logic signed [35:0] tree0_re_r[8];
  logic signed [35:0] tree0_im_r[8];
  logic signed [35:0] tree1_re_r[4];
  logic signed [35:0] tree1_im_r[4];
  logic signed [35:0] tree2_re_r[2];
  logic signed [35:0] tree2_im_r[2];
  logic signed [35:0] sum_re_r;
  logic signed [35:0] sum_im_r;

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < WIENER_TAPS; tap++) begin
      tree0_re_r[tap] <= 36'(prod_rr_r[tap]) - 36'(prod_ii_r[tap]);
      tree0_im_r[tap] <= 36'(prod_ri_r[tap]) + 36'(prod_ir_r[tap]);
    end
    for (int pair = 0; pair < 4; pair++) begin
      tree1_re_r[pair] <= tree0_re_r[2*pair] + tree0_re_r[2*pair+1];
      tree1_im_r[pair] <= tree0_im_r[2*pair] + tree0_im_r[2*pair+1];
    end
    for (int pair = 0; pair < 2; pair++) begin
      tree2_re_r[pair] <= tree1_re_r[2*pair] + tree1_re_r[2*pair+1];
      tree2_im_r[pair] <= tree1_im_r[2*pair] + tree1_im_r[2*pair+1];
    end
    sum_re_r <= tree2_re_r[0] + tree2_re_r[1];
    sum_im_r <= tree2_im_r[0] + tree2_im_r[1];
  end

  // COMMON PHASE
  sample_t h_re_r;
  sample_t h_im_r;
  logic signed [31:0] g_rc_r;
  logic signed [31:0] g_is_r;
  logic signed [31:0] g_rs_r;
  logic signed [31:0] g_ic_r;
  logic signed [47:0] g_re_r;
  logic signed [47:0] g_im_r;

  always_ff @(posedge i_clk) begin
    h_re_r <= round_sat16(48'(sum_re_r), 5'(COEF_FRAC));
    h_im_r <= round_sat16(48'(sum_im_r), 5'(COEF_FRAC));
    g_rc_r <= h_re_r * i_cos;
    g_is_r <= h_im_r * i_sin;
    g_rs_r <= h_re_r * i_sin;
    g_ic_r <= h_im_r * i_cos;
    g_re_r <= 48'(g_rc_r) - 48'(g_is_r);
    g_im_r <= 48'(g_rs_r) + 48'(g_ic_r);
  end

  // SCALE TO THE SYMBOL
  logic [4:0] out_shift;

  assign out_shift = 5'(6'sd14 + 6'(COMB_FRAC) + 6'(i_diff));

  always_ff @(posedge i_clk) begin
    o_h.i <= round_sat16(g_re_r, out_shift);
    o_h.q <= round_sat16(g_im_r, out_shift);
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_bin};
    end
  end

  always_ff @(posedge i_clk) begin
    a_pipe_r[0] <= a_r;
    for (int stage = 1; stage < STAGES; stage++) begin
      a_pipe_r[stage] <= a_pipe_r[stage-1];
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_a = a_pipe_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_window_in_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bin |-> (newest - start_clamped) <= 13'(SR_DEPTH - 1) && (newest - start_clamped) >= 13'(WIENER_TAPS - 1));
  a_position_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> 32'(position_r) < WIENER_POSITIONS);
`endif

endmodule
