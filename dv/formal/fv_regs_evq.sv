// Formal and simulation checks of the event FIFO.
module fv_regs_evq
  import cup_pkg::*;
  import cup_reg_pkg::*;
#(
    parameter int unsigned DEPTH = 32,  // entries, as the FIFO is built
    parameter int unsigned RX_CHAINS = 2,
    parameter int unsigned RANK_GROUP = 10
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_wr_en,
    input logic    [                    15:0] i_wr_addr,
    input logic    [                    31:0] i_wr_data,
    input logic    [                    31:0] i_wr_mask,
    input logic    [                    15:0] i_rd_addr,
    input tstamp_t                            i_t,
    input ev_vec_t [           RX_CHAINS-1:0] i_events,
    input logic                               i_watch,        // follow an event raised now
    input logic    [$clog2(EV_CODES + 1)-1:0] i_watch_index,  // raise bit of the followed event
    input chain_t                             i_watch_chain   // and its chain
);

  localparam int unsigned INDEX_W = $clog2(EV_CODES + 1);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned BURST_W = $clog2(EV_CODES * RX_CHAINS + 1);

  // Register map of the interface specification, section Event FIFO
  localparam logic [15:0] STATUS_ADDR = 16'h0780;
  localparam logic [15:0] CODE_ADDR = 16'h0784;
  localparam logic [15:0] T_LO_ADDR = 16'h0788;
  localparam logic [15:0] T_HI_ADDR = 16'h078C;
  localparam logic [15:0] DATA_ADDR = 16'h0790;
  localparam logic [15:0] POP_ADDR = 16'h0794;
  localparam logic [15:0] DROP_ADDR = 16'h0798;
  localparam logic [15:0] LEVEL_ADDR = 16'h079C;

  logic [31:0] rd_data;
  logic        not_empty;
  logic        level_reached;
  logic        overflow;

  cup_regs_evq #(
      .RX_CHAINS (RX_CHAINS),
      .RANK_GROUP(RANK_GROUP)
  ) u_evq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (i_wr_en),
      .i_wr_addr      (i_wr_addr),
      .i_wr_data      (i_wr_data),
      .i_wr_mask      (i_wr_mask),
      .i_rd_addr      (i_rd_addr),
      .o_rd_data      (rd_data),
      .i_t            (i_t),
      .i_events       (i_events),
      .o_not_empty    (not_empty),
      .o_level_reached(level_reached),
      .o_overflow     (overflow)
  );

  function automatic logic [BURST_W-1:0] ones(ev_vec_t [RX_CHAINS-1:0] events);
    logic [BURST_W-1:0] total = '0;
    for (int k = 0; k < RX_CHAINS; k++) begin
      for (int c = 0; c < EV_CODES; c++) total = total + BURST_W'(events[k].raise[c]);
    end
    return total;
  endfunction

  // FILL MODEL
  // Events of cycle n are written in n + 2 and seen from n + 3. The room is
  // the free space before the pop of the write cycle, and a pop of an empty
  // FIFO does nothing.
  logic [BURST_W-1:0] burst1_r;  // events raised one cycle ago
  logic [BURST_W-1:0] burst2_r;  // events raised two cycles ago, written now
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] room;
  logic [BURST_W-1:0] taken;
  logic [BURST_W-1:0] refused;
  logic [BURST_W-1:0] refused_r;
  logic [       31:0] drops_r;
  logic               pop_request;
  logic               pop;
  logic [        5:0] level_r;

  assign room = COUNT_W'(DEPTH) - count_r;
  assign taken = (COUNT_W'(burst2_r) > room) ? BURST_W'(room) : burst2_r;
  assign refused = burst2_r - taken;
  assign pop_request = i_wr_en && (i_wr_addr == POP_ADDR) && i_wr_data[0] && i_wr_mask[0];
  assign pop = pop_request && (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst1_r  <= '0;
      burst2_r  <= '0;
      count_r   <= '0;
      refused_r <= '0;
      drops_r   <= '0;
      level_r   <= '0;
    end else begin
      burst1_r <= ones(i_events);
      burst2_r <= burst1_r;
      count_r <= count_r + COUNT_W'(taken) - COUNT_W'(pop);
      refused_r <= refused;
      drops_r <= ({1'b0, drops_r} + 33'(refused_r) > 33'hFFFF_FFFF) ? '1 : drops_r + 32'(refused_r);
      if (i_wr_en && (i_wr_addr == LEVEL_ADDR)) begin
        level_r <= (level_r & ~i_wr_mask[5:0]) | (i_wr_data[5:0] & i_wr_mask[5:0]);
      end
    end
  end

  // FOLLOWED EVENT
  // One raised event, picked by free inputs, is followed through the FIFO
  // with the number of entries ahead of it. Its rank among the events of its
  // own cycle places it behind every lower code of any chain and behind its
  // own code of every lower chain.
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_CAPTURED,
    WATCH_RANKED,
    WATCH_INSIDE
  } watch_e;

  watch_e                watch_r;
  logic    [INDEX_W-1:0] code_r;  // event code, raise bit plus one
  chain_t                chain_r;
  logic    [BURST_W-1:0] rank_r;
  tstamp_t               stamp_r;
  logic    [       31:0] word_r;
  logic    [COUNT_W-1:0] ahead_r;
  logic    [BURST_W-1:0] rank_now;
  logic                  start;
  logic                  at_head;
  logic                  lost_r;  // refused on a full FIFO
  logic                  left_r;  // popped from the head

  always_comb begin
    rank_now = '0;
    for (int k = 0; k < RX_CHAINS; k++) begin
      for (int c = 0; c < EV_CODES; c++) begin
        if ((c < int'(i_watch_index)) || ((c == int'(i_watch_index)) && (k < int'(i_watch_chain))))
          rank_now = rank_now + BURST_W'(i_events[k].raise[c]);
      end
    end
  end

  assign start = i_rst_n && i_watch && (watch_r == WATCH_IDLE) &&
      (int'(i_watch_index) < EV_CODES) && (int'(i_watch_chain) < RX_CHAINS) &&
      i_events[i_watch_chain].raise[i_watch_index];
  assign at_head = (watch_r == WATCH_INSIDE) && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    lost_r <= 1'b0;
    left_r <= 1'b0;
    if (!i_rst_n) begin
      watch_r <= WATCH_IDLE;
    end else begin
      case (watch_r)
        WATCH_IDLE: begin
          if (start) watch_r <= WATCH_CAPTURED;
        end
        WATCH_CAPTURED: watch_r <= WATCH_RANKED;
        WATCH_RANKED: begin
          if (COUNT_W'(rank_r) < room) begin
            watch_r <= WATCH_INSIDE;
            ahead_r <= count_r + COUNT_W'(rank_r) - COUNT_W'(pop);
          end else begin
            watch_r <= WATCH_IDLE;
            lost_r  <= 1'b1;
          end
        end
        WATCH_INSIDE: begin
          if (pop) begin
            if (ahead_r == '0) begin
              watch_r <= WATCH_IDLE;
              left_r  <= 1'b1;
            end else begin
              ahead_r <= ahead_r - 1'b1;
            end
          end
        end
        default: watch_r <= WATCH_IDLE;
      endcase
    end
    if (start) begin
      code_r  <= i_watch_index + 1'b1;
      chain_r <= i_watch_chain;
      rank_r  <= rank_now;
      stamp_r <= i_t;
      word_r  <= i_events[i_watch_chain].data[i_watch_index];
    end
  end

  // EXPECTED READS
  logic [31:0] status_word;
  logic        read_right;
  logic        head_right;

  always_comb begin
    status_word      = '0;
    status_word[5:0] = 6'(count_r);
    status_word[8]   = count_r == '0;
    status_word[9]   = count_r == COUNT_W'(DEPTH);
    read_right       = 1'b1;
    head_right       = 1'b1;
    case (i_rd_addr)
      STATUS_ADDR: read_right = rd_data == status_word;
      DROP_ADDR: read_right = rd_data == drops_r;
      LEVEL_ADDR: read_right = rd_data == 32'(level_r);
      CODE_ADDR: begin
        if (count_r == '0) read_right = rd_data == '0;
        head_right = rd_data == {1'b1, 21'd0, 2'(chain_r), 8'(code_r)};
      end
      T_LO_ADDR: begin
        if (count_r == '0) read_right = rd_data == '0;
        head_right = rd_data == stamp_r[31:0];
      end
      T_HI_ADDR: begin
        if (count_r == '0) read_right = rd_data == '0;
        head_right = rd_data == stamp_r[63:32];
      end
      DATA_ADDR: begin
        if (count_r == '0) read_right = rd_data == '0;
        head_right = rd_data == word_r;
      end
      default: ;
    endcase
  end

  // PROPERTIES
  logic [1:0] boot_r = 2'b11;
  logic       booting;

  always_ff @(posedge i_clk) begin
    boot_r <= boot_r >> 1;
  end

  assign booting = boot_r != '0;

`ifdef FORMAL
  always_comb begin
    if (boot_r[1]) assume (!i_rst_n);
  end

  p_reads :
  assert property (@(posedge i_clk) booting || read_right);
  p_head :
  assert property (@(posedge i_clk) booting || !at_head || head_right);
  p_kept :
  assert property (@(posedge i_clk) booting || (watch_r != WATCH_INSIDE) || (ahead_r < count_r));
  p_flags :
  assert property (@(posedge i_clk) booting || ((not_empty == (count_r != '0)) &&
      (level_reached == ((level_r != '0) && (7'(count_r) >= 7'(level_r))))));
  p_overflow :
  assert property (@(posedge i_clk) booting || (overflow == (refused_r != '0)));

  c_head :
  cover property (@(posedge i_clk) !booting && at_head && (rank_r != '0) && pop);
  c_lost :
  cover property (@(posedge i_clk) !booting && lost_r && (count_r != COUNT_W'(DEPTH)));
  c_full_pop :
  cover property (@(posedge i_clk) !booting && (count_r == COUNT_W'(DEPTH)) && (burst2_r != '0) &&
      pop);
  c_chain_one :
  cover property (@(posedge i_clk) !booting && at_head && (chain_r != '0) && (rank_r != '0) && pop);
`else
  p_reads :
  assert property (@(posedge i_clk) disable iff (booting) read_right);
  p_head :
  assert property (@(posedge i_clk) disable iff (booting) at_head |-> head_right);
  p_kept :
  assert property (@(posedge i_clk) disable iff (booting)
      watch_r == WATCH_INSIDE |-> ahead_r < count_r);
  p_flags :
  assert property (@(posedge i_clk) disable iff (booting)
      not_empty == (count_r != '0) &&
      level_reached == (level_r != '0 && 7'(count_r) >= 7'(level_r)));
  p_overflow :
  assert property (@(posedge i_clk) disable iff (booting) overflow == (refused_r != '0));
`endif

endmodule
