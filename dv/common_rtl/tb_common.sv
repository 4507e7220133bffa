// Random and corner-value test of the shared arithmetic against plain expressions.
`timescale 1ns / 1ps
module tb_common;
  import cup_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned SINE_TOLERANCE = 2;  // LSB, CORDIC angle and rounding error

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  // Every check counts, so a test that compares nothing fails
  int checks_div;
  int checks_abort;
  int checks_add;
  int checks_acc;
  int checks_mul;
  int checks_norm;
  int checks_sin;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // Corner values at both ends of a width, otherwise random
  function automatic logic [63:0] pick(int unsigned width);
    logic [63:0] mask;
    mask = (width >= 64) ? '1 : (64'd1 << width) - 64'd1;
    case ($urandom_range(
        7
    ))
      0: return mask;
      1: return 64'd1;
      2: return mask >> 1;
      3: return (mask >> $urandom_range(width - 1)) & random64();
      default: return random64() & mask;
    endcase
  endfunction

  // DIVIDERS
  // The narrow divider has the abort of the timing loop, the wide one the
  // widths of the delay profile.
  logic        div_abort;
  logic        div_start;
  logic [32:0] div_dividend;
  logic [ 7:0] div_divisor;
  logic        div_done;
  logic [32:0] div_quotient;
  logic        wide_start;
  logic [63:0] wide_dividend;
  logic [30:0] wide_divisor;
  logic        wide_done;
  logic [63:0] wide_quotient;

  cup_div #(
      .DIVIDEND_W(33),
      .DIVISOR_W (8)
  ) u_div (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_abort   (div_abort),
      .i_start   (div_start),
      .i_dividend(div_dividend),
      .i_divisor (div_divisor),
      .o_done    (div_done),
      .o_quotient(div_quotient)
  );

  cup_div #(
      .DIVIDEND_W(64),
      .DIVISOR_W (31)
  ) u_div_wide (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_abort   (1'b0),
      .i_start   (wide_start),
      .i_dividend(wide_dividend),
      .i_divisor (wide_divisor),
      .o_done    (wide_done),
      .o_quotient(wide_quotient)
  );

  // SPLIT ADDERS
  logic               add_valid;
  logic signed [63:0] add_a;
  logic signed [63:0] add_b;
  logic               add_out_valid;
  logic signed [63:0] add_sum;
  logic signed [55:0] sub_a;
  logic signed [55:0] sub_b;
  logic               sub_out_valid;
  logic signed [55:0] sub_difference;

  cup_add #(
      .WIDTH(64),
      .LOW_W(32)
  ) u_add (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(add_valid),
      .i_a    (add_a),
      .i_b    (add_b),
      .o_valid(add_out_valid),
      .o_sum  (add_sum)
  );

  cup_add #(
      .WIDTH   (56),
      .SUBTRACT(1'b1)
  ) u_sub (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(add_valid),
      .i_a    (sub_a),
      .i_b    (sub_b),
      .o_valid(sub_out_valid),
      .o_sum  (sub_difference)
  );

  // ACCUMULATORS
  // One as in the frame metrics, one as in the channel estimator's sums
  logic        acc_clear;
  logic        acc_valid;
  logic        acc_subtract;
  logic [31:0] acc_term;
  logic [50:0] acc_sum;
  logic [35:0] sacc_term;
  logic [47:0] sacc_sum;

  cup_acc #(
      .TERM_W (32),
      .SUM_W  (51),
      .LOW_W  (32),
      .SIGNED (1'b0),
      .SETTLED(1'b1)
  ) u_acc (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_clear   (acc_clear),
      .i_valid   (acc_valid),
      .i_subtract(1'b0),
      .i_term    (acc_term),
      .o_sum     (acc_sum)
  );

  cup_acc #(
      .TERM_W(36),
      .SUM_W (48)
  ) u_acc_signed (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_clear   (acc_clear),
      .i_valid   (acc_valid),
      .i_subtract(acc_subtract),
      .i_term    (sacc_term),
      .o_sum     (sacc_sum)
  );

  // CONJUGATE PRODUCT
  logic               mul_valid;
  logic               mul_flush;
  cplx16_t            mul_a;
  cplx16_t            mul_b;
  logic               mul_out_valid;
  logic signed [32:0] mul_re;
  logic signed [32:0] mul_im;

  cup_conj_mul u_mul (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(mul_valid),
      .i_flush(mul_flush),
      .i_a    (mul_a),
      .i_b    (mul_b),
      .o_valid(mul_out_valid),
      .o_re   (mul_re),
      .o_im   (mul_im)
  );

  // NORMALIZER
  logic               norm_take;
  logic signed [43:0] norm_re;
  logic signed [43:0] norm_im;
  logic signed [15:0] norm_out_re;
  logic signed [15:0] norm_out_im;

  cup_norm #(
      .IN_W (44),
      .OUT_W(16)
  ) u_norm (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_take (norm_take),
      .i_re   (norm_re),
      .i_im   (norm_im),
      .o_re   (norm_out_re),
      .o_im   (norm_out_im)
  );

  // SINE AND COSINE
  // The derotator's and the acquisition's configurations
  logic    [23:0] phase;
  sample_t        cos_18;
  sample_t        sin_18;
  sample_t        cos_16;
  sample_t        sin_16;

  cup_sincos #(
      .STAGES(18),
      .XY_W  (21)
  ) u_sincos_18 (
      .i_clk  (clk),
      .i_phase(phase),
      .o_cos  (cos_18),
      .o_sin  (sin_18)
  );

  cup_sincos #(
      .STAGES(16),
      .XY_W  (22)
  ) u_sincos_16 (
      .i_clk  (clk),
      .i_phase(phase),
      .o_cos  (cos_16),
      .o_sin  (sin_16)
  );

  // REFERENCE STATE
  // Inputs are driven and outputs read at the falling edge, so an input of
  // falling edge k shows at the output of an n-stage module at edge k + n.
  // The sine histories hold the phase of edge k - 1 - index.
  logic        [32:0] div_expected;
  int                 div_due;  // edge of the expected done, -1 when idle
  logic        [63:0] wide_expected;
  int                 wide_due;
  logic signed [63:0] add_history                                         [ 2];
  logic signed [55:0] sub_history                                         [ 2];
  logic               valid_history                                       [ 2];
  logic        [50:0] acc_model;
  logic        [47:0] sacc_model;
  int                 acc_idle;
  logic signed [32:0] mul_re_history                                      [ 2];
  logic signed [32:0] mul_im_history                                      [ 2];
  logic               mul_valid_history                                   [ 2];
  logic               flush_history;
  logic        [23:0] phase_history                                       [20];
  int                 norm_step;
  logic               norm_taken;

  function automatic logic [43:0] wide_random();
    logic [43:0] value;
    value = 44'(random64());
    return $signed(value) >>> $urandom_range(43);
  endfunction

  // Smallest right shift that brings both parts into OUT_W - 2 magnitude bits
  function automatic int unsigned fitting_shift(logic signed [43:0] re, logic signed [43:0] im);
    for (int unsigned shift = 0; shift < 44; shift++) begin
      logic signed [43:0] shifted_re;
      logic signed [43:0] shifted_im;
      shifted_re = re >>> shift;
      shifted_im = im >>> shift;
      if (shifted_re >= -44'sd16384 && shifted_re < 44'sd16384 &&
          shifted_im >= -44'sd16384 && shifted_im < 44'sd16384) begin
        return shift;
      end
    end
    return 44;
  endfunction

  task automatic check_sine(sample_t got, real expected, string name);
    real difference;
    difference = real'(got) - expected;
    if (difference > real'(SINE_TOLERANCE) || difference < -real'(SINE_TOLERANCE)) begin
      fail($sformatf("%s %0d, expected %.2f", name, got, expected));
    end
  endtask

  // STIMULUS AND CHECKS
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;

      // dividers: done on the expected edge only, with the true quotient
      if (div_done !== (cycle == div_due)) begin
        fail($sformatf("divider done %b, expected on edge %0d", div_done, div_due));
      end
      if (div_done && div_quotient !== div_expected) begin
        fail($sformatf("quotient %0d, expected %0d", div_quotient, div_expected));
      end
      if (div_done) begin
        checks_div++;
        div_due = -1;
      end
      if (wide_done !== (cycle == wide_due)) begin
        fail($sformatf("wide divider done %b, expected on edge %0d", wide_done, wide_due));
      end
      if (wide_done && wide_quotient !== wide_expected) begin
        fail($sformatf("wide quotient %0d, expected %0d", wide_quotient, wide_expected));
      end
      if (wide_done) begin
        checks_div++;
        wide_due = -1;
      end

      // adders: two stages
      if (add_out_valid !== valid_history[1] || sub_out_valid !== valid_history[1]) begin
        fail("adder valid out of step");
      end
      if (valid_history[1]) begin
        checks_add++;
        if (add_sum !== add_history[1]) begin
          fail($sformatf("sum %0d, expected %0d", add_sum, add_history[1]));
        end
        if (sub_difference !== sub_history[1]) begin
          fail($sformatf("difference %0d, expected %0d", sub_difference, sub_history[1]));
        end
      end

      // accumulators: the settled sum every edge, the register pair once idle
      checks_acc++;
      if (acc_sum !== acc_model) begin
        fail($sformatf("settled sum %0h, expected %0h", acc_sum, acc_model));
      end
      if (acc_idle >= 1 && sacc_sum !== sacc_model) begin
        fail($sformatf("signed sum %0h, expected %0h", sacc_sum, sacc_model));
      end

      // conjugate product: two stages, a flush drops both in flight
      if (mul_out_valid !== mul_valid_history[1]) begin
        fail("product valid out of step");
      end
      if (mul_valid_history[1]) begin
        checks_mul++;
        if (mul_re !== mul_re_history[1] || mul_im !== mul_im_history[1]) begin
          fail($sformatf(
               "product %0d %0d, expected %0d %0d",
               mul_re,
               mul_im,
               mul_re_history[1],
               mul_im_history[1]
               ));
        end
      end

      // normalizer: a pair is held for four edges and taken on the third
      if (norm_step == 3 && norm_taken) begin
        int unsigned shift;
        shift = fitting_shift(norm_re, norm_im);
        checks_norm++;
        if (norm_out_re !== 16'(norm_re >>> shift) || norm_out_im !== 16'(norm_im >>> shift)) begin
          fail($sformatf(
               "normalized %0d %0d, expected shift %0d of %0d %0d",
               norm_out_re,
               norm_out_im,
               shift,
               norm_re,
               norm_im
               ));
        end
      end

      // sine and cosine against the real functions
      if (cycle > 20) begin
        real angle;
        angle = 2.0 * 3.14159265358979 * real'(phase_history[19]) / 16777216.0;
        check_sine(cos_18, 32760.0 * $cos(angle), "cos of 18 stages");
        check_sine(sin_18, 32760.0 * $sin(angle), "sin of 18 stages");
        angle = 2.0 * 3.14159265358979 * real'(phase_history[17]) / 16777216.0;
        check_sine(cos_16, 32760.0 * $cos(angle), "cos of 16 stages");
        check_sine(sin_16, 32760.0 * $sin(angle), "sin of 16 stages");
        checks_sin++;
      end
    end

    // NEXT INPUTS
    div_start  = 1'b0;
    div_abort  = 1'b0;
    wide_start = 1'b0;
    if (rst_n && div_due >= 0 && $urandom_range(199) == 0) begin
      div_abort = 1'b1;
      div_due   = -1;
      checks_abort++;
    end else if (rst_n && div_due < 0 && $urandom_range(3) == 0) begin
      div_start    = 1'b1;
      div_dividend = 33'(pick(33));
      div_divisor  = 8'(pick(8));
      if (div_divisor == '0) begin
        div_divisor = 8'd1;
      end
      div_expected = div_dividend / div_divisor;
      div_due      = cycle + 34;
    end
    if (rst_n && wide_due < 0 && $urandom_range(3) == 0) begin
      wide_start    = 1'b1;
      wide_dividend = pick(64);
      wide_divisor  = 31'(pick(31));
      if (wide_divisor == '0) begin
        wide_divisor = 31'd1;
      end
      wide_expected = wide_dividend / 64'(wide_divisor);
      wide_due      = cycle + 65;
    end

    add_valid        = rst_n && ($urandom_range(3) != 0);
    add_a            = pick(64);
    add_b            = pick(64);
    sub_a            = 56'(pick(56));
    sub_b            = 56'(pick(56));
    valid_history[1] = valid_history[0];
    valid_history[0] = add_valid;
    add_history[1]   = add_history[0];
    add_history[0]   = add_a + add_b;
    sub_history[1]   = sub_history[0];
    sub_history[0]   = sub_a - sub_b;

    // bursts of terms with clears between them
    acc_clear        = rst_n && ($urandom_range(299) == 0);
    acc_valid        = rst_n && ($urandom_range(2) != 0) && (cycle % 64 < 48);
    acc_subtract     = $urandom_range(1);
    acc_term         = 32'(pick(32));
    sacc_term        = 36'(pick(36));
    if (acc_clear) begin
      acc_model  = '0;
      sacc_model = '0;
    end
    if (acc_valid) begin
      logic [47:0] term_wide;
      term_wide  = 48'($signed(sacc_term));
      acc_model  = acc_model + 51'(acc_term);
      sacc_model = acc_subtract ? sacc_model - term_wide : sacc_model + term_wide;
    end
    acc_idle             = (acc_valid || acc_clear) ? 0 : acc_idle + 1;

    mul_valid            = rst_n && ($urandom_range(3) != 0);
    mul_flush            = rst_n && ($urandom_range(49) == 0);
    mul_a.i              = sample_t'(pick(16));
    mul_a.q              = sample_t'(pick(16));
    mul_b.i              = sample_t'(pick(16));
    mul_b.q              = sample_t'(pick(16));
    mul_valid_history[1] = mul_valid_history[0] && !mul_flush;
    mul_valid_history[0] = mul_valid && !mul_flush;
    mul_re_history[1]    = mul_re_history[0];
    mul_im_history[1]    = mul_im_history[0];
    mul_re_history[0]    = 33'(mul_a.i * mul_b.i) + 33'(mul_a.q * mul_b.q);
    mul_im_history[0]    = 33'(mul_a.q * mul_b.i) - 33'(mul_a.i * mul_b.q);

    norm_step            = (norm_step + 1) % 4;
    if (norm_step == 0) begin
      norm_re = wide_random();
      norm_im = wide_random();
    end
    norm_take = rst_n && (norm_step == 2);
    norm_taken = norm_take || (norm_taken && norm_step == 3);

    phase = 24'(pick(24));
    for (int index = 19; index > 0; index--) begin
      phase_history[index] = phase_history[index-1];
    end
    phase_history[0] = phase;
  end

  // RUN
  initial begin
    rst_n    = 1'b0;
    errors   = 0;
    cycle    = 0;
    div_due  = -1;
    wide_due = -1;
    acc_model = '0;
    sacc_model = '0;
    acc_idle = 0;
    norm_step = 0;
    norm_taken = 1'b0;
    valid_history = '{default: 1'b0};
    mul_valid_history = '{default: 1'b0};
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    @(negedge clk);
    $display("checks: %0d quotients (%0d aborts), %0d sums, %0d accumulator edges, %0d products,",
             checks_div, checks_abort, checks_add, checks_acc, checks_mul);
    $display("        %0d normalized pairs, %0d sine and cosine edges", checks_norm, checks_sin);
    if (checks_div < 100 || checks_abort < 10 || checks_add < 1000 || checks_acc < 1000 ||
        checks_mul < 1000 || checks_norm < 1000 || checks_sin < 1000) begin
      $error("too few checks");
    end
    if (errors != 0) begin
      $error("%0d mismatches", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
