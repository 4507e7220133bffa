// Unrolled CORDIC, vectoring or rotation, one result per cycle.
module cup_chest_cordic
  import cup_chest_tables_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter bit VECTORING = 1'b0,
    parameter int unsigned OUT_W = DATA_W + 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [ DATA_W-1:0] i_x,
    input  logic signed [ DATA_W-1:0] i_y,
    input  logic signed [ANGLE_W-1:0] i_z,      // 2^-24 cycles
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_x,
    output logic signed [  OUT_W-1:0] o_y,
    output logic signed [ANGLE_W-1:0] o_z
);

  localparam int unsigned W = OUT_W;
  localparam logic signed [ANGLE_W-1:0] HALF_TURN = {1'b1, {(ANGLE_W - 1) {1'b0}}};
  localparam logic signed [ANGLE_W-1:0] QUARTER_TURN = {2'b01, {(ANGLE_W - 2) {1'b0}}};

  logic [CORDIC_STAGES:0] valid_r;
  logic signed [W-1:0] x_r[CORDIC_STAGES+1];
  logic signed [W-1:0] y_r[CORDIC_STAGES+1];
  logic signed [ANGLE_W-1:0] z_r[CORDIC_STAGES+1];

  // PRE-ROTATION
  // A half turn brings the vector or the residual angle into the right half plane.
  logic flip;
  logic signed [W-1:0] x_in;
  logic signed [W-1:0] y_in;

  assign x_in = W'(i_x);
  assign y_in = W'(i_y);

  if (VECTORING) begin : g_vec_flip
    assign flip = i_x < 0;
  end else begin : g_rot_flip
    assign flip = (i_z >= QUARTER_TURN) || (i_z < -QUARTER_TURN);
  end

  always_ff @(posedge i_clk) begin
    x_r[0] <= flip ? -x_in : x_in;
    y_r[0] <= flip ? -y_in : y_in;
    if (VECTORING) begin
      z_r[0] <= flip ? HALF_TURN : '0;
    end else begin
      z_r[0] <= flip ? i_z + HALF_TURN : i_z;
    end
  end

  // MICRO-ROTATIONS
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_stage
    logic ccw;
    logic signed [ANGLE_W-1:0] step;
    logic signed [W-1:0] x_shift;
    logic signed [W-1:0] y_shift;

    assign step = $signed(ATAN[stage]);
    assign x_shift = x_r[stage] >>> stage;
    assign y_shift = y_r[stage] >>> stage;
    if (VECTORING) begin : g_vec
      assign ccw = y_r[stage] < 0;
    end else begin : g_rot
      assign ccw = z_r[stage] >= 0;
    end

    always_ff @(posedge i_clk) begin
      if (ccw) begin
        x_r[stage+1] <= x_r[stage] - y_shift;
        y_r[stage+1] <= y_r[stage] + x_shift;
        z_r[stage+1] <= z_r[stage] - step;
      end else begin
        x_r[stage+1] <= x_r[stage] + y_shift;
        y_r[stage+1] <= y_r[stage] - x_shift;
        z_r[stage+1] <= z_r[stage] + step;
      end
    end
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CORDIC_STAGES-1:0], i_valid};
    end
  end

  assign o_valid = valid_r[CORDIC_STAGES];
  assign o_x = x_r[CORDIC_STAGES];
  assign o_y = y_r[CORDIC_STAGES];
  assign o_z = z_r[CORDIC_STAGES];

endmodule
