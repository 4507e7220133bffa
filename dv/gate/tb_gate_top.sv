// Synthesized receiver under the name and probes that the chain testbench expects.
module cup_rx_top (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_pps,
    input  logic        i_rx_tvalid,
    input  logic [31:0] i_rx_tdata,
    output logic        o_llr_tvalid,
    input  logic        i_llr_tready,
    output logic [47:0] o_llr_tdata,
    output logic        o_llr_tlast,
    output logic [31:0] o_llr_tuser,
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [15:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic        o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pslverr,
    output logic        o_irq,
    output logic        o_obs_valid,
    output logic [31:0] o_obs_data,
    output logic [11:0] o_obs_bin,
    output logic [23:0] o_obs_tag
);

  // PROBES
  // The netlist keeps the unit boundaries, so the nets between units are read at unit ports.
  cup_pkg::slot_t     slot;
  cup_pkg::eslot_t    eph_eslot;
  cup_pkg::eslot_t    derot_eslot;
  cup_pkg::txs_t      txs;
  cup_pkg::mode_e     mode;
  cup_pkg::tstamp_t   preamble_t;

  assign slot        = u_netlist.u_ingest.o_slot;
  assign eph_eslot   = u_netlist.u_ephem.o_eslot;
  assign derot_eslot = u_netlist.u_derot.o_eslot;
  assign txs         = u_netlist.u_resamp.o_txs;
  assign mode        = cup_pkg::mode_e'(u_netlist.u_switch.o_mode);
  assign preamble_t  = u_netlist.u_resamp.o_preamble_t;

  tb_gate_loop_probe u_derot (.i_loop(u_netlist.u_derot.i_loop));

  // NETLIST
  cup_rx_top_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pps        (i_pps),
      .i_rx_tvalid  (i_rx_tvalid),
      .i_rx_tdata   (i_rx_tdata),
      .o_llr_tvalid (o_llr_tvalid),
      .i_llr_tready (i_llr_tready),
      .o_llr_tdata  (o_llr_tdata),
      .o_llr_tlast  (o_llr_tlast),
      .o_llr_tuser  (o_llr_tuser),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_pready (o_apb_pready),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq        (o_irq),
      .o_obs_valid  (o_obs_valid),
      .o_obs_data   (o_obs_data),
      .o_obs_bin    (o_obs_bin),
      .o_obs_tag    (o_obs_tag)
  );

endmodule
