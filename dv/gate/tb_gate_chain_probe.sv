// Scope that shows the chain testbench the unit streams of one netlist chain.
module tb_gate_chain_probe (
    input cup_pkg::slot_t      i_slot,
    input cup_pkg::eslot_t     i_eph_eslot,
    input cup_pkg::eslot_t     i_derot_eslot,
    input cup_pkg::txs_t       i_txs,
    input cup_pkg::mode_e      i_mode,
    input cup_pkg::tstamp_t    i_preamble_t,
    input cup_pkg::loop_corr_t i_loop
);

  // Names of the chain RTL, which the testbench reads
  cup_pkg::slot_t   slot;
  cup_pkg::eslot_t  eph_eslot;
  cup_pkg::eslot_t  derot_eslot;
  cup_pkg::txs_t    txs;
  cup_pkg::mode_e   mode;
  cup_pkg::tstamp_t preamble_t;

  assign slot        = i_slot;
  assign eph_eslot   = i_eph_eslot;
  assign derot_eslot = i_derot_eslot;
  assign txs         = i_txs;
  assign mode        = i_mode;
  assign preamble_t  = i_preamble_t;

  tb_gate_loop_probe u_derot (.i_loop(i_loop));

endmodule
