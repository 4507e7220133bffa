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

  localparam int unsigned NETLIST_CHAINS = 2;

  // SAMPLE INPUTS
  // A testbench of fewer chains than the netlist leaves the other inputs idle.
  logic [NETLIST_CHAINS-1:0]       rx_tvalid;
  logic [NETLIST_CHAINS-1:0][31:0] rx_tdata;

  always_comb begin
    rx_tvalid                = '0;
    rx_tdata                 = '0;
    rx_tvalid[RX_CHAINS-1:0] = i_rx_tvalid;
    rx_tdata[RX_CHAINS-1:0]  = i_rx_tdata;
  end

  // PROBES
  // The netlist keeps the unit boundaries, so the nets between units are read
  // at unit ports. An escaped instance name takes no index, so each chain of
  // the netlist is named once here.
  cup_pkg::slot_t      chain_slot       [NETLIST_CHAINS];
  cup_pkg::eslot_t     chain_eph_eslot  [NETLIST_CHAINS];
  cup_pkg::eslot_t     chain_derot_eslot[NETLIST_CHAINS];
  cup_pkg::txs_t       chain_txs        [NETLIST_CHAINS];
  cup_pkg::mode_e      chain_mode       [NETLIST_CHAINS];
  cup_pkg::tstamp_t    chain_preamble_t [NETLIST_CHAINS];
  cup_pkg::loop_corr_t chain_loop       [NETLIST_CHAINS];

  assign chain_slot[0]        = u_netlist.\g_chain[0].u_chain .u_ingest.o_slot;
  assign chain_eph_eslot[0]   = u_netlist.\g_chain[0].u_chain .u_ephem.o_eslot;
  assign chain_derot_eslot[0] = u_netlist.\g_chain[0].u_chain .u_derot.o_eslot;
  assign chain_txs[0]         = u_netlist.\g_chain[0].u_chain .u_resamp.o_txs;
  assign chain_mode[0]        = cup_pkg::mode_e'(u_netlist.\g_chain[0].u_chain .o_mode);
  assign chain_preamble_t[0]  = u_netlist.\g_chain[0].u_chain .o_preamble_t;
  assign chain_loop[0]        = u_netlist.\g_chain[0].u_chain .u_derot.i_loop;

  assign chain_slot[1]        = u_netlist.\g_chain[1].u_chain .u_ingest.o_slot;
  assign chain_eph_eslot[1]   = u_netlist.\g_chain[1].u_chain .u_ephem.o_eslot;
  assign chain_derot_eslot[1] = u_netlist.\g_chain[1].u_chain .u_derot.o_eslot;
  assign chain_txs[1]         = u_netlist.\g_chain[1].u_chain .u_resamp.o_txs;
  assign chain_mode[1]        = cup_pkg::mode_e'(u_netlist.\g_chain[1].u_chain .o_mode);
  assign chain_preamble_t[1]  = u_netlist.\g_chain[1].u_chain .o_preamble_t;
  assign chain_loop[1]        = u_netlist.\g_chain[1].u_chain .u_derot.i_loop;

  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_chain
    tb_gate_chain_probe u_chain (
        .i_slot       (chain_slot[c]),
        .i_eph_eslot  (chain_eph_eslot[c]),
        .i_derot_eslot(chain_derot_eslot[c]),
        .i_txs        (chain_txs[c]),
        .i_mode       (chain_mode[c]),
        .i_preamble_t (chain_preamble_t[c]),
        .i_loop       (chain_loop[c])
    );
  end

  // The netlist is synthesized from the default build
  initial begin
    assert (RX_CHAINS >= 1 && RX_CHAINS <= NETLIST_CHAINS)
    else
      $fatal(
          1,
          "the netlist has %0d receive chains, the testbench asks for %0d",
          NETLIST_CHAINS,
          RX_CHAINS
      );
  end

  // NETLIST
  cup_rx_top_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pps        (i_pps),
      .i_rx_tvalid  (rx_tvalid),
      .i_rx_tdata   (rx_tdata),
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
