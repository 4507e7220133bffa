// Switch testbench on the two-chain build.
module tb_switch_dual;

  tb_switch #(.RX_CHAINS(2)) u_tb ();

endmodule
