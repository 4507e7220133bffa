// Random traffic through the FIFO check wrapper, for the simulation twins of its proofs.
module tb_fv_fifo;

  localparam int unsigned WIDTH = 4;
  localparam int unsigned CYCLES = 20000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             push;
  logic [WIDTH-1:0] data;
  logic             pop;
  logic             track;
  int               tracked_out = 0;
  int               full_pushes = 0;

  always #1 clk = !clk;

  fv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(3)
  ) u_fv3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (data),
      .i_pop  (pop),
      .i_track(track)
  );

  fv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(4)
  ) u_fv4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (data),
      .i_pop  (pop),
      .i_track(track)
  );

  // EVENT COUNTS
  always_ff @(posedge clk) begin
    tracked_out <= tracked_out + int'(u_fv3.track_out) + int'(u_fv4.track_out);
    if (rst_n && push && u_fv3.full) full_pushes <= full_pushes + 1;
  end

  // STIMULUS
  // Inputs change on the falling edge, away from the sampling edge.
  // Push and pop rates drift between phases so both full and empty are held
  initial begin
    int push_pct;
    int pop_pct;
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    data  = '0;
    track = 1'b0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        push_pct = $urandom_range(10, 90);
        pop_pct  = $urandom_range(10, 90);
      end
      rst_n = !(cycle % 3001 == 3000);
      push  = $urandom_range(99) < push_pct;
      pop   = $urandom_range(99) < pop_pct;
      data  = WIDTH'($urandom);
      track = $urandom_range(3) == 0;
      @(negedge clk);
    end
    if (tracked_out < 1000 || full_pushes < 100) begin
      $error("too few checked events: %0d tracked words, %0d pushes into full", tracked_out,
             full_pushes);
    end
    $display("tb_fv_fifo: %0d tracked words checked, %0d pushes into full", tracked_out,
             full_pushes);
    $finish;
  end

endmodule
