// Pipelined vectoring CORDIC that returns the angle of a complex value.
module cup_acq_cordic
  import cup_acq_pkg::*;
(
    input  logic                      i_clk,
    input  logic signed [       15:0] i_re,
    input  logic signed [       15:0] i_im,
    output logic signed [ANGLE_W-1:0] o_angle  // 3 * 2^-24 cycles, CORDIC_STAGES + 2 cycles later
);

  typedef logic signed [CORDIC_XY_W-1:0] xy_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;

  xy_t    x_r[CORDIC_STAGES+1];
  xy_t    y_r[CORDIC_STAGES+1];
  angle_t z_r[CORDIC_STAGES+1];
  xy_t    re_wide;
  xy_t    im_wide;

  assign re_wide = xy_t'(i_re) <<< CORDIC_FRAC;
  assign im_wide = xy_t'(i_im) <<< CORDIC_FRAC;

  // HALF-TURN PRE-ROTATION
  always_ff @(posedge i_clk) begin
    if (i_re < 0) begin
      x_r[0] <= -re_wide;
      y_r[0] <= -im_wide;
      z_r[0] <= (i_im < 0) ? -HALF_TURN : HALF_TURN;
    end else begin
      x_r[0] <= re_wide;
      y_r[0] <= im_wide;
      z_r[0] <= '0;
    end
  end

  // MICRO-ROTATIONS
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!y_r[stage][CORDIC_XY_W-1]) begin
        x_r[stage+1] <= x_r[stage] + (y_r[stage] >>> stage);
        y_r[stage+1] <= y_r[stage] - (x_r[stage] >>> stage);
        z_r[stage+1] <= z_r[stage] + angle_t'(CORDIC_ATAN[stage]);
      end else begin
        x_r[stage+1] <= x_r[stage] - (y_r[stage] >>> stage);
        y_r[stage+1] <= y_r[stage] + (x_r[stage] >>> stage);
        z_r[stage+1] <= z_r[stage] - angle_t'(CORDIC_ATAN[stage]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_angle <= z_r[CORDIC_STAGES];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_right_half_plane :
  assert property (@(posedge i_clk) !$isunknown({i_re, i_im}) |=> !x_r[0][CORDIC_XY_W-1])
  else $error("cup_acq_cordic: pre-rotation left the vector in the left half-plane");
`endif

endmodule
