// Counter and measurement registers and the Wiener coefficient window of one chain.
module cup_regs_stat
  import cup_pkg::*;
  import cup_reg_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // register access
    input  logic                                i_wr_en,
    input  reg_addr_t                           i_wr_addr,
    input  logic      [WIENER_DATA_VALUE_W-1:0] i_wr_data,
    input  logic      [WIENER_DATA_VALUE_W-1:0] i_wr_mask,
    input  logic                                i_rd_en,
    input  reg_addr_t                           i_rd_addr,
    output reg_data_t                           o_rd_data,
    // unit counters
    input  count_t                              i_in_gap_count,
    input  count_t                              i_in_drop_count,
    input  count_t                              i_in_fullscale_count,
    input  count_t                              i_derot_sat_count,
    input  count_t                              i_rs_skip_count,
    input  count_t                              i_rs_omit_count,
    input  count_t                              i_rs_anchor_count,
    input  count_t                              i_rs_window_error_count,
    input  tstamp_t                             i_preamble_t,
    input  count_t                              i_fft_sat_count,
    input  count_t                              i_fft_discard_count,
    input  count_t                              i_ch_overrun_count,
    input  count_t                              i_llr_drop_count,
    input  count_t                              i_llr_symbol_count,
    input  count_t                              i_sel_cut_count,
    input  count_t                              i_sel_refused_count,
    input  count_t                              i_sel_passed_count,
    // channel estimator
    input  disc_t                               i_disc,
    output logic                                o_coef_we,
    output logic      [                    9:0] o_coef_addr,
    output logic      [                   15:0] o_coef_wdata,
    // counter changes to the sticky status
    output logic      [              ERR_W-1:0] o_err_count_set
);

  localparam int unsigned WATCHED = 8;
  localparam int unsigned COEF_ADDR_W = 10;
  localparam int unsigned COEF_DATA_W = 16;
  localparam int unsigned DISC_W = 16;

  // COUNTER CHANGE DETECTION
  count_t [WATCHED-1:0] watched;
  count_t [WATCHED-1:0] count_r;
  count_t [WATCHED-1:0] count_prev_r;
  logic   [WATCHED-1:0] changed;

  assign watched[0] = i_in_gap_count;
  assign watched[1] = i_in_drop_count;
  assign watched[2] = i_derot_sat_count;
  assign watched[3] = i_fft_sat_count;
  assign watched[4] = i_fft_discard_count;
  assign watched[5] = i_rs_window_error_count;
  assign watched[6] = i_ch_overrun_count;
  assign watched[7] = i_llr_drop_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      count_prev_r <= '0;
    end else begin
      count_r      <= watched;
      count_prev_r <= count_r;
    end
  end

  // A counter cleared by the datapath reset sets nothing
  always_comb begin
    for (int i = 0; i < WATCHED; i++) begin
      changed[i] = (count_r[i] != count_prev_r[i]) && (count_r[i] != '0);
    end
  end

  always_comb begin
    o_err_count_set                        = '0;
    o_err_count_set[ERR_GAP_BIT]           = changed[0];
    o_err_count_set[ERR_DROP_BIT]          = changed[1];
    o_err_count_set[ERR_DEROT_SAT_BIT]     = changed[2];
    o_err_count_set[ERR_FFT_SAT_BIT]       = changed[3];
    o_err_count_set[ERR_FFT_DISCARD_BIT]   = changed[4];
    o_err_count_set[ERR_RESAMP_WINDOW_BIT] = changed[5];
    o_err_count_set[ERR_CHEST_OVERRUN_BIT] = changed[6];
    o_err_count_set[ERR_LLR_DROP_BIT]      = changed[7];
  end

  // 64-BIT SNAPSHOT
  logic [31:0] preamble_hi_snap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      preamble_hi_snap_r <= '0;
    end else if (i_rd_en && (i_rd_addr == ADDR_RS_PREAMBLE_T_LO)) begin
      preamble_hi_snap_r <= i_preamble_t[63:32];
    end
  end

  // DISCRIMINATOR LIVE SET AND READ BANK
  typedef struct packed {
    logic [DISC_W-1:0] cpe;
    logic [DISC_W-1:0] timing;
    logic [NVAR_W-1:0] nvar;
    logic [NVAR_W-1:0] pilot_power;
  } disc_values_t;

  logic live_valid_r;
  logic live_preamble_r;
  sym_tag_t live_tag_r;
  disc_values_t live_r;
  disc_values_t bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r    <= 1'b0;
      live_preamble_r <= 1'b0;
      live_tag_r      <= '0;
      live_r          <= '0;
      bank_r          <= '0;
    end else begin
      if (i_disc.valid) begin
        live_valid_r       <= 1'b1;
        live_preamble_r    <= i_disc.preamble;
        live_tag_r         <= i_disc.tag;
        live_r.cpe         <= i_disc.cpe;
        live_r.timing      <= i_disc.timing;
        live_r.nvar        <= i_disc.nvar;
        live_r.pilot_power <= i_disc.pilot_power;
      end
      if (i_rd_en && (i_rd_addr == ADDR_CH_DISC_TAG)) begin
        bank_r <= live_r;
      end
    end
  end

  // WIENER COEFFICIENT WINDOW
  logic [COEF_ADDR_W-1:0] coef_addr_r;
  logic coef_we_r;
  logic [COEF_ADDR_W-1:0] coef_wr_addr_r;
  logic [COEF_DATA_W-1:0] coef_wdata_r;
  logic coef_write;
  logic [COEF_ADDR_W-1:0] wiener_addr_value;
  logic [COEF_ADDR_W-1:0] wiener_addr_mask;

  assign coef_write = i_wr_en && (i_wr_addr == ADDR_WIENER_DATA) && (&i_wr_mask[COEF_DATA_W-1:0]);
  assign wiener_addr_mask = i_wr_mask[COEF_ADDR_W-1:0];
  assign wiener_addr_value = (coef_addr_r & ~wiener_addr_mask)
      | (i_wr_data[COEF_ADDR_W-1:0] & wiener_addr_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_addr_r <= '0;
      coef_we_r   <= 1'b0;
    end else begin
      coef_we_r <= coef_write;
      if (coef_write) begin
        coef_addr_r <= coef_addr_r + 1'b1;
      end else if (i_wr_en && (i_wr_addr == ADDR_WIENER_ADDR)) begin
        coef_addr_r <= wiener_addr_value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (coef_write) begin
      coef_wr_addr_r <= coef_addr_r;
      coef_wdata_r   <= i_wr_data;
    end
  end

  assign o_coef_we    = coef_we_r;
  assign o_coef_addr  = coef_wr_addr_r;
  assign o_coef_wdata = coef_wdata_r;

  // READ
  always_comb begin
    o_rd_data = '0;
    case (i_rd_addr)
      ADDR_IN_GAP_COUNT:          o_rd_data = i_in_gap_count;
      ADDR_IN_DROP_COUNT:         o_rd_data = i_in_drop_count;
      ADDR_IN_FULLSCALE_COUNT:    o_rd_data = i_in_fullscale_count;
      ADDR_DEROT_SAT_COUNT:       o_rd_data = i_derot_sat_count;
      ADDR_RS_SKIP_COUNT:         o_rd_data = i_rs_skip_count;
      ADDR_RS_OMIT_COUNT:         o_rd_data = i_rs_omit_count;
      ADDR_RS_ANCHOR_COUNT:       o_rd_data = i_rs_anchor_count;
      ADDR_RS_WINDOW_ERROR_COUNT: o_rd_data = i_rs_window_error_count;
      ADDR_RS_PREAMBLE_T_LO:      o_rd_data = i_preamble_t[31:0];
      ADDR_RS_PREAMBLE_T_HI:      o_rd_data = preamble_hi_snap_r;
      ADDR_WIENER_ADDR:           o_rd_data = DATA_W'(coef_addr_r);
      ADDR_CH_DISC_TAG: begin
        o_rd_data[CH_DISC_TAG_SYMBOL_LSB+:CH_DISC_TAG_SYMBOL_W] = live_tag_r.symbol;
        o_rd_data[CH_DISC_TAG_FRAME_LSB+:CH_DISC_TAG_FRAME_W]   = live_tag_r.frame;
        o_rd_data[CH_DISC_TAG_FRAME_GEN_LSB]                    = live_tag_r.frame_gen;
        o_rd_data[CH_DISC_TAG_PREAMBLE_LSB]                     = live_preamble_r;
        o_rd_data[CH_DISC_TAG_VALID_LSB]                        = live_valid_r;
      end
      ADDR_CH_CPE:                o_rd_data = DATA_W'(signed'(bank_r.cpe));
      ADDR_CH_TIMING:             o_rd_data = DATA_W'(signed'(bank_r.timing));
      ADDR_CH_NVAR:               o_rd_data = bank_r.nvar;
      ADDR_CH_PILOT_POWER:        o_rd_data = bank_r.pilot_power;
      ADDR_CH_OVERRUN_COUNT:      o_rd_data = i_ch_overrun_count;
      ADDR_FFT_SAT_COUNT:         o_rd_data = i_fft_sat_count;
      ADDR_FFT_DISCARD_COUNT:     o_rd_data = i_fft_discard_count;
      ADDR_LLR_DROP_COUNT:        o_rd_data = i_llr_drop_count;
      ADDR_LLR_SYMBOL_COUNT:      o_rd_data = i_llr_symbol_count;
      ADDR_SEL_CUT_COUNT:         o_rd_data = i_sel_cut_count;
      ADDR_SEL_REFUSED_COUNT:     o_rd_data = i_sel_refused_count;
      ADDR_SEL_PASSED_COUNT:      o_rd_data = i_sel_passed_count;
      default:                    o_rd_data = '0;
    endcase
  end

  // ASSERTIONS
  a_coef_write_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coef_we |=> !o_coef_we)
  else $error("coefficient writes closer than one APB transfer");

endmodule
