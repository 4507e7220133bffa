// Output selector: passes whole frames of one receive chain to the shared equalizer.
module cup_select
  import cup_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  eqin_t       [RX_CHAINS-1:0] i_eq,
    input  sel_frame_t  [RX_CHAINS-1:0] i_frame,
    input  mode_e       [RX_CHAINS-1:0] i_mode,
    input  handover_t                   i_handover,
    output seleq_t                      o_eq,
    output sel_status_t                 o_status,
    output sel_ev_t     [RX_CHAINS-1:0] o_ev,
    output count_t      [RX_CHAINS-1:0] o_cut_count,
    output count_t      [RX_CHAINS-1:0] o_refused_count,
    output count_t      [RX_CHAINS-1:0] o_passed_count
);

  localparam int unsigned SLOTS = 2;  // the frame passing and the next committed
  localparam logic [SYMBOL_W-1:0] LAST_SYMBOL = SYMBOL_W'(SYMS_PER_FRAME - 1);

  typedef enum logic [1:0] {
    DECISION_OPEN    = 2'd0,
    DECISION_PASSED  = 2'd1,
    DECISION_REFUSED = 2'd2
  } decision_e;

  // Frame in flight; slot 0 holds the older frame of a chain
  typedef struct packed {
    logic               valid;
    logic [FRAME_W-1:0] frame;
    tstamp_t            t;         // commit time C
    logic               after;     // C - T_h >= 0 against the last HANDOVER
    decision_e          decision;
  } flight_t;

  typedef flight_t [SLOTS-1:0] chain_flights_t;

  // C - T_h >= 0 as a signed 64-bit difference, taken from two 32-bit
  // compares and the sign bits, so no 64-bit carry chain sits in one stage
  function automatic logic at_or_after(tstamp_t value, tstamp_t reference);
    logic low_borrow;
    logic high_less;
    logic high_equal;
    logic borrow_into_sign;
    low_borrow = value[31:0] < reference[31:0];
    high_less = value[T_W-2:32] < reference[T_W-2:32];
    high_equal = value[T_W-2:32] == reference[T_W-2:32];
    borrow_into_sign = high_less || (high_equal && low_borrow);
    return !(value[T_W-1] ^ reference[T_W-1] ^ borrow_into_sign);
  endfunction

  function automatic count_t saturating_increment(count_t value, logic enable);
    return (enable && value != '1) ? value + 1'b1 : value;
  endfunction

  // INPUT STAGE
  eqin_t      [RX_CHAINS-1:0] eq_in_r;
  sel_frame_t [RX_CHAINS-1:0] frame_in_r;
  mode_e      [RX_CHAINS-1:0] mode_in_r;
  logic       [RX_CHAINS-1:0] was_track_r;
  handover_t                  handover_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_in_r       <= '0;
      frame_in_r    <= '0;
      mode_in_r     <= {RX_CHAINS{MODE_DISABLED}};
      was_track_r   <= '0;
      handover_in_r <= '0;
    end else begin
      eq_in_r       <= i_eq;
      frame_in_r    <= i_frame;
      mode_in_r     <= i_mode;
      handover_in_r <= i_handover;
      for (int c = 0; c < RX_CHAINS; c++) begin
        was_track_r[c] <= (mode_in_r[c] == MODE_TRACK);
      end
    end
  end

  // SERVING CHAIN
  // A HANDOVER naming the serving chain is only counted, so it keeps the
  // belongs-by-T rule of the HANDOVER before it.
  chain_t  serving_r;
  chain_t  prior_r;  // serving chain before the last HANDOVER
  tstamp_t handover_t_r;
  count_t  handover_count_r;
  logic    handover_valid;
  logic    handover_moves;
  chain_t  serving_nxt;
  chain_t  prior_nxt;
  tstamp_t handover_t_nxt;

  assign handover_valid = handover_in_r.apply && (32'(handover_in_r.chain) < RX_CHAINS);
  assign handover_moves = handover_valid && (handover_in_r.chain != serving_r);
  assign serving_nxt = handover_moves ? handover_in_r.chain : serving_r;
  assign prior_nxt = handover_moves ? serving_r : prior_r;
  assign handover_t_nxt = handover_moves ? handover_in_r.apply_time : handover_t_r;

  function automatic logic belongs(chain_t chain, logic after, chain_t serving, chain_t prior);
    return after ? (chain == serving) : (chain == prior);
  endfunction

  // FRAMES IN FLIGHT
  // Per cycle and chain the steps run in this order: the HANDOVER, the cut,
  // the commit, then the symbol. A symbol sees only frames committed in
  // earlier cycles.
  chain_flights_t [RX_CHAINS-1:0] flight_r;
  chain_flights_t [RX_CHAINS-1:0] flight_nxt;
  chain_flights_t [RX_CHAINS-1:0] flight_cut;  // after the HANDOVER and the cut
  chain_flights_t [RX_CHAINS-1:0] flight_seen;  // after the commit, matched by symbols
  chain_flights_t [RX_CHAINS-1:0] flight_shift;  // after a symbol of the newer frame
  logic [RX_CHAINS-1:0] forward_r;  // a passed symbol is open at the output
  logic [RX_CHAINS-1:0] forward_nxt;
  logic [RX_CHAINS-1:0] last_symbol_r;  // the open symbol is the older frame's last one
  logic [RX_CHAINS-1:0] last_symbol_nxt;

  logic [RX_CHAINS-1:0] cut;
  logic [RX_CHAINS-1:0] commit;
  logic [RX_CHAINS-1:0] commit_drops;  // a third frame pushes the older one out
  logic [RX_CHAINS-1:0] passed_cut;
  logic [RX_CHAINS-1:0] bin;
  logic [RX_CHAINS-1:0] start;
  logic [RX_CHAINS-1:0] match_older;
  logic [RX_CHAINS-1:0] match_newer;
  logic [RX_CHAINS-1:0] own_symbol;
  logic [RX_CHAINS-1:0] deciding;
  logic [RX_CHAINS-1:0] qualified;  // in TRACK and belonging by T
  logic [RX_CHAINS-1:0] blocked;
  logic [RX_CHAINS-1:0] pass;
  logic [RX_CHAINS-1:0] forward_start;
  logic [RX_CHAINS-1:0] forward_bin;
  logic [RX_CHAINS-1:0] open_cut;  // an open output symbol ends without its last bin
  logic [RX_CHAINS-1:0] frame_end;  // last bin of the older frame's last symbol

  // HANDOVER AND CUT
  always_comb begin
    flight_cut = flight_r;
    for (int c = 0; c < RX_CHAINS; c++) begin
      cut[c] = frame_in_r[c].cut || (frame_in_r[c].commit && frame_in_r[c].reanchor) ||
          (mode_in_r[c] == MODE_DISABLED) || (was_track_r[c] && (mode_in_r[c] != MODE_TRACK));
      passed_cut[c] = cut[c] && flight_r[c][0].valid &&
          (flight_r[c][0].decision == DECISION_PASSED);
      for (int s = 0; s < SLOTS; s++) begin
        if (handover_moves) begin
          flight_cut[c][s].after = at_or_after(flight_r[c][s].t, handover_in_r.apply_time);
        end
        if (cut[c]) begin
          flight_cut[c][s] = '0;
        end
      end
    end
  end

  // COMMIT
  // A re-anchor commit cuts the chain's frames and then starts one itself
  always_comb begin
    flight_seen = flight_cut;
    for (int c = 0; c < RX_CHAINS; c++) begin
      flight_t fresh;
      commit[c] = frame_in_r[c].commit && !frame_in_r[c].cut && (mode_in_r[c] != MODE_DISABLED);
      fresh.valid = 1'b1;
      fresh.frame = frame_in_r[c].frame;
      fresh.t = frame_in_r[c].t;
      fresh.after = at_or_after(frame_in_r[c].t, handover_t_nxt);
      fresh.decision = DECISION_OPEN;
      commit_drops[c] = commit[c] && flight_cut[c][1].valid;
      if (commit[c]) begin
        if (!flight_cut[c][0].valid) begin
          flight_seen[c][0] = fresh;
        end else if (!flight_cut[c][1].valid) begin
          flight_seen[c][1] = fresh;
        end else begin
          flight_seen[c][0] = flight_cut[c][1];
          flight_seen[c][1] = fresh;
        end
      end
    end
  end

  // SYMBOL MATCH
  // A symbol of the newer frame ends the older one. A symbol of a frame that
  // is not in flight changes nothing and is not passed.
  always_comb begin
    flight_shift = flight_seen;
    for (int c = 0; c < RX_CHAINS; c++) begin
      logic older_known;
      logic newer_known;
      // the frame of this cycle's commit is not matched
      older_known = flight_seen[c][0].valid && !(commit[c] && !flight_cut[c][0].valid);
      newer_known = flight_seen[c][1].valid && !commit[c];
      bin[c] = eq_in_r[c].valid && !cut[c];
      start[c] = bin[c] && eq_in_r[c].first;
      match_older[c] = start[c] && older_known && (eq_in_r[c].tag.frame == flight_seen[c][0].frame);
      match_newer[c] = start[c] && newer_known && !match_older[c] &&
          (eq_in_r[c].tag.frame == flight_seen[c][1].frame);
      own_symbol[c] = match_older[c] || match_newer[c];
      if (match_newer[c]) begin
        flight_shift[c][0] = flight_seen[c][1];
        flight_shift[c][1] = '0;
      end
      deciding[c] = own_symbol[c] && (eq_in_r[c].tag.symbol != '0) &&
          (flight_shift[c][0].decision == DECISION_OPEN);
      qualified[c] = (mode_in_r[c] == MODE_TRACK) &&
          belongs(chain_t'(c), flight_shift[c][0].after, serving_nxt, prior_nxt);
    end
  end

  // PASS DECISION
  // Frames of the other chain block when passed, or when still open, belonging
  // and committed before T_h while this one belongs after it (when both belong,
  // the earlier C is the one before T_h). A frame decided in the same cycle
  // counts as decided first, by its outcome without the block, which only a
  // later C could change.
  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      blocked[c] = 1'b0;
      for (int o = 0; o < RX_CHAINS; o++) begin
        if (o != c) begin
          for (int s = 0; s < SLOTS; s++) begin
            logic open_blocks;
            open_blocks = !flight_shift[o][s].after && (chain_t'(o) == prior_nxt);
            if (flight_shift[o][s].valid) begin
              if (flight_shift[o][s].decision == DECISION_PASSED) begin
                blocked[c] = 1'b1;
              end else if (flight_shift[o][s].decision == DECISION_OPEN) begin
                if (s == 0 && deciding[o]) begin
                  blocked[c] = blocked[c] || (qualified[o] && open_blocks);
                end else begin
                  blocked[c] = blocked[c] || open_blocks;
                end
              end
            end
          end
        end
      end
      pass[c] = deciding[c] && qualified[c] && !blocked[c];
    end
  end

  // FORWARDING AND FRAME END
  always_comb begin
    flight_nxt      = flight_shift;
    forward_nxt     = forward_r;
    last_symbol_nxt = last_symbol_r;
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (deciding[c]) begin
        flight_nxt[c][0].decision = pass[c] ? DECISION_PASSED : DECISION_REFUSED;
      end
      // the open symbol belongs to a frame that the cut or the commit removed
      if (cut[c] || commit_drops[c]) begin
        forward_nxt[c]     = 1'b0;
        last_symbol_nxt[c] = 1'b0;
      end
      open_cut[c] = forward_r[c] && (cut[c] || commit_drops[c] || start[c]);
      forward_start[c] = own_symbol[c] && (flight_nxt[c][0].decision == DECISION_PASSED) &&
          (eq_in_r[c].tag.symbol != '0) && eq_in_r[c].demap;
      if (start[c]) begin
        forward_nxt[c]     = forward_start[c];
        last_symbol_nxt[c] = own_symbol[c] && (eq_in_r[c].tag.symbol == LAST_SYMBOL);
      end
      forward_bin[c] = bin[c] && forward_nxt[c];
      frame_end[c]   = bin[c] && eq_in_r[c].last && last_symbol_nxt[c];
      if (bin[c] && eq_in_r[c].last) begin
        forward_nxt[c]     = 1'b0;
        last_symbol_nxt[c] = 1'b0;
      end
      if (frame_end[c]) begin
        flight_nxt[c][0] = flight_nxt[c][1];
        flight_nxt[c][1] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serving_r        <= '0;
      prior_r          <= '0;
      handover_t_r     <= '0;
      handover_count_r <= '0;
      flight_r         <= '0;
      forward_r        <= '0;
      last_symbol_r    <= '0;
    end else begin
      serving_r        <= serving_nxt;
      prior_r          <= prior_nxt;
      handover_t_r     <= handover_t_nxt;
      handover_count_r <= saturating_increment(handover_count_r, handover_valid);
      flight_r         <= flight_nxt;
      forward_r        <= forward_nxt;
      last_symbol_r    <= last_symbol_nxt;
    end
  end

  // OUTPUT STAGE
  seleq_t out_nxt;

  always_comb begin
    out_nxt = '0;
    for (int c = RX_CHAINS - 1; c >= 0; c--) begin
      if (forward_bin[c]) begin
        out_nxt.eq    = eq_in_r[c];
        out_nxt.chain = chain_t'(c);
      end
    end
    out_nxt.cut = |open_cut;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eq <= '0;
    end else begin
      o_eq <= out_nxt;
    end
  end

  // EVENTS AND COUNTS
  count_t [RX_CHAINS-1:0] cut_count_r;
  count_t [RX_CHAINS-1:0] refused_count_r;
  count_t [RX_CHAINS-1:0] passed_count_r;
  logic   [RX_CHAINS-1:0] refused;
  logic   [RX_CHAINS-1:0] not_ready;

  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      refused[c] = deciding[c] && qualified[c] && blocked[c];
      not_ready[c] = handover_moves && (handover_in_r.chain == chain_t'(c)) &&
          (mode_in_r[c] != MODE_TRACK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev            <= '0;
      cut_count_r     <= '0;
      refused_count_r <= '0;
      passed_count_r  <= '0;
    end else begin
      for (int c = 0; c < RX_CHAINS; c++) begin
        // a chain that is cut decides nothing in that cycle, so one frame field serves
        o_ev[c].cut        <= passed_cut[c];
        o_ev[c].refused    <= refused[c];
        o_ev[c].frame      <= passed_cut[c] ? flight_r[c][0].frame : eq_in_r[c].tag.frame;
        o_ev[c].not_ready  <= not_ready[c];
        o_ev[c].mode       <= mode_in_r[c];
        cut_count_r[c]     <= saturating_increment(cut_count_r[c], passed_cut[c]);
        refused_count_r[c] <= saturating_increment(refused_count_r[c], refused[c]);
        passed_count_r[c]  <= saturating_increment(passed_count_r[c], pass[c]);
      end
    end
  end

  assign o_cut_count     = cut_count_r;
  assign o_refused_count = refused_count_r;
  assign o_passed_count  = passed_count_r;

  // STATUS
  always_comb begin
    o_status = '0;
    o_status.serving = serving_r;
    o_status.handover_time = handover_t_r;
    o_status.handover_count = handover_count_r;
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (flight_r[c][0].valid && flight_r[c][0].decision == DECISION_PASSED) begin
        o_status.passing       = 1'b1;
        o_status.passing_chain = chain_t'(c);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic out_open_r;  // an output symbol has started and not ended
  chain_t out_chain_r;
  logic [RX_CHAINS-1:0] passed_now;
  logic [RX_CHAINS-1:0] order_valid_r;  // a symbol of the chain's passed frame went out
  logic [RX_CHAINS-1:0][SYMBOL_W-1:0] order_symbol_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_open_r <= 1'b0;
    end else if (o_eq.eq.valid) begin
      out_open_r <= !o_eq.eq.last;
      if (o_eq.eq.first) begin
        out_chain_r <= o_eq.chain;
      end
    end else if (o_eq.cut) begin
      out_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_valid_r <= '0;
    end else begin
      for (int c = 0; c < RX_CHAINS; c++) begin
        if (pass[c]) begin
          order_valid_r[c] <= forward_start[c];
        end else if (forward_start[c]) begin
          order_valid_r[c] <= 1'b1;
        end
        if (forward_start[c]) begin
          order_symbol_r[c] <= eq_in_r[c].tag.symbol;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      passed_now[c] = flight_r[c][0].valid && (flight_r[c][0].decision == DECISION_PASSED);
    end
  end

  a_one_passing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(passed_now))
  else $error("cup_select: passed frames of two chains in flight");

  a_one_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(forward_bin))
  else $error("cup_select: two chains forwarded in one cycle");

  a_one_chain_per_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eq.eq.valid && !o_eq.eq.first |-> out_open_r && !o_eq.cut && o_eq.chain == out_chain_r)
  else $error("cup_select: a symbol mixes chains or continues without its first bin");

  a_finished_or_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eq.eq.valid && o_eq.eq.first && out_open_r |-> o_eq.cut)
  else $error("cup_select: a symbol started before the open one ended or was cut");

  a_data_symbols_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eq.eq.valid |-> o_eq.eq.demap && o_eq.eq.tag.symbol != '0)
  else $error("cup_select: a preamble or a symbol without demap passed");

  a_handover_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handover_in_r.apply |-> 32'(handover_in_r.chain) < RX_CHAINS)
  else $error("cup_select: HANDOVER names a chain that the build does not have");

  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_chain_checks
    a_symbols_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        forward_start[c] && !pass[c] && order_valid_r[c] |-> eq_in_r[c].tag.symbol > order_symbol_r[c])
    else $error("cup_select: symbols of a passed frame of chain %0d out of order", c);

    a_newer_needs_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_r[c][1].valid |-> flight_r[c][0].valid)
    else $error("cup_select: newer frame without an older one");

    a_newer_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_r[c][1].valid |-> flight_r[c][1].decision == DECISION_OPEN)
    else $error("cup_select: the newer frame was decided");

    a_forward_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) forward_r[c] |-> passed_now[c])
    else $error("cup_select: open symbol without a passed frame");
  end
`endif

endmodule
