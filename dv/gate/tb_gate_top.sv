// Synthesized receiver under the name and probes that the chain testbench expects.
module cup_rx_top #(
    parameter int unsigned RX_CHAINS = 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_pps,
    input  logic [RX_CHAINS-1:0]       i_rx_tvalid,
    input  logic [RX_CHAINS-1:0][31:0] i_rx_tdata,
    output logic                       o_llr_tvalid,
    input  logic                       i_llr_tready,
    output logic [         47:0]       o_llr_tdata,
    output logic                       o_llr_tlast,
    output logic [         31:0]       o_llr_tuser,
    input  logic                       i_apb_psel,
    input  logic                       i_apb_penable,
    input  logic                       i_apb_pwrite,
    input  logic [         15:0]       i_apb_paddr,
    input  logic [         31:0]       i_apb_pwdata,
    input  logic [          3:0]       i_apb_pstrb,
    input  logic [          2:0]       i_apb_pprot,
    output logic                       o_apb_pready,
    output logic [         31:0]       o_apb_prdata,
    output logic                       o_apb_pslverr,
    output logic                       o_irq,
    output logic                       o_obs_valid,
    output logic [         31:0]       o_obs_data,
    output logic [         11:0]       o_obs_bin,
    output logic [         23:0]       o_obs_tag,
    output logic                       o_obs_chain
);

  // PROBES
  // The netlist keeps the unit boundaries, so the nets between units are read
  // at unit ports. The probes read chain 0.
  cup_pkg::slot_t   slot;
  cup_pkg::eslot_t  eph_eslot;
  cup_pkg::eslot_t  derot_eslot;
  cup_pkg::txs_t    txs;
  cup_pkg::mode_e   mode;
  cup_pkg::tstamp_t preamble_t;

  assign slot        = u_netlist.\g_chain[0].u_chain .u_ingest.o_slot;
  assign eph_eslot   = u_netlist.\g_chain[0].u_chain .u_ephem.o_eslot;
  assign derot_eslot = u_netlist.\g_chain[0].u_chain .u_derot.o_eslot;
  assign txs         = u_netlist.\g_chain[0].u_chain .u_resamp.o_txs;
  assign mode        = cup_pkg::mode_e'(u_netlist.\g_chain[0].u_chain .o_mode);
  assign preamble_t  = u_netlist.\g_chain[0].u_chain .o_preamble_t;

  tb_gate_loop_probe u_derot (.i_loop(u_netlist.\g_chain[0].u_chain .u_derot.i_loop));

  // The netlist is synthesized from the default build
  initial begin
    assert (RX_CHAINS == 2)
    else $fatal(1, "the netlist has two receive chains, the testbench asks for %0d", RX_CHAINS);
  end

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
      .o_obs_tag    (o_obs_tag),
      .o_obs_chain  (o_obs_chain)
  );

endmodule
