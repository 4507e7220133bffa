// Scope that shows the chain testbench the loop correction taken by the derotator.
module tb_gate_loop_probe (
    input cup_pkg::loop_corr_t i_loop
);
endmodule
