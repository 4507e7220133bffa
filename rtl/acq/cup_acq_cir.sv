// Peak, total power and peak neighbours of the CIR as the inverse FFT block streams past.
module cup_acq_cir
  import cup_pkg::*;
  import cup_acq_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  fbin_t                          i_bin,
    input  frame_cfg_tab_t                 i_frame_cfg,
    input  logic           [         10:0] i_window,
    input  logic                           i_enable,
    output logic                           o_done,       // pulse: block complete, neighbours read
    output logic                           o_found,      // a lag within the window was seen
    output logic           [  POWER_W-1:0] o_peak,
    output logic           [  POWER_W-1:0] o_below,      // power at peak lag - 1
    output logic           [  POWER_W-1:0] o_above,      // power at peak lag + 1
    output logic           [    LAG_W-1:0] o_peak_bin,
    output logic signed    [    LAG_W-1:0] o_peak_lag,   // peak bin minus backoff, wrapped
    output logic           [  TOTAL_W-1:0] o_total,
    output logic           [BACKOFF_W-1:0] o_backoff,
    output logic           [  FRAME_W-1:0] o_frame,
    output logic           [   ROOT_W-1:0] o_root
);

  localparam int unsigned LO_W = TOTAL_W / 2;
  localparam int unsigned HI_W = TOTAL_W - LO_W;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_BLOCK,
    ST_DRAIN,
    ST_READ_BELOW,
    ST_READ_ABOVE,
    ST_WAIT,
    ST_CAPTURE
  } state_e;

  state_e             state_r;
  logic   [BIN_W-1:0] count_r;
  logic   [      2:0] drain_r;

  // INPUT
  logic               take;
  logic               block_end;

  assign take = i_bin.valid && i_bin.inverse && i_enable &&
                (state_r == ST_BLOCK || (state_r == ST_IDLE && i_bin.first));
  assign block_end = take && i_bin.last && !i_bin.first && count_r == BIN_W'(FFT_N - 1);

  logic                        in_valid_r;
  cplx16_t                     in_data_r;
  logic        [    LAG_W-1:0] in_bin_r;
  logic signed [    LAG_W-1:0] in_lag_r;
  logic                        in_window_r;
  logic        [    LAG_W-1:0] lag_raw;
  logic        [BACKOFF_W-1:0] backoff;
  logic        [    LAG_W-1:0] lag_abs;

  assign backoff = (i_bin.first) ? i_frame_cfg[i_bin.tag.frame_gen].backoff : o_backoff;
  assign lag_raw = i_bin.bin[LAG_W-1:0] - LAG_W'(backoff);
  assign lag_abs = lag_raw[LAG_W-1] ? (LAG_W'(0) - lag_raw) : lag_raw;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      count_r    <= '0;
    end else begin
      // One copy of each lag: the block is 2,048-periodic
      in_valid_r <= take && !i_bin.bin[BIN_W-1];
      if (take) begin
        count_r <= i_bin.first ? BIN_W'(1) : count_r + BIN_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      in_data_r   <= i_bin.data;
      in_bin_r    <= i_bin.bin[LAG_W-1:0];
      in_lag_r    <= lag_raw;
      in_window_r <= {1'b0, lag_abs} <= {1'b0, i_window};
    end
    if (take && i_bin.first) begin
      o_backoff <= backoff;
      o_frame   <= i_bin.tag.frame;
      o_root    <= i_frame_cfg[i_bin.tag.frame_gen].zc_root;
    end
  end

  // SQUARES
  logic                    sq_valid_r;
  logic        [LAG_W-1:0] sq_bin_r;
  logic signed [LAG_W-1:0] sq_lag_r;
  logic                    sq_window_r;
  logic signed [     31:0] sq_i_r;
  logic signed [     31:0] sq_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r <= 1'b0;
    end else begin
      sq_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      sq_bin_r    <= in_bin_r;
      sq_lag_r    <= in_lag_r;
      sq_window_r <= in_window_r;
      sq_i_r      <= in_data_r.i * in_data_r.i;
      sq_q_r      <= in_data_r.q * in_data_r.q;
    end
  end

  // POWER
  logic                      pw_valid_r;
  logic        [  LAG_W-1:0] pw_bin_r;
  logic signed [  LAG_W-1:0] pw_lag_r;
  logic                      pw_window_r;
  logic        [POWER_W-1:0] pw_power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw_valid_r <= 1'b0;
    end else begin
      pw_valid_r <= sq_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sq_valid_r) begin
      pw_bin_r    <= sq_bin_r;
      pw_lag_r    <= sq_lag_r;
      pw_window_r <= sq_window_r;
      pw_power_r  <= sq_i_r + sq_q_r;
    end
  end

  // POWER RAM
  logic               ram_en;
  logic               ram_we;
  logic [  LAG_W-1:0] ram_addr;
  logic [POWER_W-1:0] ram_rdata;

  always_comb begin
    ram_en   = pw_valid_r && i_rst_n;
    ram_we   = pw_valid_r;
    ram_addr = pw_bin_r;
    if (state_r == ST_READ_BELOW && i_rst_n) begin
      ram_en   = 1'b1;
      ram_we   = 1'b0;
      ram_addr = o_peak_bin - LAG_W'(1);
    end else if (state_r == ST_READ_ABOVE && i_rst_n) begin
      ram_en   = 1'b1;
      ram_we   = 1'b0;
      ram_addr = o_peak_bin + LAG_W'(1);
    end
  end

  cup_ram_sp #(
      .DEPTH(AC_LAG),
      .WIDTH(POWER_W)
  ) u_power (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(pw_power_r),
      .o_rdata(ram_rdata)
  );

  // PEAK AND TOTAL
  logic [LO_W-1:0] total_lo_r;
  logic [HI_W-1:0] total_hi_r;
  logic            total_carry_r;
  logic [HI_W-1:0] power_hi_r;
  logic [  LO_W:0] total_add;

  assign total_add = {1'b0, total_lo_r} + {1'b0, pw_power_r[LO_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_found       <= 1'b0;
      o_peak        <= '0;
      total_lo_r    <= '0;
      total_hi_r    <= '0;
      total_carry_r <= 1'b0;
      power_hi_r    <= '0;
    end else if (take && i_bin.first) begin
      o_found       <= 1'b0;
      o_peak        <= '0;
      total_lo_r    <= '0;
      total_hi_r    <= '0;
      total_carry_r <= 1'b0;
      power_hi_r    <= '0;
    end else begin
      total_carry_r <= 1'b0;
      power_hi_r    <= '0;
      if (pw_valid_r) begin
        total_lo_r    <= total_add[LO_W-1:0];
        total_carry_r <= total_add[LO_W];
        power_hi_r    <= HI_W'(pw_power_r[POWER_W-1:LO_W]);
        if (pw_window_r && (!o_found || pw_power_r > o_peak)) begin
          o_found <= 1'b1;
          o_peak  <= pw_power_r;
        end
      end
      total_hi_r <= total_hi_r + power_hi_r + HI_W'(total_carry_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!(take && i_bin.first) && pw_valid_r && pw_window_r && (!o_found || pw_power_r > o_peak)) begin
      o_peak_bin <= pw_bin_r;
      o_peak_lag <= pw_lag_r;
    end
  end

  assign o_total = {total_hi_r, total_lo_r};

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
            if (take) begin
              state_r <= ST_BLOCK;
            end
          end
          ST_BLOCK: begin
            if (block_end) begin
              state_r <= ST_DRAIN;
              drain_r <= '0;
            end else if (take && i_bin.last) begin
              state_r <= ST_IDLE;
            end
          end
          ST_DRAIN: begin
            drain_r <= drain_r + 3'd1;
            if (drain_r == 3'd4) begin
              state_r <= ST_READ_BELOW;
            end
          end
          ST_READ_BELOW: state_r <= ST_READ_ABOVE;
          ST_READ_ABOVE: state_r <= ST_WAIT;
          ST_WAIT:       state_r <= ST_CAPTURE;
          default: begin
            o_done  <= 1'b1;
            state_r <= ST_IDLE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_READ_ABOVE) begin
      o_below <= ram_rdata;
    end
    if (state_r == ST_WAIT) begin
      o_above <= ram_rdata;
    end
  end

  // The block exponent scales every lag alike
  logic unused_fields;

  assign unused_fields = ^{i_bin.disc, i_bin.exponent};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_write_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_READ_BELOW || state_r == ST_READ_ABOVE) |-> !pw_valid_r)
  else $error("cup_acq_cir: power write during the neighbour reads");

  a_total_covers_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_total >= TOTAL_W'(o_peak))
  else $error("cup_acq_cir: total below the peak");
`endif

endmodule
