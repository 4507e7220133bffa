// APB4 slave front end of the register file.
module cup_regs_apb
  import cup_reg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_psel,
    input  logic                   i_penable,
    input  logic                   i_pwrite,
    input  reg_addr_t              i_paddr,
    input  reg_data_t              i_pwdata,
    input  logic      [STRB_W-1:0] i_pstrb,
    output logic                   o_pready,
    output reg_data_t              o_prdata,
    output logic                   o_pslverr,
    input  logic                   i_dp_active,  // chain commands refused
    output logic                   o_wr_en,
    output reg_addr_t              o_wr_addr,
    output reg_data_t              o_wr_data,
    output reg_data_t              o_wr_mask,
    output logic                   o_rd_en,
    output reg_addr_t              o_rd_addr,
    input  reg_data_t              i_rd_data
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
  logic unmapped_r;
  logic read_only_r;
  logic chain_cmd_r;
  logic pready_r;
  logic pready_nxt;
  reg_data_t prdata_r;
  logic write_error;
  logic error;
  logic setup;
  access_e access;

  // SETUP DECODE
  assign setup  = i_psel && !i_penable;
  assign access = reg_access(i_paddr);

  always_ff @(posedge i_clk) begin
    if (setup && (state_r == ST_IDLE)) begin
      addr_r      <= {i_paddr[ADDR_W-1:2], 2'b00};
      unmapped_r  <= (access == ACC_NONE);
      read_only_r <= (access == ACC_RO);
      chain_cmd_r <= reg_chain_cmd(i_paddr);
    end
  end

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
  assign write_error = unmapped_r || read_only_r || (chain_cmd_r && i_dp_active);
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
      (state_r != ST_IDLE) |-> ({i_paddr[ADDR_W-1:2], 2'b00} == addr_r);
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

endmodule
