// Wrap of the timing discriminator against a real-valued model, every backoff and a sweep of tau.
`timescale 1ns / 1ps
module tb_timing_wrap;
  import cup_pkg::*;

  localparam int unsigned IN_W = 26;
  localparam real PERIOD = 4096.0 / 12.0;  // samples
  localparam int TAU_LIMIT = 43690;  // Q8.8, half a period
  localparam int TAU_STEP = 97;
  localparam int BACKOFF_MAX = 511;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic signed [IN_W-1:0] in_value;
  logic out_valid;
  logic signed [TIMING_WRAPPED_W-1:0] out_value;

  cup_chest_wrap #(
      .IN_W(IN_W)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_value(in_value),
      .o_valid(out_valid),
      .o_value(out_value)
  );

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  int  errors;
  int  sent;
  int  checked;
  real worst;
  int  expected[$];

  task automatic fail(string message);
    errors++;
    if (errors < 30) $error("%s", message);
  endtask

  // OUTPUT CHECK
  // The output must equal the input modulo one period, within half an LSB,
  // and lie within half a period of zero.
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      int x;
      real got, distance;
      if (expected.size() == 0) begin
        fail("output without an input");
      end else begin
        x = expected.pop_front();
        got = real'(out_value) / 256.0;
        distance = got - real'(x) / 256.0;
        distance = distance - PERIOD * $floor(distance / PERIOD + 0.5);
        if (distance < 0.0) distance = -distance;
        if (distance > worst) worst = distance;
        if (distance > 0.5 / 256.0)
          fail($sformatf(
               "input %0d gave %0d, %.5f samples from it modulo the period", x, out_value, distance
               ));
        if ((got > PERIOD / 2.0 + 1.0 / 256.0) || (got < -PERIOD / 2.0 - 1.0 / 256.0))
          fail($sformatf("input %0d gave %0d, outside one period", x, out_value));
        checked++;
      end
    end
  end

  // Inputs change on the falling edge, so that no simulator's ordering of
  // one time step decides what the rising edge takes
  task automatic send(int x);
    in_valid = 1'b1;
    in_value = IN_W'(x);
    expected.push_back(x);
    sent++;
    @(negedge clk);
    in_valid = 1'b0;
    if ($urandom_range(0, 7) == 0) @(negedge clk);
  endtask

  // MAIN
  initial begin
    errors = 0;
    sent = 0;
    checked = 0;
    worst = 0.0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_value = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // every backoff the host may set, tau swept over half a period each side
    for (int b = 0; b <= BACKOFF_MAX; b++) begin
      for (int tau = -TAU_LIMIT; tau <= TAU_LIMIT; tau += TAU_STEP) send(tau - 256 * b);
      send(TAU_LIMIT - 256 * b);
      send(-TAU_LIMIT + 1 - 256 * b);
    end

    // every input near the branch edges and the lowest one the wrap takes
    for (int k = 0; k <= 1; k++) begin
      for (int d = -3; d <= 3; d++) send(-TAU_LIMIT - k * 87381 + d);
    end
    for (int d = 0; d <= 3; d++) send(-TAU_LIMIT - 174763 + d);

    repeat (6) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d inputs without an output", expected.size()));
    if (checked != sent) fail($sformatf("%0d outputs for %0d inputs", checked, sent));
    $display("timing wrap: %0d values, worst %.5f samples from the model", checked, worst);
    if (errors == 0) $display("PASS timing_wrap");
    else $error("FAIL timing_wrap with %0d errors", errors);
    $finish;
  end

endmodule
