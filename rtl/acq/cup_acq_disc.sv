// Phase-slope sum of the preamble product over even bins 12 apart, normalized for the CORDIC.
module cup_acq_disc
  import cup_pkg::*;
  import cup_acq_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  finv_t              i_finv,
    input  logic               i_enable,
    output logic               o_done,    // pulse: sum of a whole block ready
    output logic signed [15:0] o_s_re,
    output logic signed [15:0] o_s_im
);

  localparam logic [BIN_W-1:0] POS_FIRST = BIN_W'(2 + DISC_STEP);
  localparam logic [BIN_W-1:0] POS_LAST = BIN_W'(ACTIVE_HALF);
  localparam logic [BIN_W-1:0] NEG_FIRST = BIN_W'(FFT_N - ACTIVE_HALF + DISC_STEP);
  localparam logic [BIN_W-1:0] NEG_LAST = BIN_W'(FFT_N - 2);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_BLOCK,
    ST_DRAIN,
    ST_NORM
  } state_e;

  state_e                  state_r;
  logic    [    BIN_W-1:0] index_r;
  logic    [          3:0] drain_r;

  // INPUT AND PAIR DELAY
  // Bins arrive in natural order, so the partner 12 bins down is 12 samples back.
  logic                    take;
  logic                    in_valid_r;
  logic                    in_pair_r;
  cplx16_t                 in_data_r;
  cplx16_t [DISC_STEP-1:0] history_r;
  logic                    block_end;

  assign take = i_finv.valid && i_enable &&
                (state_r == ST_BLOCK || (state_r == ST_IDLE && i_finv.first));
  assign block_end = take && i_finv.last && (i_finv.first ? 1'b0 : index_r == BIN_W'(FFT_N - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      index_r    <= '0;
    end else begin
      in_valid_r <= take;
      if (take) begin
        index_r <= i_finv.first ? BIN_W'(1) : index_r + BIN_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      logic [BIN_W-1:0] bin;
      bin = i_finv.first ? '0 : index_r;
      in_data_r <= i_finv.data;
      in_pair_r <= !bin[0] && ((bin >= POS_FIRST && bin <= POS_LAST) ||
                               (bin >= NEG_FIRST && bin <= NEG_LAST));
      history_r <= {history_r[DISC_STEP-2:0], in_data_r};
    end
  end

  // SLOPE SUM
  // The history shifts one bin behind the input register, so its top entry
  // is the bin 12 below the registered one.
  logic clear;

  assign clear = take && i_finv.first;

  cup_slope_sum #(
      .SUM_W(DISC_W),
      .OUT_W(16)
  ) u_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(in_valid_r && in_pair_r),
      .i_flush(clear),
      .i_a    (in_data_r),
      .i_b    (history_r[DISC_STEP-1]),
      .i_take (state_r == ST_NORM),
      .o_re   (o_s_re),
      .o_im   (o_s_im)
  );

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      drain_r <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (!i_enable) begin
        state_r <= ST_IDLE;
      end else begin
        case (state_r)
          ST_IDLE: begin
            if (take && i_finv.first) begin
              state_r <= ST_BLOCK;
            end
          end
          ST_BLOCK: begin
            if (block_end) begin
              state_r <= ST_DRAIN;
              drain_r <= '0;
            end else if (take && i_finv.last) begin
              state_r <= ST_IDLE;
            end
          end
          ST_DRAIN: begin
            drain_r <= drain_r + 4'd1;
            if (drain_r == 4'd6) begin
              state_r <= ST_NORM;
            end
          end
          default: begin
            o_done  <= 1'b1;
            state_r <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_after_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !in_valid_r)
  else $error("cup_acq_disc: sum taken while bins still arrive");
`endif

endmodule
