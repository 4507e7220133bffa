// Reset of the synthesized receiver from an unknown power-up state.
module tb_gate_reset #(
    parameter int unsigned RESET_CYCLES = 64
);

  localparam int unsigned CHECK_CYCLES = 2000;
  localparam int unsigned READ_TIMEOUT = 64;
  localparam logic [15:0] ID_ADDR = 16'h000;
  localparam logic [31:0] ID_VALUE = 32'h4355_0001;

  logic               clk;
  logic               rst_n;
  logic               llr_tvalid;
  logic        [47:0] llr_tdata;
  logic               llr_tlast;
  logic        [31:0] llr_tuser;
  logic               apb_psel;
  logic               apb_penable;
  logic        [15:0] apb_paddr;
  logic               apb_pready;
  logic        [31:0] apb_prdata;
  logic               apb_pslverr;
  logic               irq;
  logic               obs_valid;
  logic        [31:0] obs_data;
  logic        [11:0] obs_bin;
  logic        [23:0] obs_tag;
  logic               obs_chain;

  int unsigned        failures;
  int unsigned        checked_cycles;
  bit                 checking;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  cup_rx_top dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_pps        (1'b0),
      .i_rx_tvalid  ('0),
      .i_rx_tdata   ('0),
      .o_llr_tvalid (llr_tvalid),
      .i_llr_tready (1'b1),
      .o_llr_tdata  (llr_tdata),
      .o_llr_tlast  (llr_tlast),
      .o_llr_tuser  (llr_tuser),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (1'b0),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (32'h0),
      .i_apb_pstrb  (4'h0),
      .i_apb_pprot  (3'h0),
      .o_apb_pready (apb_pready),
      .o_apb_prdata (apb_prdata),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq),
      .o_obs_valid  (obs_valid),
      .o_obs_data   (obs_data),
      .o_obs_bin    (obs_bin),
      .o_obs_tag    (obs_tag),
      .o_obs_chain  (obs_chain)
  );

  // CONTROL OUTPUTS AFTER RESET
  always @(posedge clk) begin
    if (checking) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown({llr_tvalid, apb_pready, irq, obs_valid, obs_chain})) begin
        failures <= failures + 1;
        $error(
            "cycle %0d after reset: control output unknown (tvalid %b pready %b irq %b obs_valid %b)",
            checked_cycles, llr_tvalid, apb_pready, irq, obs_valid);
      end
      if (llr_tvalid === 1'b1 && $isunknown(llr_tlast)) begin
        failures <= failures + 1;
        $error("cycle %0d after reset: TLAST unknown with TVALID high", checked_cycles);
      end
      if (apb_pready === 1'b1 && $isunknown(apb_pslverr)) begin
        failures <= failures + 1;
        $error("cycle %0d after reset: PSLVERR unknown with PREADY high", checked_cycles);
      end
    end
  end

  // APB READ
  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    int unsigned wait_cycles;
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_paddr   <= addr;
    @(posedge clk);
    apb_penable <= 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (apb_pready !== 1'b1 && wait_cycles < READ_TIMEOUT);
    if (apb_pready !== 1'b1) begin
      failures++;
      $error("read of 0x%03h: no PREADY within %0d cycles", addr, READ_TIMEOUT);
    end
    data = apb_prdata;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] id;
    failures       = 0;
    checked_cycles = 0;
    checking       = 1'b0;
    rst_n          = 1'b0;
    apb_psel       = 1'b0;
    apb_penable    = 1'b0;
    apb_paddr      = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    checking <= 1'b1;

    apb_read(ID_ADDR, id);
    if (id !== ID_VALUE) begin
      failures++;
      $error("ID reads 0x%08h, expected 0x%08h", id, ID_VALUE);
    end

    repeat (CHECK_CYCLES) @(posedge clk);
    if (checked_cycles < CHECK_CYCLES) begin
      failures++;
      $error("only %0d cycles checked", checked_cycles);
    end
    if (failures != 0) $fatal(1, "FAIL: %0d checks failed", failures);
    $display("PASS: control outputs known for %0d cycles after reset, ID 0x%08h", checked_cycles,
             id);
    $finish;
  end

endmodule
