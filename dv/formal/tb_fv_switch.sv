// Random control inputs to the mode-machine check wrapper, for the simulation twins of its proofs.
module tb_fv_switch;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;
  logic enable;
  logic acq_bypass;
  logic comb_init;
  int   changes = 0;
  int   anchors = 0;
  int   track_exits = 0;

  always #1 clk = !clk;

  fv_switch u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_acq_bypass(acq_bypass),
      .i_comb_init (comb_init)
  );

  fv_switch #(
      .EXIT_BOUND(3)
  ) u_fv_bound3 (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_acq_bypass(acq_bypass),
      .i_comb_init (comb_init)
  );

  // EVENT COUNTS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      changes     <= changes + int'(u_fv.changed);
      anchors     <= anchors + int'(u_fv.anchor);
      track_exits <= track_exits + int'(u_fv.changed && u_fv.mode_r == cup_pkg::MODE_TRACK);
    end
  end

  // STIMULUS
  // Enable and bypass are held for runs, comb init pulses, and the datapath
  // reset comes now and then, sometimes for a single cycle.
  initial begin
    int enable_run;
    rst_n      = 1'b0;
    enable     = 1'b0;
    acq_bypass = 1'b0;
    comb_init  = 1'b0;
    enable_run = 0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (enable_run == 0) begin
        enable     = ($urandom_range(3) != 0);
        enable_run = $urandom_range(1, 12);
      end
      enable_run--;
      if ($urandom_range(15) == 0) begin
        acq_bypass = !acq_bypass;
      end
      comb_init = ($urandom_range(7) == 0);
      rst_n     = ($urandom_range(199) != 0);
      @(negedge clk);
    end
    if (changes < 1000 || anchors < 200 || track_exits < 100) begin
      $error("too few checked events: %0d changes, %0d anchors, %0d TRACK exits", changes, anchors,
             track_exits);
    end
    $display("tb_fv_switch: %0d mode changes, %0d anchors, %0d TRACK exits checked", changes,
             anchors, track_exits);
    $finish;
  end

endmodule
