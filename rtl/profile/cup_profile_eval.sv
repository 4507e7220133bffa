// Group evaluation: floor, threshold, kept taps and the first-path centroid of one group's powers.
module cup_profile_eval
  import cup_pkg::*;
  import cup_profile_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic        [           15:0] i_threshold,
    output logic                          o_rd_en,
    output logic        [     WORD_W-1:0] o_rd_addr,
    input  acc_t        [WORD_POINTS-1:0] i_rd_data,
    // multiplier and divider lent by the arrival block
    output logic                          o_mul_start,
    output logic        [           63:0] o_mul_value,
    output logic        [           15:0] o_mul_factor,
    input  logic                          i_mul_done,
    input  logic        [           79:0] i_mul_product,
    output logic                          o_div_start,
    output logic        [           63:0] o_div_dividend,
    output logic        [           30:0] o_div_divisor,
    input  logic                          i_div_done,
    input  logic        [           63:0] i_div_quotient,
    output logic                          o_busy,
    output logic                          o_done,
    output logic                          o_found,
    output logic                          o_outside,
    output logic signed [           31:0] o_first_path,
    output logic signed [           31:0] o_last_tap,
    output logic        [           31:0] o_kept_power
);

  localparam int unsigned FLOOR_SUM_W = 51;
  localparam int unsigned FLOOR_LOW_W = 26;
  localparam int unsigned KEPT_SUM_W = 50;
  localparam int unsigned KEPT_LOW_W = 25;
  localparam int unsigned CENTROID_SUM_W = 32;
  localparam int unsigned SCAN_W = 11;
  localparam int unsigned KEPT_SCAN = SPAN_LAST + PATH_TAPS - SPAN_FIRST + 1;
  localparam int unsigned CENTROID_SCAN = 2 * CENTROID_TAPS + 1;
  localparam int unsigned THIRDS_W = 34;  // |lambda| * 2^23 / 3 below 2^34 over the span
  localparam int unsigned THIRDS_SHIFT = 6;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FLOOR,
    ST_FLOOR_MUL,
    ST_DIFF_LOW,
    ST_DIFF_HIGH,
    ST_THRESHOLD_MUL,
    ST_THRESHOLD_LOW,
    ST_THRESHOLD_HIGH,
    ST_KEPT,
    ST_CENTROID,
    ST_KEPT_MUL,
    ST_KEPT_LOW,
    ST_KEPT_HIGH,
    ST_CENTROID_DIV,
    ST_PATH_MUL,
    ST_PATH_ROUND,
    ST_PATH_SIGN,
    ST_LAST_MUL,
    ST_LAST_ROUND,
    ST_LAST_SIGN,
    ST_FINISH
  } state_e;

  state_e state_r;

  // BORROWED ARITHMETIC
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

  assign o_mul_start = mul_start;
  assign o_mul_value = mul_value;
  assign o_mul_factor = mul_factor;
  assign mul_done = i_mul_done;
  assign mul_product = i_mul_product;
  assign o_div_start = div_start;
  assign o_div_dividend = div_dividend;
  assign o_div_divisor = div_divisor;
  assign div_done = i_div_done;
  assign div_quotient = i_div_quotient;

  // TAP SCAN
  logic floor_done;
  logic kept_done;
  logic centroid_done;
  // Every scanned tap takes two cycles: its read in the first and its data
  // in the second, which the next two cycles then process in lanes of 20 bits.
  logic [SCAN_W:0] scan_r;
  logic phase_r;
  logic scanning;
  logic scan_last;
  logic [SCAN_W:0] scan_total;
  logic [LOG2-1:0] scan_origin;
  logic [LOG2-1:0] tap;

  assign scanning = state_r == ST_FLOOR || state_r == ST_KEPT || state_r == ST_CENTROID;

  always_comb begin
    scan_total = (SCAN_W + 1)'(POINTS);
    if (state_r == ST_KEPT) begin
      scan_total = (SCAN_W + 1)'(KEPT_SCAN);
    end else if (state_r == ST_CENTROID) begin
      scan_total = (SCAN_W + 1)'(CENTROID_SCAN);
    end
  end

  assign tap = scan_origin + scan_r[LOG2-1:0];
  assign scan_last = scan_r == scan_total;

  assign o_rd_en = scanning && !phase_r && !scan_last;
  assign o_rd_addr = tap_word(tap[WORD_W-1:0]);

  // Data of the tap read in the previous cycle
  logic data_valid_r;
  logic [1:0] half_r;
  tap_t lambda_r;
  logic [LOG2-1:0] tap_r;
  acc_t value_r;
  tap_t value_lambda_r;
  logic [LOG2-1:0] value_tap_r;
  logic value_valid_r;
  logic process_r;  // second cycle of a tap's processing

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !scanning) begin
      data_valid_r <= 1'b0;
      value_valid_r <= 1'b0;
      process_r <= 1'b0;
    end else begin
      data_valid_r <= o_rd_en;
      if (data_valid_r) begin
        value_valid_r <= 1'b1;
      end else if (process_r) begin
        value_valid_r <= 1'b0;
      end
      process_r <= value_valid_r && !process_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r         <= '0;
      lambda_r       <= '0;
      tap_r          <= '0;
      value_lambda_r <= '0;
      value_tap_r    <= '0;
    end else begin
      half_r   <= tap_quarter(tap);
      lambda_r <= tap_t'($signed(tap));
      tap_r    <= tap;
      if (data_valid_r) begin
        value_lambda_r <= lambda_r;
        value_tap_r    <= tap_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      value_r <= i_rd_data[half_r];
    end
  end

  logic scan_drained;

  assign scan_drained = scan_last && !data_valid_r && !value_valid_r;

  // A scan ends with its state, so every scan starts from zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !scanning || floor_done || kept_done) begin
      scan_r  <= '0;
      phase_r <= 1'b0;
    end else if (!scan_last) begin
      phase_r <= !phase_r;
      if (phase_r) begin
        scan_r <= scan_r + 1'b1;
      end
    end
  end

  // Lane flags of a 40-bit compare, taken in the first processing cycle
  function automatic logic [2:0] lanes(acc_t value, logic [ACC_W:0] bound);
    return {
      {1'b0, value[ACC_W-1:LANE_W]} > bound[ACC_W:LANE_W],
      {1'b0, value[ACC_W-1:LANE_W]} == bound[ACC_W:LANE_W],
      value[LANE_W-1:0] > bound[LANE_W-1:0]
    };
  endfunction

  function automatic logic greater(logic [2:0] flags);
    return flags[2] || (flags[1] && flags[0]);
  endfunction

  logic first_cycle;

  assign first_cycle = value_valid_r && !process_r;

  // FLOOR AND PEAK
  logic [FLOOR_LOW_W:0] floor_low_r;
  logic [FLOOR_SUM_W-FLOOR_LOW_W-1:0] floor_high_r;
  logic floor_tap_r;
  logic span_tap_r;
  acc_t peak_r;
  logic [2:0] peak_flags_r;
  logic value_in_floor;
  logic value_in_span;

  assign value_in_floor = value_tap_r >= LOG2'(FLOOR_FIRST) && value_tap_r <= LOG2'(FLOOR_LAST);
  assign value_in_span = value_lambda_r >= tap_t'(SPAN_FIRST) && value_lambda_r <= tap_t'(SPAN_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == ST_IDLE)) begin
      floor_low_r <= '0;
      floor_high_r <= '0;
      peak_r <= '0;
    end else if (state_r == ST_FLOOR) begin
      if (first_cycle) begin
        floor_tap_r  <= value_in_floor;
        span_tap_r   <= value_in_span;
        peak_flags_r <= lanes(value_r, {1'b0, peak_r});
        if (value_in_floor) begin
          floor_low_r <= {1'b0, floor_low_r[FLOOR_LOW_W-1:0]} + (FLOOR_LOW_W + 1)'(value_r[FLOOR_LOW_W-1:0]);
        end
      end
      if (process_r) begin
        if (floor_tap_r) begin
          floor_high_r <= floor_high_r + (FLOOR_SUM_W - FLOOR_LOW_W)'(value_r[ACC_W-1:FLOOR_LOW_W]) +
              (FLOOR_SUM_W - FLOOR_LOW_W)'(floor_low_r[FLOOR_LOW_W]);
          floor_low_r[FLOOR_LOW_W] <= 1'b0;
        end
        if (span_tap_r && greater(peak_flags_r)) begin
          peak_r <= value_r;
        end
      end
    end
  end

  // FLOOR, THRESHOLD
  acc_t floor_r;
  logic [LANE_W:0] diff_low_r;
  logic [LANE_W:0] diff_high;
  acc_t diff_r;
  logic diff_positive_r;
  logic [ACC_W:0] bound_r;  // f + floor(thr * (A_max - f))
  logic [LANE_W:0] bound_low_r;
  acc_t scaled_r;

  // KEPT TAPS
  logic [2:0] bound_flags_r;
  logic [2:0] path_flags_r;
  logic kept_any_r;
  tap_t earliest_r;
  tap_t latest_r;
  tap_t path_r;
  acc_t path_peak_r;
  logic outside_r;
  logic [SCAN_W-1:0] kept_count_r;
  logic [KEPT_LOW_W:0] kept_low_r;
  logic [KEPT_SUM_W-KEPT_LOW_W-1:0] kept_high_r;
  logic kept_carry_pending_r;
  logic [ACC_W-1:KEPT_LOW_W] kept_value_high_r;
  logic kept;
  logic in_path_window;

  assign kept = value_lambda_r <= tap_t'(SPAN_LAST) && greater(bound_flags_r);
  assign in_path_window = kept_any_r && value_lambda_r > earliest_r &&
      value_lambda_r <= earliest_r + tap_t'(PATH_TAPS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == ST_IDLE)) begin
      kept_any_r <= 1'b0;
      outside_r <= 1'b0;
      kept_count_r <= '0;
      kept_low_r <= '0;
      kept_high_r <= '0;
      kept_carry_pending_r <= 1'b0;
      earliest_r <= '0;
      latest_r <= '0;
      path_r <= '0;
      path_peak_r <= '0;
    end else begin
      kept_carry_pending_r <= 1'b0;
      if (kept_carry_pending_r) begin
        kept_high_r <= kept_high_r + (KEPT_SUM_W - KEPT_LOW_W)'(kept_value_high_r) +
            (KEPT_SUM_W - KEPT_LOW_W)'(kept_low_r[KEPT_LOW_W]);
        kept_low_r[KEPT_LOW_W] <= 1'b0;
      end
      if (state_r == ST_KEPT && first_cycle) begin
        bound_flags_r <= lanes(value_r, bound_r);
        path_flags_r  <= lanes(value_r, {1'b0, path_peak_r});
      end
      if (state_r == ST_KEPT && process_r) begin
        if (kept) begin
          kept_count_r <= kept_count_r + 1'b1;
          latest_r <= value_lambda_r;
          kept_low_r <= {1'b0, kept_low_r[KEPT_LOW_W-1:0]} + (KEPT_LOW_W + 1)'(value_r[KEPT_LOW_W-1:0]);
          kept_value_high_r <= value_r[ACC_W-1:KEPT_LOW_W];
          kept_carry_pending_r <= 1'b1;
          if (value_lambda_r < 0 || value_lambda_r > tap_t'(WINDOW_LAST)) begin
            outside_r <= 1'b1;
          end
          if (!kept_any_r) begin
            kept_any_r <= 1'b1;
            earliest_r <= value_lambda_r;
            path_r <= value_lambda_r;
            path_peak_r <= value_r;
          end
        end
        if (in_path_window && greater(path_flags_r)) begin
          path_r <= value_lambda_r;
          path_peak_r <= value_r;
        end
      end
    end
  end

  // CENTROID
  // q = max(A - f, 0) is cut to CENTROID_W significant bits of A_max - f, so
  // the sums stay within 32 bits.
  logic [CUT_SHIFT_W-1:0] shift_r;
  logic centroid_busy;
  logic [CENTROID_SUM_W-1:0] centroid_sum;
  logic signed [CENTROID_SUM_W-1:0] centroid_moment;
  logic signed [CENTROID_SUM_W-1:0] moment_magnitude;

  assign moment_magnitude = (centroid_moment < 0) ? -centroid_moment : centroid_moment;

  function automatic logic [CUT_SHIFT_W-1:0] cut_shift(acc_t value);
    logic [CUT_SHIFT_W-1:0] amount;
    amount = '0;
    for (int bit_index = CENTROID_W; bit_index < ACC_W; bit_index++) begin
      if (value[bit_index]) begin
        amount = CUT_SHIFT_W'(bit_index - CENTROID_W + 1);
      end
    end
    return amount;
  endfunction

  cup_profile_centroid u_centroid (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (state_r == ST_IDLE),
      .i_valid (state_r == ST_CENTROID && first_cycle),
      .i_value (value_r),
      .i_floor (floor_r),
      .i_offset(4'(value_lambda_r - path_r)),
      .i_shift (shift_r),
      .o_busy  (centroid_busy),
      .o_sum   (centroid_sum),
      .o_moment(centroid_moment)
  );

  // RESULT REGISTERS
  logic [KEPT_SUM_W-1:0] kept_sum;
  logic [KEPT_SUM_W-1:0] floor_times_count_r;
  logic [KEPT_LOW_W:0] kept_power_low_r;
  logic [KEPT_SUM_W-1:0] kept_power_r;
  logic signed [31:0] fraction_r;
  logic signed [31:0] path_delay_r;
  logic signed [31:0] last_delay_r;
  logic signed [31:0] first_path_r;
  logic [THIRDS_W-1:0] thirds_r;
  logic [THIRDS_W-THIRDS_SHIFT-1:0] thirds_rounded_r;
  logic found_r;
  logic entry_r;  // first cycle of a state that starts a multiply

  assign kept_sum = {kept_high_r, kept_low_r[KEPT_LOW_W-1:0]};

  function automatic logic signed [31:0] signed_q16(logic negative, logic [63:0] magnitude);
    logic [30:0] limited;
    limited = (magnitude > 64'h7FFF_FFFF) ? 31'h7FFF_FFFF : magnitude[30:0];
    return negative ? -$signed({1'b0, limited}) : $signed({1'b0, limited});
  endfunction

  // 2 lambda / 3 in Q16.16 from |lambda| * 2^23 / 3: round, then sign
  function automatic logic signed [31:0] with_sign(logic negative,
                                                   logic [THIRDS_W-THIRDS_SHIFT-1:0] magnitude);
    return negative ? -32'(magnitude) : 32'(magnitude);
  endfunction

  function automatic logic [15:0] magnitude16(tap_t value);
    return 16'(value < 0 ? 12'(-value) : value);
  endfunction

  // SEQUENCE
  assign diff_high = {1'b0, peak_r[ACC_W-1:LANE_W]} - {1'b0, floor_r[ACC_W-1:LANE_W]} -
      (LANE_W + 1)'(diff_low_r[LANE_W]);

  assign floor_done = state_r == ST_FLOOR && scan_drained && !process_r;
  assign kept_done = state_r == ST_KEPT && scan_drained && !process_r && !kept_carry_pending_r;
  assign centroid_done = state_r == ST_CENTROID && scan_drained && !process_r && !first_cycle &&
      !centroid_busy;

  always_comb begin
    mul_start = 1'b0;
    mul_value = '0;
    mul_factor = '0;
    div_start = 1'b0;
    div_dividend = '0;
    div_divisor = 31'd1;
    scan_origin = '0;
    case (state_r)
      ST_FLOOR: begin
        mul_start  = floor_done;
        mul_value  = 64'({floor_high_r, floor_low_r[FLOOR_LOW_W-1:0]});
        mul_factor = 16'(FLOOR_RECIP);
      end
      ST_THRESHOLD_MUL: begin
        mul_start  = entry_r && diff_positive_r;
        mul_value  = 64'(diff_r);
        mul_factor = i_threshold;
      end
      ST_KEPT: begin
        scan_origin = LOG2'(POINTS + SPAN_FIRST);
      end
      ST_CENTROID: begin
        scan_origin = path_r[LOG2-1:0] - LOG2'(CENTROID_TAPS);
        mul_start   = centroid_done;
        mul_value   = 64'(floor_r);
        mul_factor  = 16'(kept_count_r);
      end
      ST_KEPT_HIGH: begin
        div_start = centroid_sum != '0;
        div_dividend = 64'(moment_magnitude) << 17;
        div_divisor = 31'(centroid_sum) + 31'(centroid_sum << 1);
      end
      ST_PATH_MUL: begin
        mul_start  = entry_r;
        mul_value  = 64'(TWO_THIRDS);
        mul_factor = magnitude16(path_r);
      end
      ST_LAST_MUL: begin
        mul_start  = entry_r;
        mul_value  = 64'(TWO_THIRDS);
        mul_factor = magnitude16(latest_r);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      o_done  <= 1'b0;
      found_r <= 1'b0;
      entry_r <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            found_r <= 1'b0;
            state_r <= ST_FLOOR;
          end
        end
        ST_FLOOR: begin
          if (floor_done) begin
            state_r <= ST_FLOOR_MUL;
          end
        end
        ST_FLOOR_MUL: begin
          if (mul_done) begin
            floor_r <= acc_t'(mul_product >> FLOOR_SHIFT);
            state_r <= ST_DIFF_LOW;
          end
        end
        ST_DIFF_LOW: begin
          diff_low_r <= {1'b0, peak_r[LANE_W-1:0]} - {1'b0, floor_r[LANE_W-1:0]};
          state_r <= ST_DIFF_HIGH;
        end
        ST_DIFF_HIGH: begin
          diff_r <= {diff_high[LANE_W-1:0], diff_low_r[LANE_W-1:0]};
          diff_positive_r <= !diff_high[LANE_W] && {diff_high[LANE_W-1:0], diff_low_r[LANE_W-1:0]} != '0;
          state_r <= ST_THRESHOLD_MUL;
          entry_r <= 1'b1;
        end
        ST_THRESHOLD_MUL: begin
          if (entry_r) begin
            entry_r <= 1'b0;
            if (!diff_positive_r) begin
              state_r <= ST_FINISH;
            end
            shift_r <= cut_shift(diff_r);
          end else if (mul_done) begin
            scaled_r <= acc_t'(mul_product >> 16);
            state_r  <= ST_THRESHOLD_LOW;
          end
        end
        ST_THRESHOLD_LOW: begin
          bound_low_r <= {1'b0, floor_r[LANE_W-1:0]} + {1'b0, scaled_r[LANE_W-1:0]};
          state_r <= ST_THRESHOLD_HIGH;
        end
        ST_THRESHOLD_HIGH: begin
          bound_r <= {
            {1'b0, floor_r[ACC_W-1:LANE_W]} + {1'b0, scaled_r[ACC_W-1:LANE_W]} +
                (LANE_W + 1)'(bound_low_r[LANE_W]),
            bound_low_r[LANE_W-1:0]
          };
          state_r <= ST_KEPT;
        end
        ST_KEPT: begin
          if (kept_done) begin
            state_r <= kept_any_r ? ST_CENTROID : ST_FINISH;
          end
        end
        ST_CENTROID: begin
          if (centroid_done) begin
            state_r <= ST_KEPT_MUL;
          end
        end
        ST_KEPT_MUL: begin
          if (mul_done) begin
            floor_times_count_r <= KEPT_SUM_W'(mul_product);
            state_r <= ST_KEPT_LOW;
          end
        end
        ST_KEPT_LOW: begin
          kept_power_low_r <= {1'b0, kept_sum[KEPT_LOW_W-1:0]} -
              {1'b0, floor_times_count_r[KEPT_LOW_W-1:0]};
          state_r <= ST_KEPT_HIGH;
        end
        ST_KEPT_HIGH: begin
          kept_power_r <= {
            kept_sum[KEPT_SUM_W-1:KEPT_LOW_W] - floor_times_count_r[KEPT_SUM_W-1:KEPT_LOW_W] -
                (KEPT_SUM_W - KEPT_LOW_W)'(kept_power_low_r[KEPT_LOW_W]),
            kept_power_low_r[KEPT_LOW_W-1:0]
          };
          fraction_r <= '0;
          state_r <= (centroid_sum != '0) ? ST_CENTROID_DIV : ST_PATH_MUL;
          entry_r <= 1'b1;
        end
        ST_CENTROID_DIV: begin
          if (div_done) begin
            fraction_r <= signed_q16(centroid_moment < 0, div_quotient);
            state_r <= ST_PATH_MUL;
            entry_r <= 1'b1;
          end
        end
        ST_PATH_MUL: begin
          if (entry_r) begin
            entry_r <= 1'b0;
          end else if (mul_done) begin
            thirds_r <= mul_product[THIRDS_W-1:0];
            state_r  <= ST_PATH_ROUND;
          end
        end
        ST_PATH_ROUND: begin
          thirds_rounded_r <= (THIRDS_W - THIRDS_SHIFT)'((thirds_r + THIRDS_W'(32)) >> THIRDS_SHIFT);
          state_r <= ST_PATH_SIGN;
        end
        ST_PATH_SIGN: begin
          path_delay_r <= with_sign(path_r < 0, thirds_rounded_r);
          state_r <= ST_LAST_MUL;
          entry_r <= 1'b1;
        end
        ST_LAST_MUL: begin
          if (entry_r) begin
            entry_r <= 1'b0;
          end else if (mul_done) begin
            thirds_r <= mul_product[THIRDS_W-1:0];
            first_path_r <= path_delay_r + fraction_r;
            state_r <= ST_LAST_ROUND;
          end
        end
        ST_LAST_ROUND: begin
          thirds_rounded_r <= (THIRDS_W - THIRDS_SHIFT)'((thirds_r + THIRDS_W'(32)) >> THIRDS_SHIFT);
          state_r <= ST_LAST_SIGN;
        end
        ST_LAST_SIGN: begin
          last_delay_r <= with_sign(latest_r < 0, thirds_rounded_r);
          found_r <= 1'b1;
          state_r <= ST_FINISH;
        end
        ST_FINISH: begin
          state_r <= ST_IDLE;
          o_done  <= 1'b1;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_found = found_r;
  assign o_outside = found_r && outside_r;
  assign o_first_path = found_r ? first_path_r : '0;
  assign o_last_tap = found_r ? last_delay_r : '0;
  assign o_kept_power = !found_r ? '0 : (kept_power_r > KEPT_SUM_W'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF :
      kept_power_r[31:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_mul_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_start |-> !div_start);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> !data_valid_r);
  a_path_after_earliest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_CENTROID |-> path_r >= earliest_r && path_r <= earliest_r + tap_t'(PATH_TAPS));
  a_thirds_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_PATH_MUL || state_r == ST_LAST_MUL) && mul_done |-> mul_product[79:THIRDS_W] == '0);
  a_kept_inside_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && found_r |-> earliest_r <= latest_r && latest_r <= tap_t'(SPAN_LAST));
`endif

endmodule
