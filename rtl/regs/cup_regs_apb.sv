// APB4 slave front end of the register file.
module cup_regs_apb
  import cup_pkg::*;
  import cup_reg_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  reg_addr_t                 i_paddr,
    input  reg_data_t                 i_pwdata,
    input  logic      [   STRB_W-1:0] i_pstrb,
    output logic                      o_pready,
    output reg_data_t                 o_prdata,
    output logic                      o_pslverr,
    input  logic      [RX_CHAINS-1:0] i_dp_active,  // chain commands refused
    input  chain_t                    i_sw_chain,   // chain named by SW_CFG
    output logic                      o_common,     // access to the common block
    output logic      [RX_CHAINS-1:0] o_window,     // access to a chain window
    output logic                      o_wr_en,
    output reg_addr_t                 o_wr_addr,
    output reg_data_t                 o_wr_data,
    output reg_data_t                 o_wr_mask,
    output logic                      o_rd_en,
    output reg_addr_t                 o_rd_addr,
    input  reg_data_t                 i_rd_data
);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_WRITE = 2'd1,
    ST_READ  = 2'd2,
    ST_DONE  = 2'd3
  } state_e;

  state_e state_r;
  state_e state_nxt;
  reg_addr_t addr_r;
  window_t window_r;
  logic unmapped_r;
  logic read_only_r;
  logic derot_cmd_r;
  logic sw_cmd_r;
  logic common_r;
  logic [RX_CHAINS-1:0] select_r;
  logic pready_r;
  logic pready_nxt;
  reg_data_t prdata_r;
  logic derot_refused;
  logic sw_refused;
  logic write_error;
  logic error;
  logic setup;
  access_e access;
  reg_addr_t offset;
  window_t window;
  logic common;

  // SETUP DECODE
  // The address is kept as its offset in the page, with the page as a select
  assign setup  = i_psel && !i_penable;
  assign access = reg_window_access(i_paddr, RX_CHAINS);
  assign offset = {{WINDOW_W{1'b0}}, i_paddr[WINDOW_LSB-1:2], 2'b00};
  assign window = i_paddr[WINDOW_LSB+:WINDOW_W];
  assign common = reg_common(offset);

  always_ff @(posedge i_clk) begin
    if (setup && (state_r == ST_IDLE)) begin
      addr_r      <= offset;
      window_r    <= window;
      unmapped_r  <= (access == ACC_NONE);
      read_only_r <= (access == ACC_RO);
      derot_cmd_r <= (offset == ADDR_DEROT_CMD);
      sw_cmd_r    <= (offset == ADDR_SW_CMD);
      common_r    <= (access != ACC_NONE) && common;
      for (int c = 0; c < RX_CHAINS; c++) begin
        select_r[c] <= (access != ACC_NONE) && !common && (window == window_t'(c));
      end
    end
  end

  assign o_common = common_r;
  assign o_window = select_r;

  // STATE
  always_comb begin
    state_nxt  = state_r;
    pready_nxt = 1'b0;
    case (state_r)
      ST_IDLE: begin
        if (setup) begin
          state_nxt  = i_pwrite ? ST_WRITE : ST_READ;
          pready_nxt = i_pwrite;
        end
      end
      ST_WRITE: state_nxt = ST_IDLE;
      ST_READ: begin
        state_nxt  = ST_DONE;
        pready_nxt = 1'b1;
      end
      ST_DONE:  state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      pready_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      pready_r <= pready_nxt;
    end
  end

  // WRITE
  // DEROT_CMD is refused in its own chain's datapath reset, SW_CMD in that
  // of the chain SW_CFG names, if the build has that chain
  assign derot_refused = derot_cmd_r && |(select_r & i_dp_active);

  always_comb begin
    sw_refused = 1'b0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (sw_cmd_r && (i_sw_chain == chain_t'(c)) && i_dp_active[c]) sw_refused = 1'b1;
    end
  end

  assign write_error = unmapped_r || read_only_r || derot_refused || sw_refused;
  assign error = (state_r == ST_WRITE) ? write_error : unmapped_r;

  assign o_wr_en = (state_r == ST_WRITE) && !write_error;
  assign o_wr_addr = addr_r;
  assign o_wr_data = i_pwdata;
  assign o_wr_mask = reg_strobe_mask(i_pstrb);

  // READ
  assign o_rd_en = (state_r == ST_READ);
  assign o_rd_addr = addr_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_READ) begin
      prdata_r <= unmapped_r ? '0 : i_rd_data;
    end
  end

  // RESPONSE
  // Gated so that no transfer completes in the first cycle of a reset
  assign o_pready  = pready_r && i_rst_n;
  assign o_prdata  = (state_r == ST_DONE) ? prdata_r : '0;
  assign o_pslverr = o_pready && error;

  // ASSERTIONS
  property p_access_follows_setup;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE) |-> (i_psel && i_penable);
  endproperty
  a_access_follows_setup :
  assert property (p_access_follows_setup)
  else $error("APB access phase without PSEL and PENABLE");

  property p_addr_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_IDLE) |-> ((offset == addr_r) && (window == window_r));
  endproperty
  a_addr_stable :
  assert property (p_addr_stable)
  else $error("APB address changed inside a transfer");

  property p_ready_one_cycle;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready;
  endproperty
  a_ready_one_cycle :
  assert property (p_ready_one_cycle)
  else $error("PREADY held for more than one cycle");

  property p_read_wait;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_READ) |-> !o_pready;
  endproperty
  a_read_wait :
  assert property (p_read_wait)
  else $error("read completed without its wait state");

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready)
  else $error("PREADY high after a reset cycle");

  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE) |-> $onehot0(
      {common_r, select_r}
  ))
  else $error("access selects more than one block");

  a_mapped_selects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != ST_IDLE) |-> (unmapped_r == !(common_r || (|select_r))))
  else $error("mapped access without a block, or unmapped access with one");

  a_absent_window_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pready && (32'(window_r) >= RX_CHAINS)) |-> o_pslverr)
  else $error("access to the window of an absent chain completed without PSLVERR");

  a_common_in_page_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pready && (window_r != '0) && reg_common(
      addr_r
  )) |-> o_pslverr)
  else $error("common offset outside the first page completed without PSLVERR");

  a_refused_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pready && (state_r == ST_WRITE) && (derot_refused || sw_refused)) |-> o_pslverr)
  else $error("chain command completed in its datapath reset without PSLVERR");

endmodule
