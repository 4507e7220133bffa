// Event FIFO with time stamps, taking every event raised in a cycle.
module cup_regs_evq
  import cup_pkg::*;
  import cup_reg_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    // register access
    input  logic      i_wr_en,
    input  reg_addr_t i_wr_addr,
    input  reg_data_t i_wr_data,
    input  reg_data_t i_wr_mask,
    input  reg_addr_t i_rd_addr,
    output reg_data_t o_rd_data,
    // event sources
    input  tstamp_t   i_t,
    input  ev_vec_t   i_events,
    // status to the sticky bits
    output logic      o_not_empty,
    output logic      o_level_reached,
    output logic      o_overflow
);

  localparam int unsigned PTR_W = $clog2(EVQ_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned RANK_W = $clog2(EV_CODES + 1);
  localparam int unsigned CODE_W = 8;
  localparam int unsigned EVENT_DATA_W = 32;

  typedef struct packed {
    logic [CODE_W-1:0]    code;
    logic [EVENT_DATA_W-1:0] data;
  } entry_t;

  // CAPTURE
  // Every raise is registered with the T of its own cycle
  logic    [EV_CODES-1:0]                   capture_raise_r;
  logic    [EV_CODES-1:0][EVENT_DATA_W-1:0] capture_data_r;
  tstamp_t                                  capture_t_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_raise_r <= '0;
    end else begin
      capture_raise_r <= i_events.raise;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_data_r <= i_events.data;
    capture_t_r    <= i_t;
  end

  // RANK AND COMPACT
  // Slot k takes the raised code with k raised codes below it, so a burst
  // leaves in code order
  logic    [EV_CODES-1:0][RANK_W-1:0] rank;
  logic    [  RANK_W-1:0]             total;
  entry_t  [EV_CODES-1:0]             compact;
  entry_t  [EV_CODES-1:0]             compact_r;
  logic    [  RANK_W-1:0]             compact_total_r;
  tstamp_t                            compact_t_r;

  always_comb begin
    total = '0;
    for (int c = 0; c < EV_CODES; c++) begin
      rank[c] = total;
      total   = total + RANK_W'(capture_raise_r[c]);
    end
  end

  always_comb begin
    for (int k = 0; k < EV_CODES; k++) begin
      compact[k] = '0;
      for (int c = 0; c < EV_CODES; c++) begin
        if (capture_raise_r[c] && (rank[c] == RANK_W'(k))) begin
          compact[k].code = CODE_W'(c + 1);
          compact[k].data = capture_data_r[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compact_total_r <= '0;
    end else begin
      compact_total_r <= total;
    end
  end

  always_ff @(posedge i_clk) begin
    compact_r   <= compact;
    compact_t_r <= capture_t_r;
  end

  // POINTERS AND COUNT
  // Room is judged on the count before this cycle's pop
  logic   [  PTR_W-1:0] wr_ptr_r;
  logic   [  PTR_W-1:0] rd_ptr_r;
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] room;
  logic   [ RANK_W-1:0] written;
  logic   [ RANK_W-1:0] dropped;
  logic                 pop_request;
  logic                 pop;
  count_t               drop_count_r;
  logic   [ RANK_W-1:0] dropped_r;  // counted one cycle after the write

  assign room = COUNT_W'(EVQ_DEPTH) - count_r;
  assign written = (COUNT_W'(compact_total_r) > room) ? RANK_W'(room) : compact_total_r;
  assign dropped = compact_total_r - written;
  assign pop_request = i_wr_en && (i_wr_addr == ADDR_EVQ_POP)
      && i_wr_data[EVQ_POP_POP_LSB] && i_wr_mask[EVQ_POP_POP_LSB];
  assign pop = pop_request && (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      drop_count_r <= '0;
      dropped_r    <= '0;
    end else begin
      wr_ptr_r  <= wr_ptr_r + written;
      rd_ptr_r  <= rd_ptr_r + PTR_W'(pop);
      count_r   <= count_r + COUNT_W'(written) - COUNT_W'(pop);
      dropped_r <= dropped;
      if (dropped_r != '0) begin
        drop_count_r <= (drop_count_r > ('1 - count_t'(dropped_r))) ? '1 :
            drop_count_r + count_t'(dropped_r);
      end
    end
  end

  // STORAGE
  // Flops, because a burst writes up to 17 entries in one cycle
  entry_t  [EVQ_DEPTH-1:0] entry_r;
  tstamp_t [EVQ_DEPTH-1:0] stamp_r;
  logic    [    PTR_W-1:0] slot    [EVQ_DEPTH];

  always_comb begin
    for (int e = 0; e < EVQ_DEPTH; e++) begin
      slot[e] = PTR_W'(e) - wr_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < EVQ_DEPTH; e++) begin
      for (int k = 0; k < EV_CODES; k++) begin
        if ((slot[e] == PTR_W'(k)) && (PTR_W'(k) < written)) begin
          entry_r[e] <= compact_r[k];
          stamp_r[e] <= compact_t_r;
        end
      end
    end
  end

  // LEVEL
  logic [EVQ_LEVEL_LEVEL_W-1:0] level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else if (i_wr_en && (i_wr_addr == ADDR_EVQ_LEVEL)) begin
      level_r <= (level_r & ~i_wr_mask[EVQ_LEVEL_LEVEL_LSB+:EVQ_LEVEL_LEVEL_W])
          | (i_wr_data[EVQ_LEVEL_LEVEL_LSB+:EVQ_LEVEL_LEVEL_W]
             & i_wr_mask[EVQ_LEVEL_LEVEL_LSB+:EVQ_LEVEL_LEVEL_W]);
    end
  end

  assign o_not_empty = (count_r != '0);
  assign o_level_reached = (level_r != '0) && (count_r >= level_r);
  assign o_overflow = (dropped_r != '0);

  // READ
  entry_t  head;
  tstamp_t head_t;

  assign head   = o_not_empty ? entry_r[rd_ptr_r] : '0;
  assign head_t = o_not_empty ? stamp_r[rd_ptr_r] : '0;

  always_comb begin
    o_rd_data = '0;
    case (i_rd_addr)
      ADDR_EVQ_STATUS: begin
        o_rd_data[EVQ_STATUS_COUNT_LSB+:EVQ_STATUS_COUNT_W] = count_r;
        o_rd_data[EVQ_STATUS_EMPTY_LSB] = !o_not_empty;
        o_rd_data[EVQ_STATUS_FULL_LSB] = (count_r == COUNT_W'(EVQ_DEPTH));
      end
      ADDR_EVQ_CODE: begin
        o_rd_data[EVQ_CODE_CODE_LSB+:EVQ_CODE_CODE_W] = head.code;
        o_rd_data[EVQ_CODE_VALID_LSB] = o_not_empty;
      end
      ADDR_EVQ_T_LO: o_rd_data = head_t[31:0];
      ADDR_EVQ_T_HI: o_rd_data = head_t[63:32];
      ADDR_EVQ_DATA: o_rd_data = head.data;
      ADDR_EVQ_DROP_COUNT: o_rd_data = drop_count_r;
      ADDR_EVQ_LEVEL: o_rd_data = DATA_W'(level_r);
      default: ;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(EVQ_DEPTH))
  else $error("event FIFO count beyond its depth");

  a_count_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PTR_W'(count_r) == wr_ptr_r - rd_ptr_r)
  else $error("event FIFO count differs from its pointers");

  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == COUNT_W'(EVQ_DEPTH)) |-> (written == '0))
  else $error("event FIFO written while full");

  a_write_within_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(written) <= room)
  else $error("event FIFO burst beyond its room");

  a_no_read_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0))
  else $error("event FIFO popped while empty");

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> count_r == $past(
      count_r
  ) + $past(
      COUNT_W'(written)
  ) - $past(
      COUNT_W'(pop)
  ))
  else $error("event FIFO count step differs from writes and pops");

  a_nothing_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    COUNT_W'(written) + COUNT_W'(dropped) == COUNT_W'(compact_total_r))
  else $error("event neither written nor counted as dropped");

  a_burst_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(compact_total_r) <= EV_CODES)
  else $error("more events in a burst than codes");
`endif

endmodule
