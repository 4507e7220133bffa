// Serial division that splits the TX index of a re-anchor into frame, symbol and sample.
module cup_resamp_anchor_div
  import cup_pkg::*;
  import cup_resamp_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,       // re-anchor on the base slot
    input  logic   [T_W-1:0] i_time,        // TX time u of the base slot, Q48.16
    output logic             o_done,
    output txtag_t           o_tag,         // tag of ceil(u) + ANCHOR_LEAD
    output logic   [   31:0] o_frame_start  // next frame start, 2^16 samples
);

  // CONSTANTS
  localparam int unsigned QUOTIENT_W = 39;
  localparam int unsigned HALF_INDEX_W = 24;
  localparam int unsigned DIV_CYCLES = 44;  // start to done
  localparam logic [3:0] DIVISOR = 4'd9;
  // A negative TX index is divided as index + 32769 * 2^32, a multiple of
  // 2^16 frames, so the tag stays right and the dividend stays below 2^48.
  localparam logic [HALF_INDEX_W-1:0] NEGATIVE_OFFSET = 24'h800100;
  localparam logic [31:0] NEGATIVE_FRAME_START = 32'h8001_0000;

  typedef enum logic [2:0] {
    DIV_IDLE  = 3'd0,
    DIV_LOW   = 3'd1,
    DIV_HIGH  = 3'd2,
    DIV_RUN   = 3'd3,
    DIV_FRAME = 3'd4,
    DIV_NINE  = 3'd5,
    DIV_START = 3'd6
  } div_state_e;

  // DIVISION
  // m0 = ceil(u) + ANCHOR_LEAD, and m0 / 512 is divided by 9 one quotient bit
  // a cycle.
  div_state_e                    div_state_r;
  logic       [         T_W-1:0] div_time_r;
  logic       [HALF_INDEX_W-1:0] start_low_r;
  logic                          start_carry_r;
  logic       [  QUOTIENT_W-1:0] quotient_r;
  logic       [             3:0] remainder_r;
  logic       [             5:0] div_count_r;
  logic       [            31:0] frame_next_r;
  logic       [            31:0] frame_nine_r;  // next frame start, 2^16 samples
  logic       [  HALF_INDEX_W:0] start_low_sum;
  logic       [             4:0] remainder_shift;

  assign start_low_sum = {1'b0, div_time_r[T_FRAC_W+:HALF_INDEX_W]} +
      (HALF_INDEX_W + 1)'(ANCHOR_LEAD) + (HALF_INDEX_W + 1)'(div_time_r[T_FRAC_W-1:0] != '0);
  assign remainder_shift = {remainder_r, quotient_r[QUOTIENT_W-1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_state_r <= DIV_IDLE;
      div_count_r <= '0;
    end else if (i_start) begin
      div_state_r <= DIV_LOW;
    end else begin
      case (div_state_r)
        DIV_LOW:   div_state_r <= DIV_HIGH;
        DIV_HIGH: begin
          div_state_r <= DIV_RUN;
          div_count_r <= '0;
        end
        DIV_RUN: begin
          div_count_r <= div_count_r + 1'b1;
          if (div_count_r == 6'(QUOTIENT_W - 1)) begin
            div_state_r <= DIV_FRAME;
          end
        end
        DIV_FRAME: div_state_r <= DIV_NINE;
        DIV_NINE:  div_state_r <= DIV_START;
        DIV_START: div_state_r <= DIV_IDLE;
        default:   div_state_r <= DIV_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      div_time_r <= i_time;
    end
    case (div_state_r)
      DIV_LOW: begin
        start_low_r   <= start_low_sum[HALF_INDEX_W-1:0];
        start_carry_r <= start_low_sum[HALF_INDEX_W];
      end
      DIV_HIGH: begin
        quotient_r <= {
          div_time_r[T_FRAC_W+HALF_INDEX_W+:HALF_INDEX_W] + HALF_INDEX_W'(start_carry_r) +
              (div_time_r[T_W-1] ? NEGATIVE_OFFSET : '0),
          start_low_r[HALF_INDEX_W-1:SAMPLE_IDX_W-4]
        };
        remainder_r <= '0;
      end
      DIV_RUN: begin
        if (remainder_shift >= {1'b0, DIVISOR}) begin
          remainder_r <= 4'(remainder_shift - {1'b0, DIVISOR});
          quotient_r  <= {quotient_r[QUOTIENT_W-2:0], 1'b1};
        end else begin
          remainder_r <= remainder_shift[3:0];
          quotient_r  <= {quotient_r[QUOTIENT_W-2:0], 1'b0};
        end
      end
      DIV_FRAME: frame_next_r <= quotient_r[QUOTIENT_W-1:SYMBOL_W] + 1'b1;
      DIV_NINE:  frame_nine_r <= {frame_next_r[28:0], 3'b000} + frame_next_r;
      default:   ;
    endcase
  end

  // OUTPUTS
  assign o_done = div_state_r == DIV_START;
  assign o_tag = '{
          frame: quotient_r[SYMBOL_W+:FRAME_W],
          symbol: quotient_r[SYMBOL_W-1:0],
          sample : {remainder_r, start_low_r[SAMPLE_IDX_W-5:0]}
      };
  assign o_frame_start = frame_nine_r - (div_time_r[T_W-1] ? NEGATIVE_FRAME_START : '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start ##1 !i_start [* DIV_CYCLES - 1] |=> o_done);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_sample_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> o_tag.sample < SAMPLE_IDX_W'(SYM_LEN));
`endif

endmodule
