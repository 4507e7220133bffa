// Pipelined rotation CORDIC that returns the sine of a phase.
module cup_acq_sine (
    input  logic               i_clk,
    input  logic        [23:0] i_phase,  // cycles, 2^-24 units
    output logic signed [15:0] o_sin     // peak 32,760, SINE_STAGES + 2 cycles later
);

  localparam int unsigned SINE_STAGES = 16;
  localparam int unsigned XY_W = 22;
  localparam int unsigned FRAC = 4;
  localparam int unsigned Z_W = 24;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic signed [Z_W-1:0] z_t;

  // atan(2^-i) in 2^-24 cycles
  localparam logic [SINE_STAGES-1:0][Z_W-1:0] ATAN = {
    24'd81,
    24'd163,
    24'd326,
    24'd652,
    24'd1304,
    24'd2608,
    24'd5215,
    24'd10430,
    24'd20860,
    24'd41718,
    24'd83416,
    24'd166669,
    24'd332050,
    24'd654136,
    24'd1238021,
    24'd2097152
  };

  // 32,760 / K with four fraction bits, K the gain of the 16 rotations
  localparam xy_t START = xy_t'(318298);

  xy_t x_r[SINE_STAGES+1];
  xy_t y_r[SINE_STAGES+1];
  z_t z_r[SINE_STAGES+1];
  xy_t y_round;

  // QUADRANT
  always_ff @(posedge i_clk) begin
    case (i_phase[23:22])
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
    z_r[0] <= z_t'({2'b00, i_phase[21:0]});
  end

  // MICRO-ROTATIONS
  for (genvar stage = 0; stage < SINE_STAGES; stage++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!z_r[stage][Z_W-1]) begin
        x_r[stage+1] <= x_r[stage] - (y_r[stage] >>> stage);
        y_r[stage+1] <= y_r[stage] + (x_r[stage] >>> stage);
        z_r[stage+1] <= z_r[stage] - z_t'(ATAN[stage]);
      end else begin
        x_r[stage+1] <= x_r[stage] + (y_r[stage] >>> stage);
        y_r[stage+1] <= y_r[stage] - (x_r[stage] >>> stage);
        z_r[stage+1] <= z_r[stage] + z_t'(ATAN[stage]);
      end
    end
  end

  assign y_round = y_r[SINE_STAGES] + xy_t'(1 << (FRAC - 1));

  always_ff @(posedge i_clk) begin
    o_sin <= 16'(y_round >>> FRAC);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_on_axis :
  assert property (@(posedge i_clk) !$isunknown(i_phase) |=> (x_r[0] == '0) != (y_r[0] == '0))
  else $error("cup_acq_sine: start vector off the axes");
`endif

endmodule
