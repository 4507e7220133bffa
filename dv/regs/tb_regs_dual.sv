// Two-chain build of the register-file testbench.
module tb_regs_dual;

  tb_regs #(.RX_CHAINS(2)) u_tb ();

endmodule
