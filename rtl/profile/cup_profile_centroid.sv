// Power sums of the first path's neighbourhood for its centroid.
module cup_profile_centroid
  import cup_pkg::*;
  import cup_profile_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic                          i_valid,   // one tap, its value and offset below
    input  acc_t                          i_value,
    input  acc_t                          i_floor,
    input  logic signed [            3:0] i_offset,  // tap minus path tap, -4..4
    input  logic        [CUT_SHIFT_W-1:0] i_shift,
    output logic                          o_busy,
    output logic        [           31:0] o_sum,     // sum of q
    output logic signed [           31:0] o_moment   // sum of offset * q
);

  localparam int unsigned SUM_W = 32;
  localparam logic [SUM_W-1:0] SUM_LIMIT = 9 << CENTROID_W;

  // q = max(A - f, 0), low lane then high lane
  logic [LANE_W:0] low_r;
  logic [ACC_W-1:LANE_W] value_high_r;
  logic high_valid_r;
  logic signed [ACC_W:0] q_r;
  logic cut_pending_r;
  logic [CENTROID_W-1:0] cut_r;
  logic cut_valid_r;
  logic signed [3:0] offset_r[3];
  logic [CENTROID_W+2:0] moment_r;
  logic moment_negative_r;
  logic moment_valid_r;
  logic signed [SUM_W-1:0] signed_moment_r;
  logic signed_valid_r;
  logic [SUM_W-1:0] sum_r;
  logic signed [SUM_W-1:0] total_moment_r;
  logic [ACC_W-1:0] shifted;
  logic signed [3:0] offset_magnitude;

  assign shifted = ACC_W'(q_r) >> i_shift;
  assign offset_magnitude = (offset_r[2] < 0) ? -offset_r[2] : offset_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      high_valid_r <= 1'b0;
      cut_pending_r <= 1'b0;
      cut_valid_r <= 1'b0;
      moment_valid_r <= 1'b0;
      signed_valid_r <= 1'b0;
      sum_r <= '0;
      total_moment_r <= '0;
    end else begin
      high_valid_r   <= i_valid;
      cut_pending_r  <= high_valid_r;
      cut_valid_r    <= cut_pending_r;
      moment_valid_r <= cut_valid_r;
      signed_valid_r <= moment_valid_r;

      if (i_valid) begin
        low_r <= {1'b0, i_value[LANE_W-1:0]} - {1'b0, i_floor[LANE_W-1:0]};
        value_high_r <= i_value[ACC_W-1:LANE_W];
        offset_r[0] <= i_offset;
      end

      if (high_valid_r) begin
        q_r <= {
          {1'b0, value_high_r} - {1'b0, i_floor[ACC_W-1:LANE_W]} - (LANE_W + 1)'(low_r[LANE_W]),
          low_r[LANE_W-1:0]
        };
        offset_r[1] <= offset_r[0];
      end

      // cut to CENTROID_W significant bits of A_max - f
      if (cut_pending_r) begin
        if (q_r < 0) begin
          cut_r <= '0;
        end else if (shifted >= ACC_W'(1 << CENTROID_W)) begin
          cut_r <= '1;
        end else begin
          cut_r <= CENTROID_W'(shifted);
        end
        offset_r[2] <= offset_r[1];
      end

      if (cut_valid_r) begin
        case (offset_magnitude)
          4'd1: moment_r <= (CENTROID_W + 3)'(cut_r);
          4'd2: moment_r <= (CENTROID_W + 3)'(cut_r) << 1;
          4'd3: moment_r <= ((CENTROID_W + 3)'(cut_r) << 1) + (CENTROID_W + 3)'(cut_r);
          4'd4: moment_r <= (CENTROID_W + 3)'(cut_r) << 2;
          default: moment_r <= '0;
        endcase
        moment_negative_r <= offset_r[2] < 0;
        sum_r <= sum_r + SUM_W'(cut_r);
      end

      // sign first, so the sum is a plain add
      if (moment_valid_r) begin
        signed_moment_r <= moment_negative_r ? -SUM_W'(moment_r) : SUM_W'(moment_r);
      end

      if (signed_valid_r) begin
        total_moment_r <= total_moment_r + signed_moment_r;
      end
    end
  end

  assign o_busy = high_valid_r || cut_pending_r || cut_valid_r || moment_valid_r || signed_valid_r;
  assign o_sum = sum_r;
  assign o_moment = total_moment_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_offset >= -4 && i_offset <= 4);
  a_sum_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> sum_r < SUM_LIMIT);
`endif

endmodule
