// Peak, total power and first path of the CIR from the inverse FFT block and its power RAM.
module cup_acq_cir
  import cup_pkg::*;
  import cup_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input fbin_t i_bin,
    input frame_cfg_tab_t i_frame_cfg,
    input logic [10:0] i_window,
    input logic [15:0] i_fp_threshold,  // unsigned Q0.16 of the peak
    input logic i_enable,
    output logic o_done,  // pulse: block complete, first path read
    output logic o_found,  // a lag within the window was seen
    output logic [POWER_W-1:0] o_peak,
    output logic [POWER_W-1:0] o_below,  // power at peak lag - 1
    output logic [POWER_W-1:0] o_above,  // power at peak lag + 1
    output logic signed [LAG_W-1:0] o_peak_lag,  // peak bin minus backoff, wrapped
    output logic [TOTAL_W-1:0] o_total,
    output logic [BACKOFF_W-1:0] o_backoff,
    output logic [FRAME_W-1:0] o_frame,
    output logic signed [LAG_W-1:0] o_path_lag,  // lambda of the path tap
    output logic [POWER_W-1:0] o_path_mid,
    output logic [POWER_W-1:0] o_path_below,
    output logic [POWER_W-1:0] o_path_above
);

  localparam int unsigned LO_W = TOTAL_W / 2;
  localparam int unsigned HI_W = TOTAL_W - LO_W;

  localparam int unsigned THRESHOLD_W = POWER_W + 16;
  localparam int unsigned HALF_W = THRESHOLD_W / 2;
  localparam int unsigned PATH_READS = 6;  // the path candidates and one neighbour each side
  localparam int unsigned NEAR_SLOTS = 8;  // a power of two, so every index is in range
  localparam int unsigned SCAN_LATENCY = 3;  // read, compare halves, pass

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_BLOCK,
    ST_DRAIN,
    ST_READ_BELOW,
    ST_READ_ABOVE,
    ST_WAIT,
    ST_CAPTURE,
    ST_SCAN,
    ST_SCAN_DRAIN,
    ST_PATH,
    ST_PATH_DRAIN,
    ST_DONE
  } state_e;

  state_e             state_r;
  logic   [LAG_W-1:0] peak_bin_r;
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
  logic                          scan_read;
  logic signed [      LAG_W-1:0] read_lag_r;  // lambda of the next read
  logic                          scan_valid_r;
  logic signed [      LAG_W-1:0] scan_lag_r;
  logic                          cmp_valid_r;
  logic signed [      LAG_W-1:0] cmp_lag_r;
  logic                          cmp_high_greater_r;
  logic                          cmp_high_equal_r;
  logic                          cmp_low_not_less_r;
  logic                          scan_hit;
  logic                          hit_r;
  logic signed [      LAG_W-1:0] earliest_lag_r;
  logic        [THRESHOLD_W-1:0] scaled_power;
  logic                          ram_en;
  logic                          ram_we;
  logic        [      LAG_W-1:0] ram_addr;
  logic        [    POWER_W-1:0] ram_rdata;

  always_comb begin
    ram_en   = pw_valid_r && i_rst_n;
    ram_we   = pw_valid_r;
    ram_addr = pw_bin_r;
    if (state_r == ST_READ_BELOW && i_rst_n) begin
      ram_en   = 1'b1;
      ram_we   = 1'b0;
      ram_addr = peak_bin_r - LAG_W'(1);
    end else if (state_r == ST_READ_ABOVE && i_rst_n) begin
      ram_en   = 1'b1;
      ram_we   = 1'b0;
      ram_addr = peak_bin_r + LAG_W'(1);
    end else if (scan_read && i_rst_n) begin
      ram_en   = 1'b1;
      ram_we   = 1'b0;
      ram_addr = read_lag_r + LAG_W'(o_backoff);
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
      peak_bin_r <= pw_bin_r;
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
          ST_CAPTURE:    state_r <= ST_SCAN;
          ST_SCAN: begin
            if (scan_hit || (read_lag_r == o_peak_lag)) begin
              state_r <= ST_SCAN_DRAIN;
              drain_r <= '0;
            end
          end
          ST_SCAN_DRAIN: begin
            drain_r <= drain_r + 3'd1;
            if (drain_r == 3'(SCAN_LATENCY)) begin
              state_r <= ST_PATH;
              drain_r <= '0;
            end
          end
          ST_PATH: begin
            drain_r <= drain_r + 3'd1;
            if (drain_r == 3'(PATH_READS - 1)) begin
              state_r <= ST_PATH_DRAIN;
              drain_r <= '0;
            end
          end
          ST_PATH_DRAIN: begin
            drain_r <= drain_r + 3'd1;
            if (drain_r == 3'd2) begin
              state_r <= ST_DONE;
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

  always_ff @(posedge i_clk) begin
    if (state_r == ST_READ_ABOVE) begin
      o_below <= ram_rdata;
    end
    if (state_r == ST_WAIT) begin
      o_above <= ram_rdata;
    end
  end

  // FIRST-PATH THRESHOLD
  // thr * p0 as four 16 x 8 products, formed while the neighbours are read.
  // The peak is final when the drain ends, six cycles before the first
  // compare, so the three stages of the sum are in time.
  logic [3:0][23:0] thr_part_r;
  logic [31:0] thr_lo_r;
  logic [31:0] thr_hi_r;
  logic [THRESHOLD_W-1:0] thr_power_r;

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < 4; part++) begin
      thr_part_r[part] <= 24'(i_fp_threshold) * 24'(o_peak[8*part+:8]);
    end
    thr_lo_r    <= {thr_part_r[1], 8'd0} + 32'(thr_part_r[0]);
    thr_hi_r    <= {thr_part_r[3], 8'd0} + 32'(thr_part_r[2]);
    thr_power_r <= {thr_hi_r + {16'd0, thr_lo_r[31:16]}, thr_lo_r[15:0]};
  end

  // EARLIEST TAP SCAN
  // Lags are read in increasing lambda from -W up to the peak, one per cycle,
  // and the first power at or above thr * p0 ends the scan. The peak itself
  // always passes, so every scan ends with a hit.
  assign scan_read = ((state_r == ST_SCAN) && !hit_r) || (state_r == ST_PATH);
  assign scaled_power = {ram_rdata, 16'd0};
  assign scan_hit = cmp_valid_r && (cmp_high_greater_r || (cmp_high_equal_r && cmp_low_not_less_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_valid_r <= 1'b0;
      cmp_valid_r  <= 1'b0;
      hit_r        <= 1'b0;
    end else begin
      scan_valid_r <= (state_r == ST_SCAN) && !hit_r && !scan_hit;
      cmp_valid_r  <= scan_valid_r && !hit_r && !scan_hit;
      if (state_r == ST_CAPTURE) begin
        hit_r <= 1'b0;
      end else if (scan_hit) begin
        hit_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_CAPTURE) begin
      read_lag_r <= -i_window;
    end else if (state_r == ST_SCAN_DRAIN && drain_r == 3'(SCAN_LATENCY)) begin
      read_lag_r <= earliest_lag_r - LAG_W'(1);
    end else if (scan_read) begin
      read_lag_r <= read_lag_r + LAG_W'(1);
    end
    scan_lag_r         <= read_lag_r;
    cmp_lag_r          <= scan_lag_r;
    cmp_high_greater_r <= scaled_power[THRESHOLD_W-1:HALF_W] > thr_power_r[THRESHOLD_W-1:HALF_W];
    cmp_high_equal_r   <= scaled_power[THRESHOLD_W-1:HALF_W] == thr_power_r[THRESHOLD_W-1:HALF_W];
    cmp_low_not_less_r <= scaled_power[HALF_W-1:0] >= thr_power_r[HALF_W-1:0];
    if (scan_hit && !hit_r) begin
      earliest_lag_r <= cmp_lag_r;
    end
  end

  // PATH TAP
  // Powers of lambda_e - 1 .. lambda_e + 4. The path tap is the largest of
  // the middle four, the earliest on a tie, or the peak when it is among them.
  // The largest is kept as the powers arrive, one compare per cycle.
  logic        [NEAR_SLOTS-1:0][POWER_W-1:0] near_r;  // six used
  logic                                      near_valid_r;
  logic        [           2:0]              near_index_r;
  logic        [           2:0]              near_count_r;
  logic        [           2:0]              best_index_r;
  logic        [   POWER_W-1:0]              best_power_r;
  logic        [           2:0]              path_index;
  logic        [           1:0]              peak_offset;
  logic signed [     LAG_W-1:0]              peak_from_earliest;
  logic                                      near_middle;

  assign near_middle = (near_index_r >= 3'd1) && (near_index_r <= 3'd4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_valid_r <= 1'b0;
    end else begin
      near_valid_r <= (state_r == ST_PATH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCAN_DRAIN) begin
      near_count_r <= '0;
    end else if (state_r == ST_PATH) begin
      near_count_r <= near_count_r + 3'd1;
    end
    near_index_r <= near_count_r;
    if (near_valid_r) begin
      near_r[near_index_r] <= ram_rdata;
    end
    if (near_valid_r && near_middle && ((near_index_r == 3'd1) || (ram_rdata > best_power_r))) begin
      best_index_r <= near_index_r;
      best_power_r <= ram_rdata;
    end
  end

  assign peak_from_earliest = o_peak_lag - earliest_lag_r;
  assign peak_offset = peak_from_earliest[1:0];
  assign path_index = ((peak_from_earliest >= 11'sd0) && (peak_from_earliest <= 11'sd3)) ?
      3'(peak_offset) + 3'd1 : best_index_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DONE) begin
      o_path_lag   <= earliest_lag_r + LAG_W'(path_index) - LAG_W'(1);
      o_path_mid   <= near_r[path_index];
      o_path_below <= near_r[path_index-3'd1];
      o_path_above <= near_r[path_index+3'd1];
    end
  end

  // The block exponent scales every lag alike
  logic unused_fields;

  assign unused_fields = ^{i_bin.disc, i_bin.partial, i_bin.exponent};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_write_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_READ_BELOW || state_r == ST_READ_ABOVE) |-> !pw_valid_r)
  else $error("cup_acq_cir: power write during the neighbour reads");

  a_scan_ends_on_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ST_SCAN_DRAIN) && (drain_r == 3'(SCAN_LATENCY)) |-> hit_r)
  else $error("cup_acq_cir: first-path scan ended without a tap above the threshold");

  a_total_covers_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_total >= TOTAL_W'(o_peak))
  else $error("cup_acq_cir: total below the peak");
`endif

endmodule
