// Self-checking testbench of the sample input stage.
module tb_ingest;
  import cup_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam count_t NEAR_FULL = 32'hffff_fff0;

  logic    clk;
  logic    rst_n;
  logic    rx_tvalid;
  logic    [31:0] rx_tdata;
  tstamp_t t;
  logic    accept;
  logic    sw_mark;
  slot_t   slot;
  count_t  gap_count;
  count_t  drop_count;
  count_t  fullscale_count;

  // model state
  slot_t   exp_slot;
  count_t  exp_gap;
  count_t  exp_drop;
  count_t  exp_fullscale;
  int unsigned errors;
  int unsigned slots_seen;
  int unsigned gaps_seen;
  int unsigned drops_seen;
  int unsigned marks_seen;

  cup_ingest dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rx_tvalid      (rx_tvalid),
      .i_rx_tdata       (rx_tdata),
      .i_t              (t),
      .i_accept         (accept),
      .i_sw_mark        (sw_mark),
      .o_slot           (slot),
      .o_gap_count      (gap_count),
      .o_drop_count     (drop_count),
      .o_fullscale_count(fullscale_count)
  );

  // CLOCK
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic logic is_fullscale(logic [15:0] value);
    return (value == 16'h7fff) || (value == 16'h8000);
  endfunction

  function automatic count_t sat_inc(count_t value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // STIMULUS
  // Samples are random with full-scale values mixed in, TVALID and accept
  // change in runs so that both long and single-cycle gaps occur.
  task automatic drive_cycle(int unsigned valid_pct, int unsigned accept_pct);
    logic [15:0] i_part;
    logic [15:0] q_part;
    i_part = 16'($urandom);
    q_part = 16'($urandom);
    case ($urandom_range(
        0, 15
    ))
      0: i_part = 16'h7fff;
      1: q_part = 16'h8000;
      2: i_part = 16'h8000;
      3: q_part = 16'h7fff;
      default: ;
    endcase
    rx_tvalid <= ($urandom_range(0, 99) < valid_pct);
    rx_tdata  <= {q_part, i_part};
    if ($urandom_range(0, 63) == 0) accept <= ($urandom_range(0, 99) < accept_pct);
    sw_mark <= ($urandom_range(0, 499) == 0);
    t <= t + 64'h1_0000 + 64'($urandom_range(0, 3));
  endtask

  // MODEL AND CHECK
  // The model sees the inputs of cycle c and predicts the outputs of cycle c + 1.
  always @(posedge clk) begin
    if (rst_n) begin
      if (slot !== exp_slot) begin
        errors++;
        if (errors < 10) $error("slot %p expected %p", slot, exp_slot);
      end
      if ((gap_count !== exp_gap) || (drop_count !== exp_drop) ||
          (fullscale_count !== exp_fullscale)) begin
        errors++;
        if (errors < 10)
          $error(
              "counts gap %0d drop %0d fullscale %0d expected %0d %0d %0d",
              gap_count,
              drop_count,
              fullscale_count,
              exp_gap,
              exp_drop,
              exp_fullscale
          );
      end
      if (slot.valid) slots_seen++;
      if (slot.valid && slot.gap) gaps_seen++;
      if (slot.sw) marks_seen++;
    end
    if (!rst_n) begin
      exp_slot      <= '0;
      exp_gap       <= '0;
      exp_drop      <= '0;
      exp_fullscale <= '0;
    end else begin
      exp_slot.valid <= accept;
      exp_slot.gap   <= accept && !rx_tvalid;
      exp_slot.sw    <= sw_mark;
      exp_slot.data  <= (accept && rx_tvalid) ? rx_tdata : '0;
      exp_slot.t     <= t;
      if (accept && !rx_tvalid) exp_gap <= sat_inc(exp_gap);
      if (!accept && rx_tvalid) begin
        exp_drop <= sat_inc(exp_drop);
        drops_seen++;
      end
      if (rx_tvalid && (is_fullscale(rx_tdata[15:0]) || is_fullscale(rx_tdata[31:16])))
        exp_fullscale <= sat_inc(exp_fullscale);
    end
  end

  // Counters are placed just below saturation to check that they stop.
  // The input is held idle in the cycle before the jump, because the design's
  // counter assertions would otherwise see the forced step as a miscount.
  task automatic preload_counters();
    logic accept_before;
    accept_before = accept;
    @(posedge clk);
    rx_tvalid <= 1'b0;
    accept <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    force dut.gap_count_r = NEAR_FULL;
    force dut.drop_count_r = NEAR_FULL;
    force dut.fullscale_count_r = NEAR_FULL;
    exp_gap = NEAR_FULL;
    exp_drop = NEAR_FULL;
    exp_fullscale = NEAR_FULL;
    @(posedge clk);
    accept <= accept_before;
    drive_cycle(50, 50);
    #0.1;
    release dut.gap_count_r;
    release dut.drop_count_r;
    release dut.fullscale_count_r;
  endtask

  initial begin
    errors = 0;
    slots_seen = 0;
    gaps_seen = 0;
    drops_seen = 0;
    marks_seen = 0;
    rst_n = 1'b0;
    sw_mark = 1'b0;
    rx_tvalid = 1'b0;
    rx_tdata = '0;
    accept = 1'b0;
    t = 64'($urandom) << 16;
    repeat (4) @(posedge clk);

    // traffic from the first cycle after reset
    rst_n <= 1'b1;
    accept <= 1'b1;
    rx_tvalid <= 1'b1;
    repeat (CYCLES / 4) begin
      @(posedge clk);
      drive_cycle(90, 80);
    end

    // reset in mid-traffic, then traffic in its first cycle
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      drive_cycle(90, 80);
    end
    rst_n <= 1'b1;
    repeat (CYCLES / 4) begin
      @(posedge clk);
      drive_cycle(50, 50);
    end

    // saturation
    preload_counters();
    repeat (CYCLES / 4) begin
      @(posedge clk);
      drive_cycle(50, 50);
    end
    if ((gap_count != '1) || (drop_count != '1) || (fullscale_count != '1)) begin
      errors++;
      $error("counters did not saturate");
    end

    // mostly closed, sparse input
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 4) begin
      @(posedge clk);
      drive_cycle(20, 10);
    end
    @(posedge clk);

    if (slots_seen == 0 || gaps_seen == 0 || drops_seen == 0 || marks_seen == 0) begin
      errors++;
      $error("traffic did not reach every case");
    end
    $display("tb_ingest slots %0d gaps %0d drops %0d marks %0d errors %0d", slots_seen, gaps_seen,
             drops_seen, marks_seen, errors);
    if (errors != 0) $fatal(1, "tb_ingest FAILED");
    $display("tb_ingest PASSED");
    $finish;
  end

endmodule
