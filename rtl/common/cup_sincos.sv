// Pipelined rotation CORDIC that turns a phase into cosine and sine.
module cup_sincos
  import cup_pkg::*;
  import cup_cordic_pkg::*;
#(
    parameter int unsigned STAGES = 18,
    parameter int unsigned XY_W   = 21
) (
    input  logic                         i_clk,
    input  logic    [CORDIC_ANGLE_W-1:0] i_phase,  // turns, 2^-24 units
    output sample_t                      o_cos,    // peak 32,760, STAGES + 2 cycles later
    output sample_t                      o_sin
);

  localparam int unsigned QUADRANT_W = 2;
  localparam int unsigned RESIDUAL_W = CORDIC_ANGLE_W - QUADRANT_W;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [CORDIC_ANGLE_W-1:0] angle_t;

  localparam xy_t START = xy_t'(CORDIC_START);
  localparam xy_t ROUND_HALF = xy_t'(1) <<< (CORDIC_GUARD - 1);

  xy_t     x_r     [STAGES+1];
  xy_t     y_r     [STAGES+1];
  angle_t  z_r     [STAGES+1];
  xy_t     x_round;
  xy_t     y_round;
  sample_t cos_r;
  sample_t sin_r;

  // QUADRANT PRE-ROTATION
  always_ff @(posedge i_clk) begin
    case (i_phase[CORDIC_ANGLE_W-1-:QUADRANT_W])
      2'd0: begin
        x_r[0] <= START;
        y_r[0] <= '0;
      end
      2'd1: begin
        x_r[0] <= '0;
        y_r[0] <= START;
      end
      2'd2: begin
        x_r[0] <= -START;
        y_r[0] <= '0;
      end
      default: begin
        x_r[0] <= '0;
        y_r[0] <= -START;
      end
    endcase
    z_r[0] <= angle_t'({1'b0, i_phase[RESIDUAL_W-1:0]});
  end

  // ROTATION STAGES
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!z_r[stage][CORDIC_ANGLE_W-1]) begin
        x_r[stage+1] <= x_r[stage] - (y_r[stage] >>> stage);
        y_r[stage+1] <= y_r[stage] + (x_r[stage] >>> stage);
        z_r[stage+1] <= z_r[stage] - angle_t'(CORDIC_ATAN[stage]);
      end else begin
        x_r[stage+1] <= x_r[stage] + (y_r[stage] >>> stage);
        y_r[stage+1] <= y_r[stage] - (x_r[stage] >>> stage);
        z_r[stage+1] <= z_r[stage] + angle_t'(CORDIC_ATAN[stage]);
      end
    end
  end

  // ROUND TO SAMPLE WIDTH
  assign x_round = (x_r[STAGES] + ROUND_HALF) >>> CORDIC_GUARD;
  assign y_round = (y_r[STAGES] + ROUND_HALF) >>> CORDIC_GUARD;

  always_ff @(posedge i_clk) begin
    cos_r <= x_round[SAMPLE_W-1:0];
    sin_r <= y_round[SAMPLE_W-1:0];
  end

  assign o_cos = cos_r;
  assign o_sin = sin_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The table holds CORDIC_STAGES_MAX angles, and its start amplitude holds from 16 stages up
  if (STAGES > CORDIC_STAGES_MAX || STAGES < 16) begin : g_stages_check
    $error("cup_sincos takes 16 to %0d stages", CORDIC_STAGES_MAX);
  end

  a_start_on_axis :
  assert property (@(posedge i_clk) !$isunknown(i_phase) |=> (x_r[0] == '0) != (y_r[0] == '0))
  else $error("start vector off the axes");
`endif

endmodule
