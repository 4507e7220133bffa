// Symbol-buffer write side: bank choice, per-bank job descriptor and overrun count.
module cup_chest_wr
  import cup_pkg::*;
  import cup_chest_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  fbin_t                i_bin,
    input  logic                 i_release,        // pass has finished reading i_release_bank
    input  logic                 i_release_bank,
    output logic     [      1:0] o_we,
    output logic     [BIN_W-1:0] o_addr,
    output logic     [     31:0] o_wdata,
    output logic     [      1:0] o_full,           // bank holds a whole symbol not yet released
    output logic     [      1:0] o_writing,
    output job_t     [      1:0] o_job,
    output count_t               o_overrun_count,
    output sym_tag_t             o_overrun_tag     // symbol of the last overrun
);

  // BLOCK STATE
  logic wr_bank_r;
  logic writing_r;
  logic disc_pending_r;
  logic [1:0] full_r;
  job_t [1:0] job_r;
  count_t overrun_count_r;
  sym_tag_t overrun_tag_r;

  logic data_bin;
  logic block_start;
  logic block_drop;

  assign data_bin = i_bin.valid && !i_bin.inverse;
  assign block_start = data_bin && i_bin.first;
  assign block_drop = block_start && full_r[wr_bank_r];

  // WRITE PORT
  logic we_r;
  logic last_r;
  logic bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r   <= 1'b0;
      last_r <= 1'b0;
    end else begin
      we_r <= data_bin && ((block_start && !block_drop) || (!i_bin.first && writing_r));
      last_r <= data_bin && i_bin.last && ((block_start && !block_drop) || (!i_bin.first && writing_r));
    end
  end

  always_ff @(posedge i_clk) begin
    bank_r  <= wr_bank_r;
    o_addr  <= i_bin.bin;
    o_wdata <= i_bin.data;
  end

  assign o_we = {we_r && bank_r, we_r && !bank_r};

  // BANK BOOKKEEPING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_r <= 1'b0;
      writing_r <= 1'b0;
      disc_pending_r <= 1'b0;
      full_r <= '0;
      job_r <= '0;
      overrun_count_r <= '0;
      overrun_tag_r <= '0;
    end else begin
      if (i_release) begin
        full_r[i_release_bank] <= 1'b0;
      end

      if (i_bin.valid && i_bin.inverse && i_bin.disc) begin
        disc_pending_r <= 1'b1;
      end

      if (block_start) begin
        if (block_drop) begin
          writing_r <= 1'b0;
          disc_pending_r <= disc_pending_r || i_bin.disc;
          overrun_count_r <= overrun_count_r + 1'b1;
          overrun_tag_r <= i_bin.tag;
        end else begin
          writing_r <= !i_bin.last;
          wr_bank_r <= i_bin.last ? !wr_bank_r : wr_bank_r;
          disc_pending_r <= 1'b0;
          job_r[wr_bank_r].preamble <= i_bin.tag.symbol == '0;
          job_r[wr_bank_r].disc <= i_bin.disc || disc_pending_r;
          job_r[wr_bank_r].exponent <= i_bin.exponent;
          job_r[wr_bank_r].tag <= i_bin.tag;
        end
      end else if (data_bin && i_bin.last && writing_r) begin
        writing_r <= 1'b0;
        wr_bank_r <= !wr_bank_r;
      end

      // Full only once the last write has landed
      if (last_r) begin
        full_r[bank_r] <= 1'b1;
      end
    end
  end

  assign o_full = full_r;
  assign o_writing = {writing_r && wr_bank_r, writing_r && !wr_bank_r} | o_we;
  assign o_job = job_r;
  assign o_overrun_count = overrun_count_r;
  assign o_overrun_tag = overrun_tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> full_r[i_release_bank]);
  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((o_we & full_r) != '0));
`endif

endmodule
