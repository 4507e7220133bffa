// Frame arrival from the two groups: the line through their points or the rate-state fallback.
module cup_profile_arrival
  import cup_pkg::*;
  import cup_profile_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  logic        [   GROUPS-1:0]       i_empty,              // no profile in the group
    input  logic        [BACKOFF_W-1:0]       i_backoff,
    // group evaluation
    output logic                              o_eval_start,
    output logic                              o_eval_group,
    input  logic                              i_eval_done,
    input  logic                              i_eval_found,
    input  logic                              i_eval_outside,
    input  logic signed [         31:0]       i_eval_path,          // d_g, Q16.16
    input  logic signed [         31:0]       i_eval_last,
    input  logic        [         31:0]       i_eval_kept,
    // multiplier and divider lent to the evaluation
    input  logic                              i_eval_mul_start,
    input  logic        [         63:0]       i_eval_mul_value,
    input  logic        [         15:0]       i_eval_mul_factor,
    input  logic                              i_eval_div_start,
    input  logic        [         63:0]       i_eval_div_dividend,
    input  logic        [         30:0]       i_eval_div_divisor,
    output logic                              o_mul_done,
    output logic        [         79:0]       o_mul_product,
    output logic                              o_div_done,
    output logic        [         63:0]       o_div_quotient,
    // loop-term sums
    input  logic                              i_corr_ready,
    input  logic        [   GROUPS-1:0][30:0] i_sum_w,
    input  logic        [   GROUPS-1:0][63:0] i_sum_u,
    input  logic        [   GROUPS-1:0][63:0] i_sum_c,
    input  logic        [   GROUPS-1:0][31:0] i_sum_n,
    input  logic        [         30:0]       i_late_weight,
    input  logic        [         30:0]       i_frame_weight,
    // result
    output logic                              o_busy,
    output logic                              o_done,
    output logic                              o_found,
    output logic                              o_outside,
    output logic signed [         31:0]       o_first_path,         // o
    output logic signed [         31:0]       o_mean_path,          // d_m
    output logic signed [         31:0]       o_last_tap,
    output logic        [         31:0]       o_kept_power,
    output logic signed [         31:0]       o_offset              // o - B
);

  localparam int unsigned MEAN_W = 24;  // m_g, Q8.16 updates
  localparam int unsigned SPREAD_W = 24;  // |y_late - y_early|, saturated Q8.16
  localparam logic signed [31:0] LINE_LEAST = LINE_UPDATES <<< 16;
  localparam logic [15:0] RATIO_LIMIT = 16'hFFFF;

  typedef enum logic [2:0] {
    OP_U,
    OP_C,
    OP_N,
    OP_LINE,
    OP_RATIO
  } op_e;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_EVAL,
    ST_EVAL_WAIT,
    ST_CORR_WAIT,
    ST_DIV,
    ST_DIV_WAIT,
    ST_GROUP_SUM,
    ST_NEXT,
    ST_LINE_DIFF,
    ST_LINE_MAGNITUDE,
    ST_LINE_LOW,
    ST_LINE_HIGH,
    ST_LINE_ADD,
    ST_LINE_SIGN,
    ST_LINE_POINT,
    ST_MEAN_RATIO,
    ST_MEAN_MUL,
    ST_MEAN_ROUND,
    ST_MEAN_SIGN,
    ST_MEAN_POINT,
    ST_OFFSET,
    ST_FINISH
  } state_e;

  state_e state_r;

  // SHARED ARITHMETIC
  logic lent;  // the evaluation holds the pair
  logic own_mul_start;
  logic [63:0] own_mul_value;
  logic [15:0] own_mul_factor;
  logic own_div_start;
  logic [63:0] own_div_dividend;
  logic [30:0] own_div_divisor;
  logic mul_start;
  logic [63:0] mul_value;
  logic [15:0] mul_factor;
  logic mul_done;
  logic [79:0] mul_product;
  logic div_start;
  logic [63:0] div_dividend;
  logic [30:0] div_divisor;
  logic div_done;
  logic [63:0] div_quotient;

  cup_profile_smul #(
      .LIMBS(4)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_start),
      .i_value  (mul_value),
      .i_factor (mul_factor),
      .o_done   (mul_done),
      .o_product(mul_product)
  );

  cup_div #(
      .DIVIDEND_W(64),
      .DIVISOR_W (31)
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_abort   (1'b0),
      .i_start   (div_start),
      .i_dividend(div_dividend),
      .i_divisor (div_divisor),
      .o_done    (div_done),
      .o_quotient(div_quotient)
  );

  // The evaluation is only ever running while the sequence waits for its
  // result, so that state alone hands it the pair.
  assign lent = state_r == ST_EVAL_WAIT;
  assign mul_start = lent ? i_eval_mul_start : own_mul_start;
  assign mul_value = lent ? i_eval_mul_value : own_mul_value;
  assign mul_factor = lent ? i_eval_mul_factor : own_mul_factor;
  assign div_start = lent ? i_eval_div_start : own_div_start;
  assign div_dividend = lent ? i_eval_div_dividend : own_div_dividend;
  assign div_divisor = lent ? i_eval_div_divisor : own_div_divisor;

  assign o_mul_done = mul_done;
  assign o_mul_product = mul_product;
  assign o_div_done = div_done;
  assign o_div_quotient = div_quotient;

  // GROUP RESULTS
  logic group_r;
  op_e op_r;
  logic entry_r;  // first cycle of a state that starts a multiply
  logic [GROUPS-1:0] found_r;
  logic [GROUPS-1:0] outside_r;
  logic signed [GROUPS-1:0][31:0] path_r;  // d_g
  logic signed [GROUPS-1:0][31:0] last_r;
  logic [GROUPS-1:0][31:0] kept_r;
  logic signed [GROUPS-1:0][31:0] line_point_r;  // y_g
  logic [GROUPS-1:0][MEAN_W-1:0] mean_updates_r;  // m_g
  logic signed [31:0] quotient_r;  // mean u or c of the group, Q16.16
  logic signed [31:0] group_path_r;  // d_g of the group in the divider

  // LINE AND MEAN PATH
  logic line_r;
  logic spread_negative_r;
  logic [SPREAD_W-1:0] spread_r;
  logic [31:0] span_r;  // m_late - m_early
  logic [47:0] low_product_r;
  logic [31:0] high_product_r;
  logic [31:0] line_sum_r;
  logic [15:0] ratio_r;
  logic path_negative_r;
  logic [31:0] path_spread_r;
  logic [31:0] path_step_r;
  logic step_round_r;
  logic signed [32:0] line_spread_r;
  logic signed [32:0] path_spread_diff_r;
  logic signed [31:0] first_path_r;
  logic signed [31:0] mean_path_r;
  logic signed [31:0] offset_r;
  logic [32:0] kept_sum;
  logic signed [32:0] line_spread;
  logic signed [32:0] path_spread;
  logic signed [31:0] updates_span;
  logic both_found;

  // |x| of a difference, saturated to the spread width
  function automatic logic [SPREAD_W-1:0] saturated_magnitude(logic signed [32:0] value);
    logic [32:0] magnitude;
    magnitude = (value < 0) ? -value : value;
    return (magnitude[32:SPREAD_W] != '0) ? '1 : magnitude[SPREAD_W-1:0];
  endfunction

  assign both_found = found_r[0] && found_r[1];
  assign line_spread = 33'(line_point_r[1]) - 33'(line_point_r[0]);
  assign path_spread = 33'(path_r[1]) - 33'(path_r[0]);
  assign updates_span = 32'(mean_updates_r[1]) - 32'(mean_updates_r[0]);
  assign kept_sum = 33'(found_r[0] ? kept_r[0] : '0) + 33'(found_r[1] ? kept_r[1] : '0);

  // DIVIDER AND MULTIPLIER OPERANDS
  always_comb begin
    own_div_dividend = '0;
    own_div_divisor  = 31'd1;
    case (op_r)
      OP_U: begin
        own_div_dividend = i_sum_u[group_r];
        own_div_divisor  = i_sum_w[group_r];
      end
      OP_C: begin
        own_div_dividend = i_sum_c[group_r];
        own_div_divisor  = i_sum_w[group_r];
      end
      OP_N: begin
        own_div_dividend = 64'({i_sum_n[group_r], 16'b0});
        own_div_divisor  = i_sum_w[group_r];
      end
      OP_LINE: begin
        own_div_dividend = {16'b0, line_sum_r, low_product_r[15:0]};
        own_div_divisor  = span_r[30:0];
      end
      default: begin
        own_div_dividend = {17'b0, i_late_weight, 16'b0};
        own_div_divisor  = i_frame_weight;
      end
    endcase
  end

  assign own_div_start = state_r == ST_DIV;

  always_comb begin
    own_mul_start  = 1'b0;
    own_mul_value  = 64'(spread_r);
    own_mul_factor = mean_updates_r[0][15:0];
    case (state_r)
      ST_LINE_LOW: begin
        own_mul_start = entry_r && line_r;
      end
      ST_LINE_HIGH: begin
        own_mul_start  = entry_r;
        own_mul_factor = 16'(mean_updates_r[0][MEAN_W-1:16]);
      end
      ST_MEAN_MUL: begin
        own_mul_start  = entry_r;
        own_mul_value  = 64'(path_spread_r);
        own_mul_factor = ratio_r;
      end
      default: begin
      end
    endcase
  end

  // SEQUENCE
  assign o_eval_start = state_r == ST_EVAL && !i_empty[group_r];
  assign o_eval_group = group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      o_done <= 1'b0;
      group_r <= 1'b0;
      op_r <= OP_U;
      entry_r <= 1'b0;
      found_r <= '0;
      outside_r <= '0;
      line_r <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            group_r <= 1'b0;
            found_r <= '0;
            outside_r <= '0;
            line_r <= 1'b0;
            state_r <= ST_EVAL;
          end
        end

        // groups in sequence, an empty group is not found
        ST_EVAL: begin
          state_r <= i_empty[group_r] ? ST_NEXT : ST_EVAL_WAIT;
        end
        ST_EVAL_WAIT: begin
          if (i_eval_done) begin
            found_r[group_r] <= i_eval_found;
            outside_r[group_r] <= i_eval_outside;
            path_r[group_r] <= i_eval_path;
            last_r[group_r] <= i_eval_last;
            kept_r[group_r] <= i_eval_kept;
            state_r <= ST_NEXT;
          end
        end
        ST_NEXT: begin
          group_r <= !group_r;
          state_r <= group_r ? ST_CORR_WAIT : ST_EVAL;
        end

        // means of the found groups
        ST_CORR_WAIT: begin
          if (i_corr_ready) begin
            group_r <= found_r[0] ? 1'b0 : 1'b1;
            op_r <= OP_U;
            state_r <= (found_r != '0) ? ST_DIV : ST_FINISH;
          end
        end
        ST_DIV: begin
          group_path_r <= path_r[group_r];
          state_r <= ST_DIV_WAIT;
        end
        ST_DIV_WAIT: begin
          if (div_done) begin
            case (op_r)
              OP_U, OP_C: begin
                quotient_r <= {~div_quotient[31], div_quotient[30:0]};
                state_r <= ST_GROUP_SUM;
              end
              OP_N: begin
                mean_updates_r[group_r] <= (div_quotient[63:MEAN_W] != '0) ? '1 : div_quotient[MEAN_W-1:0];
                if (!group_r && found_r[1]) begin
                  group_r <= 1'b1;
                  op_r <= OP_U;
                  state_r <= ST_DIV;
                end else begin
                  state_r <= ST_LINE_DIFF;
                end
              end
              OP_LINE: begin
                path_step_r <= (div_quotient[63:31] != '0) ? 32'h7FFF_FFFF : div_quotient[31:0];
                state_r <= ST_LINE_SIGN;
              end
              default: begin
                ratio_r <= (div_quotient[63:16] != '0) ? RATIO_LIMIT : div_quotient[15:0];
                state_r <= ST_MEAN_MUL;
                entry_r <= 1'b1;
              end
            endcase
          end
        end
        ST_GROUP_SUM: begin
          if (op_r == OP_U) begin
            line_point_r[group_r] <= group_path_r + quotient_r;
            op_r <= OP_N;
            state_r <= ST_DIV;
          end else begin
            first_path_r <= group_path_r + quotient_r;
            state_r <= ST_MEAN_RATIO;
          end
        end

        // line through both groups, or the fallback of the first group found
        ST_LINE_DIFF: begin
          line_spread_r <= line_spread;
          path_spread_diff_r <= path_spread;
          span_r <= updates_span;
          state_r <= ST_LINE_MAGNITUDE;
        end
        ST_LINE_MAGNITUDE: begin
          line_r <= both_found && $signed(span_r) >= LINE_LEAST;
          spread_negative_r <= line_spread_r < 0;
          spread_r <= saturated_magnitude(line_spread_r);
          path_negative_r <= path_spread_diff_r < 0;
          path_spread_r <= (path_spread_diff_r < 0) ? 32'(-path_spread_diff_r) : 32'(path_spread_diff_r);
          state_r <= ST_LINE_LOW;
          entry_r <= 1'b1;
        end
        ST_LINE_LOW: begin
          // The mean of c is divided out only here, for the one group whose
          // fallback point is used.
          if (!line_r) begin
            entry_r <= 1'b0;
            group_r <= found_r[0] ? 1'b0 : 1'b1;
            op_r <= OP_C;
            state_r <= ST_DIV;
          end else if (entry_r) begin
            entry_r <= 1'b0;
          end else if (mul_done) begin
            low_product_r <= mul_product[47:0];
            state_r <= ST_LINE_HIGH;
            entry_r <= 1'b1;
          end
        end
        ST_LINE_HIGH: begin
          if (entry_r) begin
            entry_r <= 1'b0;
          end else if (mul_done) begin
            high_product_r <= mul_product[31:0];
            state_r <= ST_LINE_ADD;
          end
        end
        ST_LINE_ADD: begin
          line_sum_r <= 32'(low_product_r[47:16]) + high_product_r;
          op_r <= OP_LINE;
          state_r <= ST_DIV;
        end
        ST_LINE_SIGN: begin
          path_step_r <= spread_negative_r ? path_step_r : -path_step_r;
          state_r <= ST_LINE_POINT;
        end
        ST_LINE_POINT: begin
          first_path_r <= line_point_r[0] + $signed(path_step_r);
          state_r <= ST_MEAN_RATIO;
        end

        // mean path, weighted by the groups' span powers
        ST_MEAN_RATIO: begin
          mean_path_r <= found_r[0] ? path_r[0] : path_r[1];
          if (both_found) begin
            op_r <= OP_RATIO;
            state_r <= ST_DIV;
          end else begin
            state_r <= ST_OFFSET;
          end
        end
        ST_MEAN_MUL: begin
          if (entry_r) begin
            entry_r <= 1'b0;
          end else if (mul_done) begin
            path_step_r <= 32'(mul_product[47:16]);
            step_round_r <= mul_product[15];
            state_r <= ST_MEAN_ROUND;
          end
        end
        ST_MEAN_ROUND: begin
          path_step_r <= path_step_r + 32'(step_round_r);
          state_r <= ST_MEAN_SIGN;
        end
        ST_MEAN_SIGN: begin
          path_step_r <= path_negative_r ? -path_step_r : path_step_r;
          state_r <= ST_MEAN_POINT;
        end
        ST_MEAN_POINT: begin
          mean_path_r <= path_r[0] + $signed(path_step_r);
          state_r <= ST_OFFSET;
        end

        ST_OFFSET: begin
          offset_r <= first_path_r - $signed({7'b0, i_backoff, 16'b0});
          state_r  <= ST_FINISH;
        end
        ST_FINISH: begin
          o_done  <= 1'b1;
          state_r <= ST_IDLE;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // RESULT
  always_ff @(posedge i_clk) begin
    if (state_r == ST_FINISH) begin
      o_kept_power <= kept_sum[32] ? 32'hFFFF_FFFF : kept_sum[31:0];
      if (both_found) begin
        o_last_tap <= (last_r[1] > last_r[0]) ? last_r[1] : last_r[0];
      end else if (found_r[0]) begin
        o_last_tap <= last_r[0];
      end else if (found_r[1]) begin
        o_last_tap <= last_r[1];
      end else begin
        o_last_tap <= '0;
      end
    end
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_found = found_r != '0;
  assign o_outside = (found_r[0] && outside_r[0]) || (found_r[1] && outside_r[1]);
  assign o_first_path = o_found ? first_path_r : '0;
  assign o_mean_path = o_found ? mean_path_r : '0;
  assign o_offset = o_found ? offset_r : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_mul_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_mul_start |-> !own_div_start);
  a_users_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_eval_mul_start || i_eval_div_start) |-> !own_mul_start && !own_div_start);
  a_eval_lent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_eval_mul_start || i_eval_div_start) |-> lent);
  a_divisor_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_div_start |-> own_div_divisor != '0);
  a_product_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_done && !lent |-> mul_product[79:48] == '0);
  a_rate_unused_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_div_start && op_r == OP_C |-> !line_r);
  a_line_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_r |-> both_found);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule
