// Fixed-length register delay line with reset.
module cup_eq_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [DEPTH-1:0][WIDTH-1:0] stage_r;
  logic [DEPTH-1:0][WIDTH-1:0] stage_nxt;

  // SHIFT
  always_comb begin
    stage_nxt[0] = i_data;
    for (int i = 1; i < DEPTH; i++) begin
      stage_nxt[i] = stage_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= stage_nxt;
    end
  end

  assign o_data = stage_r[DEPTH-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $error("cup_eq_delay: DEPTH must be at least 1");
  end
`endif

endmodule
