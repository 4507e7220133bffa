// Host-side bus and reset interface of the top-level testbench.
interface tb_host_if (
    input logic clk
);
  logic rst_n;
  longint cycle;  // cycles since the first reset release
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic sink_hold;  // forces TREADY low
  logic mid_packet;  // an LLR packet has started and not ended
  bit busy;  // a host transfer owns the bus

  // The bus goes idle at the falling edge after a transfer, unless the next
  // one has started. Verilator 5.052 commits two nonblocking writes of one
  // variable in one time step in source order, so the idle of one transfer and
  // the setup of the next must never meet in the edge that ends the first.
  always @(negedge clk)
    if (!busy && psel === 1'b1) begin
      psel <= 0;
      penable <= 0;
      pwrite <= 0;
      paddr <= 0;
      pwdata <= 0;
      pstrb <= 0;
      pprot <= 0;
    end
endinterface
