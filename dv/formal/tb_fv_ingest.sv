// Random input traffic through the ingest check wrapper, for the simulation twins of its proofs.
module tb_fv_ingest;

  import cup_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic           clk = 1'b0;
  logic           rst_n;
  logic           tvalid;
  logic    [31:0] tdata;
  tstamp_t        t;
  logic           accept;
  int             data_slots = 0;
  int             drops = 0;
  int             gaps = 0;

  always #1 clk = !clk;

  fv_ingest u_fv (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_rx_tvalid(tvalid),
      .i_rx_tdata (tdata),
      .i_t        (t),
      .i_accept   (accept)
  );

  // EVENT COUNTS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      data_slots <= data_slots + int'(accept && tvalid);
      drops      <= drops + int'(!accept && tvalid);
      gaps       <= gaps + int'(accept && !tvalid);
    end
  end

  // Full-scale and ordinary sample values
  function automatic logic [15:0] pick_value();
    case ($urandom_range(
        7
    ))
      0: return 16'h7FFF;
      1: return 16'h8000;
      default: return 16'($urandom);
    endcase
  endfunction

  // STIMULUS
  // T advances by a rate near one sample (Q48.16) and jumps only while the
  // chain is closed. Inputs change on the falling edge.
  initial begin
    int valid_pct;
    int accept_run;
    rst_n      = 1'b0;
    tvalid     = 1'b0;
    tdata      = '0;
    t          = {32'h1234_5678, 32'hFFFF_0000};
    accept     = 1'b0;
    accept_run = 0;
    valid_pct  = 90;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 400 == 0) begin
        valid_pct = $urandom_range(20, 100);
      end
      if (accept_run == 0) begin
        accept     = !accept;
        accept_run = $urandom_range(1, 60);
      end
      accept_run--;
      rst_n  = !(cycle % 2503 == 2500);
      tvalid = $urandom_range(99) < valid_pct;
      tdata  = {pick_value(), pick_value()};
      if (accept) begin
        t = t + tstamp_t'($urandom_range(65536 - 20, 65536 + 20));
      end else begin
        t = t + tstamp_t'($urandom) - tstamp_t'($urandom);
      end
      @(negedge clk);
    end
    if (data_slots < 1000 || drops < 1000 || gaps < 500) begin
      $error("too few checked events: %0d data slots, %0d drops, %0d gaps", data_slots, drops,
             gaps);
    end
    $display("tb_fv_ingest: %0d data slots, %0d drops, %0d gaps checked", data_slots, drops, gaps);
    $finish;
  end

endmodule
