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

  localparam int unsigned LO_W = DISC_W / 2;
  localparam int unsigned HI_W = DISC_W - LO_W;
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

  typedef logic signed [DISC_W-1:0] sum_t;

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

  // PRODUCTS
  // The history shifts one bin behind the input register, so its top entry
  // is the bin 12 below the registered one.
  logic               prod_valid_r;
  logic signed [31:0] prod_ii_r;
  logic signed [31:0] prod_qq_r;
  logic signed [31:0] prod_qi_r;
  logic signed [31:0] prod_iq_r;
  cplx16_t            partner;

  assign partner = history_r[DISC_STEP-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= in_valid_r && in_pair_r && !(take && i_finv.first);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      prod_ii_r <= in_data_r.i * partner.i;
      prod_qq_r <= in_data_r.q * partner.q;
      prod_qi_r <= in_data_r.q * partner.i;
      prod_iq_r <= in_data_r.i * partner.q;
    end
  end

  // TERM
  logic               term_valid_r;
  logic signed [32:0] term_re_r;
  logic signed [32:0] term_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= prod_valid_r && !(take && i_finv.first);
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      term_re_r <= 33'(prod_ii_r) + 33'(prod_qq_r);
      term_im_r <= 33'(prod_qi_r) - 33'(prod_iq_r);
    end
  end

  // SPLIT ACCUMULATOR
  logic [LO_W-1:0] sum_re_lo_r;
  logic [LO_W-1:0] sum_im_lo_r;
  logic [HI_W-1:0] sum_re_hi_r;
  logic [HI_W-1:0] sum_im_hi_r;
  logic            carry_re_r;
  logic            carry_im_r;
  logic            hi_valid_r;
  logic [HI_W-1:0] term_re_hi_r;
  logic [HI_W-1:0] term_im_hi_r;
  logic [  LO_W:0] add_re_lo;
  logic [  LO_W:0] add_im_lo;
  sum_t            term_re_wide;
  sum_t            term_im_wide;

  assign term_re_wide = sum_t'(term_re_r);
  assign term_im_wide = sum_t'(term_im_r);
  assign add_re_lo    = {1'b0, sum_re_lo_r} + {1'b0, term_re_wide[LO_W-1:0]};
  assign add_im_lo    = {1'b0, sum_im_lo_r} + {1'b0, term_im_wide[LO_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_re_lo_r <= '0;
      sum_im_lo_r <= '0;
      sum_re_hi_r <= '0;
      sum_im_hi_r <= '0;
      carry_re_r  <= 1'b0;
      carry_im_r  <= 1'b0;
      hi_valid_r  <= 1'b0;
    end else if (take && i_finv.first) begin
      sum_re_lo_r <= '0;
      sum_im_lo_r <= '0;
      sum_re_hi_r <= '0;
      sum_im_hi_r <= '0;
      carry_re_r  <= 1'b0;
      carry_im_r  <= 1'b0;
      hi_valid_r  <= 1'b0;
    end else begin
      hi_valid_r <= term_valid_r;
      if (term_valid_r) begin
        sum_re_lo_r  <= add_re_lo[LO_W-1:0];
        sum_im_lo_r  <= add_im_lo[LO_W-1:0];
        carry_re_r   <= add_re_lo[LO_W];
        carry_im_r   <= add_im_lo[LO_W];
        term_re_hi_r <= term_re_wide[DISC_W-1:LO_W];
        term_im_hi_r <= term_im_wide[DISC_W-1:LO_W];
      end
      if (hi_valid_r) begin
        sum_re_hi_r <= sum_re_hi_r + term_re_hi_r + HI_W'(carry_re_r);
        sum_im_hi_r <= sum_im_hi_r + term_im_hi_r + HI_W'(carry_im_r);
      end
    end
  end

  // NORMALIZATION
  sum_t       sum_re;
  sum_t       sum_im;
  logic [6:0] sum_lead_r;
  logic [5:0] shift;

  assign sum_re = {sum_re_hi_r, sum_re_lo_r};
  assign sum_im = {sum_im_hi_r, sum_im_lo_r};
  assign shift  = (sum_lead_r > 7'd13) ? 6'(sum_lead_r - 7'd13) : '0;

  always_ff @(posedge i_clk) begin
    logic [DISC_W-1:0] magnitude_bits;
    magnitude_bits = (sum_re[DISC_W-1] ? ~sum_re : sum_re) | (sum_im[DISC_W-1] ? ~sum_im : sum_im);
    sum_lead_r <= lead_one(64'(magnitude_bits));
    if (state_r == ST_NORM) begin
      o_s_re <= 16'(sum_re >>> shift);
      o_s_im <= 16'(sum_im >>> shift);
    end
  end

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

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_NORM |->
                   ((sum_re >>> shift) >>> 15) == sum_t'(sum_re[DISC_W-1] ? -1 : 0))
  else $error("cup_acq_disc: normalized sum out of range");
`endif

endmodule
