// Unrolled CORDIC, vectoring or rotation, one result per cycle.
module cup_chest_cordic
  import cup_chest_tables_pkg::*;
  import cup_cordic_pkg::*;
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
  localparam int unsigned ADD_MAX_W = 32;
  localparam bit SPLIT = W > ADD_MAX_W;
  localparam int unsigned LOW_W = W / 2;
  localparam int unsigned HIGH_W = W - LOW_W;
  localparam int unsigned LATENCY = SPLIT ? 2 * CORDIC_STAGES : CORDIC_STAGES;
  localparam logic signed [ANGLE_W-1:0] HALF_TURN = {1'b1, {(ANGLE_W - 1) {1'b0}}};
  localparam logic signed [ANGLE_W-1:0] QUARTER_TURN = {2'b01, {(ANGLE_W - 2) {1'b0}}};

  logic [LATENCY:0] valid_r;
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
  // Above ADD_MAX_W bits each micro-rotation takes two stages. The first adds
  // the low halves and keeps the carry, the second adds the high halves, so no
  // stage holds a carry chain longer than half the width.
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_stage
    logic ccw;
    logic signed [ANGLE_W-1:0] step;
    logic signed [W-1:0] x_shift;
    logic signed [W-1:0] y_shift;

    assign step = $signed(CORDIC_ATAN[stage]);
    assign x_shift = x_r[stage] >>> stage;
    assign y_shift = y_r[stage] >>> stage;
    if (VECTORING) begin : g_vec
      assign ccw = y_r[stage] < 0;
    end else begin : g_rot
      assign ccw = z_r[stage] >= 0;
    end

    if (SPLIT) begin : g_split
      // A subtraction adds the complement and a carry into the low half
      logic [W-1:0] x_addend;
      logic [W-1:0] y_addend;
      logic [LOW_W:0] x_low;
      logic [LOW_W:0] y_low;
      logic [LOW_W-1:0] x_low_r;
      logic [LOW_W-1:0] y_low_r;
      logic x_carry_r;
      logic y_carry_r;
      logic [HIGH_W-1:0] x_high_r;
      logic [HIGH_W-1:0] y_high_r;
      logic [HIGH_W-1:0] x_addend_high_r;
      logic [HIGH_W-1:0] y_addend_high_r;
      logic signed [ANGLE_W-1:0] z_half_r;

      assign x_addend = ccw ? ~y_shift : y_shift;
      assign y_addend = ccw ? x_shift : ~x_shift;
      assign x_low = {1'b0, x_r[stage][LOW_W-1:0]} + {1'b0, x_addend[LOW_W-1:0]} +
          (LOW_W + 1)'(ccw);
      assign y_low = {1'b0, y_r[stage][LOW_W-1:0]} + {1'b0, y_addend[LOW_W-1:0]} +
          (LOW_W + 1)'(!ccw);

      always_ff @(posedge i_clk) begin
        x_low_r         <= x_low[LOW_W-1:0];
        y_low_r         <= y_low[LOW_W-1:0];
        x_carry_r       <= x_low[LOW_W];
        y_carry_r       <= y_low[LOW_W];
        x_high_r        <= x_r[stage][W-1:LOW_W];
        y_high_r        <= y_r[stage][W-1:LOW_W];
        x_addend_high_r <= x_addend[W-1:LOW_W];
        y_addend_high_r <= y_addend[W-1:LOW_W];
        z_half_r        <= ccw ? z_r[stage] - step : z_r[stage] + step;
      end

      always_ff @(posedge i_clk) begin
        x_r[stage+1] <= {x_high_r + x_addend_high_r + HIGH_W'(x_carry_r), x_low_r};
        y_r[stage+1] <= {y_high_r + y_addend_high_r + HIGH_W'(y_carry_r), y_low_r};
        z_r[stage+1] <= z_half_r;
      end
    end else begin : g_whole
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
  end

  // VALID PIPE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-1:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY];
  assign o_x = x_r[CORDIC_STAGES];
  assign o_y = y_r[CORDIC_STAGES];
  assign o_z = z_r[CORDIC_STAGES];

endmodule
