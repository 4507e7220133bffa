// Delay line of the SDF stages, in flops when short and in a one-port RAM otherwise.
module cup_fft_delay #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 40
) (
    input  logic             i_clk,
    /* verilator lint_off UNUSEDSIGNAL */  // only the RAM form has control state
    input  logic             i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data    // entry pushed DEPTH pushes ago
);

  import cup_fft_pkg::*;

  if (DEPTH < RAM_DELAY_MIN) begin : g_flops

    // SHIFT REGISTER
    logic [WIDTH-1:0] line_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_push) begin
        line_r[0] <= i_data;
        for (int i = 1; i < DEPTH; i++) begin
          line_r[i] <= line_r[i-1];
        end
      end
    end

    assign o_data = line_r[DEPTH-1];

  end else begin : g_ram

    // The RAM holds two entries a word. Even pushes read the word needed by the
    // next pair and odd pushes write the pair just taken, so the one port sees
    // at most one access a push.
    localparam int unsigned WORDS = DEPTH / 2;
    localparam int unsigned ADDR_W = $clog2(WORDS);
    localparam int unsigned COUNT_W = $clog2(DEPTH);

    logic [COUNT_W-1:0] count_r;
    logic [ADDR_W-1:0] word;
    logic lane;
    logic read_pending_r;
    logic [2*WIDTH-1:0] next_word_r;
    logic [WIDTH-1:0] high_r;
    logic [WIDTH-1:0] new_low_r;
    logic ram_en;
    logic ram_we;
    logic [ADDR_W-1:0] ram_addr;
    logic [2*WIDTH-1:0] ram_wdata;
    logic [2*WIDTH-1:0] ram_rdata;

    assign word = count_r[COUNT_W-1:1];
    assign lane = count_r[0];

    // RAM ACCESS
    assign ram_en = i_push;
    assign ram_we = lane;
    assign ram_addr = lane ? word : word + 1'b1;
    assign ram_wdata = {i_data, new_low_r};

    cup_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(2 * WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata)
    );

    // CONTROL
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
        read_pending_r <= 1'b0;
      end else begin
        if (i_push) begin
          count_r <= count_r + 1'b1;
        end
        read_pending_r <= i_push && !lane;
      end
    end

    // WORD REGISTERS
    always_ff @(posedge i_clk) begin
      if (read_pending_r) begin
        next_word_r <= ram_rdata;
      end
      if (i_push && !lane) begin
        high_r <= next_word_r[2*WIDTH-1:WIDTH];
        new_low_r <= i_data;
      end
    end

    assign o_data = lane ? high_r : next_word_r[WIDTH-1:0];

    // ASSERTIONS
`ifndef SYNTHESIS
    // The prefetch needs a free cycle between a read and the next even push
    a_prefetch_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> !(i_push && !lane))
    else $error("cup_fft_delay: even push right after a read");
`endif

  end

endmodule
