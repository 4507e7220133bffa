// Sequential Horner evaluator of the Doppler and delay cubics and their slopes.
module cup_ephem_eval
  import cup_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,          // pulse, inputs are taken in this cycle
    input  logic  [47:0] i_tau,            // (T - start) / 2^24, 40 fraction bits
    input  coef_t [ 3:0] i_doppler,
    input  coef_t [ 3:0] i_delay,
    output logic         o_done,           // pulse, results stay until the next start
    output coef_t        o_doppler,
    output coef_t        o_doppler_slope,  // per sample, 24 fraction bits
    output coef_t        o_delay,
    output coef_t        o_delay_slope
);

  localparam int unsigned MUL_LATENCY = 10;
  localparam int unsigned OPERAND_DELAY = 3;  // last operand copy valid
  localparam int unsigned OPS = 10;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned OP_W = 4;
  localparam logic [STEP_W-1:0] PHASE_ADD_LO = STEP_W'(OPERAND_DELAY + MUL_LATENCY);
  localparam logic [STEP_W-1:0] PHASE_ADD_HI = STEP_W'(OPERAND_DELAY + MUL_LATENCY + 1);

  // Each polynomial takes five operations h = h * tau + c:
  //   value: c3, then + c2, + c1, + c0
  //   slope: 3 c3, then + 2 c2, + c1
  typedef enum logic [1:0] {
    EV_IDLE  = 2'd0,
    EV_PREP  = 2'd1,  // 3 c3 in two halves
    EV_PREP2 = 2'd2,
    EV_RUN   = 2'd3
  } ev_state_e;

  ev_state_e                    state_r;
  logic      [  OP_W-1:0]       op_r;
  logic      [STEP_W-1:0]       phase_r;
  logic      [      47:0]       tau_r;
  logic      [       2:0][47:0] tau_copy_r;
  logic      [       3:0][47:0] tau_digits;
  coef_t     [       3:0]       doppler_r;
  coef_t     [       3:0]       delay_r;
  coef_t                        triple_dop_r;
  coef_t                        triple_del_r;
  logic      [      32:0]       triple_dop_low_r;
  logic      [      32:0]       triple_del_low_r;
  coef_t                        h_r;
  coef_t                        h_start;
  coef_t                        addend;
  coef_t                        addend_r;
  coef_t                        operand_r;
  coef_t                        operand_late_r;
  coef_t                        operand_later_r;
  coef_t                        product;
  logic      [      32:0]       add_low_r;
  logic                         done_r;
  coef_t                        dop_value_r;
  coef_t                        dop_slope_r;
  coef_t                        del_value_r;
  coef_t                        del_slope_r;
  logic                         delay_poly;
  logic      [       2:0]       poly_op;
  logic      [      32:0]       triple_dop_low;
  logic      [      32:0]       triple_del_low;

  assign delay_poly = (op_r >= OP_W'(OPS / 2));
  assign poly_op = delay_poly ? 3'(op_r - OP_W'(OPS / 2)) : 3'(op_r);

  // OPERANDS
  always_comb begin
    coef_t [3:0] coef;
    coef_t       triple;
    coef    = delay_poly ? delay_r : doppler_r;
    triple  = delay_poly ? triple_del_r : triple_dop_r;
    h_start = '0;
    addend  = '0;
    case (poly_op)
      3'd0: begin
        h_start = coef[3];
        addend  = coef[2];
      end
      3'd1: addend = coef[1];
      3'd2: addend = coef[0];
      3'd3: begin
        h_start = triple;
        addend  = {coef[2][62:0], 1'b0};
      end
      default: addend = coef[1];
    endcase
  end

  // op_r holds its operand and addend for a whole step, so both are registered
  // to keep the selection out of the multiplier's first stage and the final add.
  // Each digit of tau reads its own copy of the operand. The copies trail each
  // other by a cycle, so synthesis keeps them apart, and the product is read
  // only after the last one has settled.
  always_ff @(posedge i_clk) begin
    operand_r       <= ((poly_op == 3'd0) || (poly_op == 3'd3)) ? h_start : h_r;
    operand_late_r  <= operand_r;
    operand_later_r <= operand_late_r;
    addend_r        <= addend;
  end

  // Each digit of the operand reads its own copy of tau. The copies load in
  // different cycles of the start, so synthesis keeps them apart, and all
  // hold tau before the multiplier first reads them.
  assign tau_digits = {tau_copy_r, tau_r};

  cup_ephem_mul u_mul (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_a({operand_later_r, operand_late_r, operand_r}),
      .i_b(tau_digits),
      .o_p(product)
  );

  assign triple_dop_low = {1'b0, doppler_r[3][30:0], 1'b0} + {1'b0, doppler_r[3][31:0]};
  assign triple_del_low = {1'b0, delay_r[3][30:0], 1'b0} + {1'b0, delay_r[3][31:0]};

  // SEQUENCER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= EV_IDLE;
      op_r             <= '0;
      phase_r          <= '0;
      tau_r            <= '0;
      tau_copy_r       <= '0;
      doppler_r        <= '0;
      delay_r          <= '0;
      triple_dop_r     <= '0;
      triple_del_r     <= '0;
      triple_dop_low_r <= '0;
      triple_del_low_r <= '0;
      h_r              <= '0;
      add_low_r        <= '0;
      done_r           <= 1'b0;
      dop_value_r      <= '0;
      dop_slope_r      <= '0;
      del_value_r      <= '0;
      del_slope_r      <= '0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        EV_IDLE: begin
          if (i_start) begin
            state_r   <= EV_PREP;
            tau_r     <= i_tau;
            doppler_r <= i_doppler;
            delay_r   <= i_delay;
          end
        end
        EV_PREP: begin
          state_r          <= EV_PREP2;
          tau_copy_r[0]    <= tau_r;
          triple_dop_low_r <= triple_dop_low;
          triple_del_low_r <= triple_del_low;
        end
        EV_PREP2: begin
          state_r <= EV_RUN;
          tau_copy_r[1] <= tau_r;
          op_r <= '0;
          phase_r <= '0;
          triple_dop_r <= {
            {doppler_r[3][62:32], doppler_r[3][31]} + doppler_r[3][63:32] +
                {31'b0, triple_dop_low_r[32]},
            triple_dop_low_r[31:0]
          };
          triple_del_r <= {
            {delay_r[3][62:32], delay_r[3][31]} + delay_r[3][63:32] + {31'b0, triple_del_low_r[32]},
            triple_del_low_r[31:0]
          };
        end
        default: begin
          phase_r <= phase_r + 1'b1;
          if (op_r == '0 && phase_r == '0) begin
            tau_copy_r[2] <= tau_r;
          end
          if (phase_r == PHASE_ADD_LO) begin
            add_low_r <= {1'b0, product[31:0]} + {1'b0, addend_r[31:0]};
          end
          if (phase_r == PHASE_ADD_HI) begin
            h_r     <= {product[63:32] + addend_r[63:32] + {31'b0, add_low_r[32]}, add_low_r[31:0]};
            phase_r <= '0;
            op_r    <= op_r + 1'b1;
            case (op_r)
              OP_W'(2):
              dop_value_r <= {
                product[63:32] + addend_r[63:32] + {31'b0, add_low_r[32]}, add_low_r[31:0]
              };
              OP_W'(4):
              dop_slope_r <= {
                product[63:32] + addend_r[63:32] + {31'b0, add_low_r[32]}, add_low_r[31:0]
              };
              OP_W'(7):
              del_value_r <= {
                product[63:32] + addend_r[63:32] + {31'b0, add_low_r[32]}, add_low_r[31:0]
              };
              OP_W'(9): begin
                del_slope_r <= {
                  product[63:32] + addend_r[63:32] + {31'b0, add_low_r[32]}, add_low_r[31:0]
                };
                state_r <= EV_IDLE;
                done_r <= 1'b1;
              end
              default: ;
            endcase
          end
        end
      endcase
    end
  end

  assign o_done          = done_r;
  assign o_doppler       = dop_value_r;
  assign o_doppler_slope = dop_slope_r;
  assign o_delay         = del_value_r;
  assign o_delay_slope   = del_slope_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == EV_IDLE);
`endif

endmodule
