// Event FIFO with time stamps, taking every event of every chain raised in a cycle.
module cup_regs_evq
  import cup_pkg::*;
  import cup_reg_pkg::*;
#(
    parameter int unsigned RX_CHAINS  = 2,
    parameter int unsigned RANK_GROUP = 10  // raises ranked together
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // register access
    input  logic                      i_wr_en,
    input  reg_addr_t                 i_wr_addr,
    input  reg_data_t                 i_wr_data,
    input  reg_data_t                 i_wr_mask,
    input  reg_addr_t                 i_rd_addr,
    output reg_data_t                 o_rd_data,
    // event sources
    input  tstamp_t                   i_t,
    input  ev_vec_t   [RX_CHAINS-1:0] i_events,
    // status to the sticky bits
    output logic                      o_not_empty,
    output logic                      o_level_reached,
    output logic                      o_overflow
);

  localparam int unsigned PTR_W = $clog2(EVQ_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned FILL_W = COUNT_W + 1;
  localparam int unsigned RAISES = EV_CODES * RX_CHAINS;
  localparam int unsigned GROUPS = (RAISES + RANK_GROUP - 1) / RANK_GROUP;
  localparam int unsigned RANK_W = $clog2(RANK_GROUP + 1);
  localparam int unsigned BURST_W = COUNT_W;  // raises of a cycle, and the writes and drops
  localparam int unsigned CODE_W = 8;
  localparam int unsigned EVENT_DATA_W = 32;

  typedef struct packed {
    logic [CODE_W-1:0]       code;
    chain_t                  chain;
    logic [EVENT_DATA_W-1:0] data;
  } entry_t;

  // RAISE ORDER
  // Raise i is code i / RX_CHAINS + 1 of chain i % RX_CHAINS, so a burst
  // leaves in code order and, within a code, chain 0 first. The vector is
  // padded to whole groups with raises that never come.
  logic [GROUPS*RANK_GROUP-1:0]                   raise;
  logic [GROUPS*RANK_GROUP-1:0][EVENT_DATA_W-1:0] raise_data;

  always_comb begin
    raise      = '0;
    raise_data = '0;
    for (int c = 0; c < EV_CODES; c++) begin
      for (int k = 0; k < RX_CHAINS; k++) begin
        raise[c*RX_CHAINS+k]      = i_events[k].raise[c];
        raise_data[c*RX_CHAINS+k] = i_events[k].data[c];
      end
    end
  end

  // CAPTURE, RANK AND COMPACT
  // Every raise is registered with the T of its own cycle. The raises are
  // ranked in groups of RANK_GROUP, so the rank adder and the compaction do
  // not grow with the chains and codes, and the write stage places each
  // group behind the ones before it.
  entry_t  [GROUPS-1:0][RANK_GROUP-1:0] compact_q;
  logic    [GROUPS-1:0][    RANK_W-1:0] group_total;
  logic    [GROUPS-1:0][    RANK_W-1:0] group_total_r;
  tstamp_t                              capture_t_r;
  tstamp_t                              compact_t_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic   [RANK_GROUP-1:0]                   capture_raise_r;
    logic   [RANK_GROUP-1:0][EVENT_DATA_W-1:0] capture_data_r;
    logic   [RANK_GROUP-1:0][      RANK_W-1:0] rank;
    logic   [    RANK_W-1:0]                   total;
    entry_t [RANK_GROUP-1:0]                   compact;
    entry_t [RANK_GROUP-1:0]                   compact_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        capture_raise_r <= '0;
      end else begin
        capture_raise_r <= raise[g*RANK_GROUP+:RANK_GROUP];
      end
    end

    always_ff @(posedge i_clk) begin
      capture_data_r <= raise_data[g*RANK_GROUP+:RANK_GROUP];
    end

    // Slot k takes the raise with k raises below it in the group
    always_comb begin
      total = '0;
      for (int c = 0; c < RANK_GROUP; c++) begin
        rank[c] = total;
        total   = total + RANK_W'(capture_raise_r[c]);
      end
    end

    always_comb begin
      for (int k = 0; k < RANK_GROUP; k++) begin
        compact[k] = '0;
        for (int c = 0; c < RANK_GROUP; c++) begin
          if (capture_raise_r[c] && (rank[c] == RANK_W'(k))) begin
            compact[k].code  = CODE_W'((g * RANK_GROUP + c) / RX_CHAINS + 1);
            compact[k].chain = chain_t'((g * RANK_GROUP + c) % RX_CHAINS);
            compact[k].data  = capture_data_r[c];
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      compact_r <= compact;
    end

    assign group_total[g] = total;
    assign compact_q[g]   = compact_r;
  end

  always_ff @(posedge i_clk) begin
    capture_t_r <= i_t;
    compact_t_r <= capture_t_r;
  end

  // BURST PLACEMENT
  // Group g starts base[g] entries into the burst
  logic [ GROUPS-1:0][BURST_W-1:0] base;
  logic [ GROUPS-1:0][BURST_W-1:0] base_r;
  logic [BURST_W-1:0]              burst_total;
  logic [BURST_W-1:0]              burst_total_r;

  always_comb begin
    burst_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      base[g]     = burst_total;
      burst_total = burst_total + BURST_W'(group_total[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_total_r <= '0;
      base_r        <= '0;
      burst_total_r <= '0;
    end else begin
      group_total_r <= group_total;
      base_r        <= base;
      burst_total_r <= burst_total;
    end
  end

  // POINTERS AND COUNT
  // Room is judged on the count before this cycle's pop
  logic   [  PTR_W-1:0] wr_ptr_r;
  logic   [  PTR_W-1:0] rd_ptr_r;
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] room;
  logic   [BURST_W-1:0] written;
  logic   [BURST_W-1:0] dropped;
  logic                 pop_request;
  logic                 pop;
  count_t               drop_count_r;
  logic   [BURST_W-1:0] dropped_r;  // counted one cycle after the write

  assign room = COUNT_W'(EVQ_DEPTH) - count_r;
  assign written = (burst_total_r > room) ? room : burst_total_r;
  assign dropped = burst_total_r - written;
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
      wr_ptr_r  <= wr_ptr_r + PTR_W'(written);
      rd_ptr_r  <= rd_ptr_r + PTR_W'(pop);
      count_r   <= count_r + written - COUNT_W'(pop);
      dropped_r <= dropped;
      if (dropped_r != '0) begin
        drop_count_r <= (drop_count_r > ('1 - count_t'(dropped_r))) ? '1 :
            drop_count_r + count_t'(dropped_r);
      end
    end
  end

  // STORAGE
  // Flops, because a burst writes up to 32 entries in one cycle. Slot k of
  // group g lands at wr_ptr + base[g] + k while the FIFO has room for it, so
  // each entry compares the group's first entry with the constant e - k.
  entry_t  [EVQ_DEPTH-1:0]             entry_r;
  tstamp_t [EVQ_DEPTH-1:0]             stamp_r;
  logic    [   GROUPS-1:0][ PTR_W-1:0] group_ptr;
  logic    [   GROUPS-1:0][FILL_W-1:0] group_fill;
  logic    [EVQ_DEPTH-1:0]             entry_we;
  entry_t  [EVQ_DEPTH-1:0]             entry_in;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_ptr[g]  = wr_ptr_r + PTR_W'(base_r[g]);
      group_fill[g] = FILL_W'(count_r) + FILL_W'(base_r[g]);
    end
  end

  // At most one slot meets an entry, so the slots are ORed
  always_comb begin
    for (int e = 0; e < EVQ_DEPTH; e++) begin
      entry_we[e] = 1'b0;
      entry_in[e] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        for (int k = 0; k < RANK_GROUP; k++) begin
          if ((k < EVQ_DEPTH) && (group_ptr[g] == PTR_W'(e - k))
              && (RANK_W'(k) < group_total_r[g])
              && (group_fill[g] < FILL_W'(EVQ_DEPTH - k))) begin
            entry_we[e] = 1'b1;
            entry_in[e] = entry_in[e] | compact_q[g][k];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < EVQ_DEPTH; e++) begin
      if (entry_we[e]) begin
        entry_r[e] <= entry_in[e];
        stamp_r[e] <= compact_t_r;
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
        o_rd_data[EVQ_CODE_CHAIN_LSB+:EVQ_CODE_CHAIN_W] = EVQ_CODE_CHAIN_W'(head.chain);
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
  if (RAISES >= (1 << BURST_W)) begin : g_burst_width
    $error("the burst count cannot hold every raise bit");
  end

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) written <= room)
  else $error("event FIFO burst beyond its room");

  a_entries_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(entry_we) == int'(written))
  else $error("event FIFO wrote other entries than the burst's room allows");

  a_no_read_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0))
  else $error("event FIFO popped while empty");

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> count_r == $past(
      count_r
  ) + $past(
      written
  ) - $past(
      COUNT_W'(pop)
  ))
  else $error("event FIFO count step differs from writes and pops");

  a_nothing_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    FILL_W'(written) + FILL_W'(dropped) == FILL_W'(burst_total_r))
  else $error("event neither written nor counted as dropped");

  a_burst_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(burst_total_r) <= RAISES)
  else $error("more events in a burst than raise bits");
`endif

endmodule
