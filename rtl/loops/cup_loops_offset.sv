// Wrapped timing error of each record and the per-frame update of the timing-loop offset.
module cup_loops_offset
  import cup_pkg::*;
#(
    parameter int unsigned ERROR_W  = 18,
    parameter int unsigned TIMING_W = TIMING_WRAPPED_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,       // switch
    input  logic                        i_accept,      // record taken into the pending register
    input  logic signed  [TIMING_W-1:0] i_timing,      // wrap(tau - B), Q9.8
    input  logic         [ FRAME_W-1:0] i_frame,
    input  logic                        i_take,        // the timing loop takes the pending record
    input  logic                        i_acq_load,
    input  logic signed  [        31:0] i_acq_offset,  // b, Q16.16
    // The profile's statistics beyond the first path are for the metrics
    /* verilator lint_off UNUSEDSIGNAL */
    input  prof_result_t                i_prof,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed  [ ERROR_W-1:0] o_error,       // e, Q8.8, four cycles after i_accept
    output logic         [        15:0] o_error_mag,   // |e|, five cycles after i_accept
    output logic signed  [        31:0] o_offset,      // b, Q16.16
    output logic                        o_load,        // b replaced by a profile result
    output logic signed  [        31:0] o_path_error   // d_m - B of that result, Q16.16
);

  localparam int unsigned WIDE_W = 34;
  localparam int unsigned MAG_W = WIDE_W - 1;
  localparam int unsigned RECORDS_W = 8;

  // The period 4096/12 samples is not a whole number of 2^-16 units. We
  // round it and wrap into the symmetric range below, which keeps the error
  // of the period under 2^-17 samples per wrap.
  localparam logic signed [WIDE_W-1:0] PERIOD = WIDE_W'(22369621);
  localparam logic signed [WIDE_W-1:0] HALF = WIDE_W'(11184810);

  typedef logic signed [WIDE_W-1:0] wide_t;

  // OFFSET
  logic signed [       31:0] offset_r;
  logic                      offset_load;
  wide_t                     offset_new;

  // ERROR PIPELINE
  logic        [FRAME_W-1:0] frame_r;
  wide_t                     slope_r;
  wide_t                     diff_r;
  wide_t                     slope_d_r;
  wide_t                     diff_d_r;
  wide_t                     slope_minus_r;
  wide_t                     slope_plus_r;
  wide_t                     diff_minus_r;
  wide_t                     diff_plus_r;
  logic                      above_r;
  logic                      below_r;
  wide_t                     error_wide_r;
  wide_t                     value_r;  // v = b + e
  logic signed [ERROR_W-1:0] error_r;
  logic        [       15:0] error_mag_r;
  wide_t                     slope_in;

  assign slope_in = wide_t'(i_timing) <<< 8;

  // Reset the record registers, because the timing lock compare reads the
  // error magnitude before the first record.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
      slope_r <= '0;
      diff_r  <= '0;
    end else if (i_accept) begin
      frame_r <= i_frame;
      slope_r <= slope_in;
      diff_r  <= slope_in - wide_t'(offset_r);
    end
  end

  // wrap candidates
  always_ff @(posedge i_clk) begin
    above_r       <= diff_r > HALF;
    below_r       <= diff_r < -HALF;
    diff_d_r      <= diff_r;
    diff_minus_r  <= diff_r - PERIOD;
    diff_plus_r   <= diff_r + PERIOD;
    slope_d_r     <= slope_r;
    slope_minus_r <= slope_r - PERIOD;
    slope_plus_r  <= slope_r + PERIOD;
  end

  always_ff @(posedge i_clk) begin
    if (above_r) begin
      error_wide_r <= diff_minus_r;
      value_r      <= slope_minus_r;
    end else if (below_r) begin
      error_wide_r <= diff_plus_r;
      value_r      <= slope_plus_r;
    end else begin
      error_wide_r <= diff_d_r;
      value_r      <= slope_d_r;
    end
  end

  // round to Q8.8
  always_ff @(posedge i_clk) begin
    error_r     <= ERROR_W'((error_wide_r + wide_t'(128)) >>> 8);
    error_mag_r <= error_r[ERROR_W-1] ? 16'(-error_r) : 16'(error_r);
  end

  assign o_error     = error_r;
  assign o_error_mag = error_mag_r;

  // FRAME SUMS
  // Two slots by the frame's low bit, so that the records of the next frame
  // accumulate while the profile of this one is evaluated. A slot is
  // restarted by the first record of another frame.
  wide_t [1:0]                sum_r;
  logic  [1:0][RECORDS_W-1:0] count_r;
  logic  [1:0][  FRAME_W-1:0] slot_frame_r;
  logic                       take_slot;
  logic                       take_same;
  logic                       prof_slot;
  logic                       prof_hit;
  logic                       job_start;

  assign take_slot = frame_r[0];
  assign take_same = (count_r[take_slot] != '0) && (slot_frame_r[take_slot] == frame_r);
  assign prof_slot = i_prof.frame[0];
  assign prof_hit  = i_prof.valid && i_prof.found && (count_r[prof_slot] != '0) &&
      (slot_frame_r[prof_slot] == i_prof.frame);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_acq_load) begin
      count_r <= '0;
    end else begin
      if (i_take) begin
        if (take_same) begin
          count_r[take_slot] <= count_r[take_slot] + RECORDS_W'(count_r[take_slot] != '1);
        end else begin
          count_r[take_slot] <= RECORDS_W'(1);
        end
      end
      if (job_start) begin
        count_r[prof_slot] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r        <= '0;
      slot_frame_r <= '0;
    end else if (i_take) begin
      sum_r[take_slot]        <= take_same ? sum_r[take_slot] + value_r : value_r;
      slot_frame_r[take_slot] <= frame_r;
    end
  end

  // UPDATE JOB
  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_MAGNITUDE,
    JOB_START,
    JOB_DIVIDE,
    JOB_SIGN,
    JOB_PATH,
    JOB_BACKOFF,
    JOB_WRAP
  } job_e;

  job_e                        job_r;
  logic                        job_negative_r;
  wide_t                       job_value_r;
  logic        [RECORDS_W-1:0] job_count_r;
  logic signed [         31:0] job_path_r;
  logic        [BACKOFF_W-1:0] job_backoff_r;
  logic signed [         31:0] path_error_r;
  logic                        div_start;
  logic                        div_done;
  logic        [    MAG_W-1:0] div_quo;
  logic                        job_abort;

  assign job_abort = i_clear || i_acq_load;
  assign job_start = prof_hit && (job_r == JOB_IDLE) && !job_abort;
  assign div_start = (job_r == JOB_START);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_abort) begin
      job_r <= JOB_IDLE;
    end else begin
      case (job_r)
        JOB_IDLE: if (job_start) job_r <= JOB_MAGNITUDE;
        JOB_MAGNITUDE: job_r <= JOB_START;
        JOB_START: job_r <= JOB_DIVIDE;
        JOB_DIVIDE: if (div_done) job_r <= JOB_SIGN;
        JOB_SIGN: job_r <= JOB_PATH;
        JOB_PATH: job_r <= JOB_BACKOFF;
        JOB_BACKOFF: job_r <= JOB_WRAP;
        JOB_WRAP: if (offset_load) job_r <= JOB_IDLE;
        default: job_r <= JOB_IDLE;
      endcase
    end
  end

  // mean, then the mean less d_m - B, then the wrap one period per cycle
  always_ff @(posedge i_clk) begin
    case (job_r)
      JOB_IDLE: begin
        if (job_start) begin
          job_value_r    <= sum_r[prof_slot];
          job_negative_r <= sum_r[prof_slot][WIDE_W-1];
          job_count_r    <= count_r[prof_slot];
          job_path_r     <= i_prof.mean_path;
          job_backoff_r  <= i_prof.backoff;
        end
      end
      JOB_MAGNITUDE: job_value_r <= job_negative_r ? -job_value_r : job_value_r;
      JOB_SIGN: job_value_r <= job_negative_r ? -wide_t'(div_quo) : wide_t'(div_quo);
      JOB_PATH: begin
        job_value_r  <= job_value_r - wide_t'(job_path_r);
        path_error_r <= job_path_r - (32'(job_backoff_r) <<< 16);
      end
      JOB_BACKOFF: job_value_r <= job_value_r + (wide_t'(job_backoff_r) <<< 16);
      JOB_WRAP: begin
        if (job_value_r > HALF) begin
          job_value_r <= job_value_r - PERIOD;
        end else if (job_value_r < -HALF) begin
          job_value_r <= job_value_r + PERIOD;
        end
      end
      default: ;
    endcase
  end

  cup_div #(
      .DIVIDEND_W(MAG_W),
      .DIVISOR_W (RECORDS_W)
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_abort   (job_abort),
      .i_start   (div_start),
      .i_dividend(job_value_r[MAG_W-1:0]),
      .i_divisor (job_count_r),
      .o_done    (div_done),
      .o_quotient(div_quo)
  );

  assign offset_load = (job_r == JOB_WRAP) && (job_value_r <= HALF) && (job_value_r >= -HALF);
  assign offset_new  = job_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      offset_r <= '0;
    end else if (i_acq_load) begin
      offset_r <= i_acq_offset;
    end else if (offset_load) begin
      offset_r <= 32'(offset_new);
    end
  end

  assign o_offset     = offset_r;
  assign o_load       = offset_load && !i_clear && !i_acq_load;
  assign o_path_error = path_error_r;

`ifndef SYNTHESIS
  a_error_wrapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> (error_wide_r <= HALF) && (error_wide_r >= -HALF))
  else $error("timing error left the wrap range");

  a_offset_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offset_load |-> (offset_new <= HALF) && (offset_new >= -HALF))
  else $error("new offset outside the wrap range");

  a_profile_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prof_hit |-> job_r == JOB_IDLE)
  else $error("profile result arrived while the previous offset update ran");

  a_magnitude_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job_r == JOB_DIVIDE) |-> !job_value_r[WIDE_W-1])
  else $error("frame sum magnitude overflows the divider");
`endif

endmodule
