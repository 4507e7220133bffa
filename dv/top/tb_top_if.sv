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
endinterface
