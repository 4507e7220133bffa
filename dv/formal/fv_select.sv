// Formal and simulation checks of the output selector: one chain at the equalizer, how a passed frame ends, and progress after a handover.
module fv_select
  import cup_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input eqin_t      [1:0] i_eq,
    input sel_frame_t [1:0] i_frame,
    input mode_e      [1:0] i_mode,
    input handover_t        i_handover
);

  localparam int unsigned CHAINS = 2;
  localparam logic [SYMBOL_W-1:0] LAST = SYMBOL_W'(SYMS_PER_FRAME - 1);
  localparam logic [1:0] OPEN = 2'd0;  // decision codes of the selector's slots
  localparam logic [1:0] PASSED = 2'd1;

  seleq_t                   out;
  sel_status_t              status;
  sel_ev_t     [CHAINS-1:0] ev;
  count_t      [CHAINS-1:0] cut_count;
  count_t      [CHAINS-1:0] refused_count;
  count_t      [CHAINS-1:0] passed_count;

  cup_select #(
      .RX_CHAINS(CHAINS)
  ) u_select (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eq           (i_eq),
      .i_frame        (i_frame),
      .i_mode         (i_mode),
      .i_handover     (i_handover),
      .o_eq           (out),
      .o_status       (status),
      .o_ev           (ev),
      .o_cut_count    (cut_count),
      .o_refused_count(refused_count),
      .o_passed_count (passed_count)
  );

  // INPUTS AS THE SELECTOR DECIDES ON THEM
  // The selector registers its inputs and decides one cycle later
  eqin_t      [CHAINS-1:0] eq_d;
  sel_frame_t [CHAINS-1:0] frame_d;
  mode_e      [CHAINS-1:0] mode_d;
  logic       [CHAINS-1:0] track_d;  // mode one cycle before mode_d was TRACK
  handover_t               handover_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_d       <= '0;
      frame_d    <= '0;
      mode_d     <= {CHAINS{MODE_DISABLED}};
      track_d    <= '0;
      handover_d <= '0;
    end else begin
      eq_d       <= i_eq;
      frame_d    <= i_frame;
      mode_d     <= i_mode;
      handover_d <= i_handover;
      for (int c = 0; c < CHAINS; c++) begin
        track_d[c] <= mode_d[c] == MODE_TRACK;
      end
    end
  end

  // SERVING CHAIN AND T_h
  // Kept here from the HANDOVER inputs, with a full 64-bit signed difference.
  // The selector takes a HANDOVER before the cuts, commits and decisions of
  // its cycle, so the checks below use the values after it.
  logic    handover_moves;
  chain_t  serving_nxt;
  chain_t  prior_nxt;
  tstamp_t handover_t_nxt;
  chain_t  serving_r;
  chain_t  prior_r;
  tstamp_t handover_t_r;

  assign handover_moves = handover_d.apply && handover_d.chain != serving_r;
  assign serving_nxt = handover_moves ? handover_d.chain : serving_r;
  assign prior_nxt = handover_moves ? serving_r : prior_r;
  assign handover_t_nxt = handover_moves ? handover_d.apply_time : handover_t_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serving_r    <= '0;
      prior_r      <= '0;
      handover_t_r <= '0;
    end else begin
      serving_r    <= serving_nxt;
      prior_r      <= prior_nxt;
      handover_t_r <= handover_t_nxt;
    end
  end

  function automatic logic after_handover(tstamp_t t, tstamp_t reference);
    return $signed(t - reference) >= 0;
  endfunction

  // FRAMES IN FLIGHT, AS THE SELECTOR HOLDS THEM
  logic [CHAINS-1:0]              passed;
  logic [CHAINS-1:0][FRAME_W-1:0] passed_frame;
  logic [CHAINS-1:0]              newer_valid;
  logic [CHAINS-1:0][FRAME_W-1:0] newer_frame;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      passed[c] = u_select.flight_r[c][0].valid && u_select.flight_r[c][0].decision == PASSED;
      passed_frame[c] = u_select.flight_r[c][0].frame;
      newer_valid[c] = u_select.flight_r[c][1].valid;
      newer_frame[c] = u_select.flight_r[c][1].frame;
    end
  end

  // CHAIN EVENTS OF THE CYCLE
  logic [CHAINS-1:0] own_cut;
  logic [CHAINS-1:0] commit_taken;  // not refused for DISABLED or a cut pulse
  logic [CHAINS-1:0] pushed_out;  // a third frame ends the older one

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      own_cut[c] = frame_d[c].cut || (frame_d[c].commit && frame_d[c].reanchor) ||
          mode_d[c] == MODE_DISABLED || (track_d[c] && mode_d[c] != MODE_TRACK);
      commit_taken[c] = frame_d[c].commit && !frame_d[c].cut && mode_d[c] != MODE_DISABLED;
      pushed_out[c] = commit_taken[c] && newer_valid[c] && !own_cut[c];
    end
  end

  // INPUT SYMBOL OF EACH CHAIN
  logic [CHAINS-1:0][ FRAME_W-1:0] in_frame_r;
  logic [CHAINS-1:0][SYMBOL_W-1:0] in_symbol_r;
  logic [CHAINS-1:0][ FRAME_W-1:0] in_frame;
  logic [CHAINS-1:0][SYMBOL_W-1:0] in_symbol;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      in_frame[c]  = eq_d[c].first ? eq_d[c].tag.frame : in_frame_r[c];
      in_symbol[c] = eq_d[c].first ? eq_d[c].tag.symbol : in_symbol_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r  <= '0;
      in_symbol_r <= '0;
    end else begin
      for (int c = 0; c < CHAINS; c++) begin
        if (eq_d[c].valid) begin
          in_frame_r[c]  <= in_frame[c];
          in_symbol_r[c] <= in_symbol[c];
        end
      end
    end
  end

  // ALLOWED ENDS OF A PASSED FRAME
  // The last bin of its last symbol, a cut of its own chain, a symbol of the
  // chain's newer frame in flight, or a third commit of its chain
  logic [CHAINS-1:0]              may_end;
  logic [CHAINS-1:0]              passed_r;
  logic [CHAINS-1:0][FRAME_W-1:0] passed_frame_r;
  logic [CHAINS-1:0]              may_end_r;
  logic [CHAINS-1:0]              ended_right;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      may_end[c] = own_cut[c] || pushed_out[c] ||
          (eq_d[c].valid && eq_d[c].last && in_frame[c] == passed_frame[c] && in_symbol[c] == LAST) ||
          (eq_d[c].valid && eq_d[c].first && newer_valid[c] &&
           eq_d[c].tag.frame == newer_frame[c] && eq_d[c].tag.frame != passed_frame[c]);
      ended_right[c] = !passed_r[c] || (passed[c] && passed_frame[c] == passed_frame_r[c]) ||
          may_end_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r       <= '0;
      passed_frame_r <= '0;
      may_end_r      <= '0;
    end else begin
      passed_r       <= passed;
      passed_frame_r <= passed_frame;
      may_end_r      <= may_end;
    end
  end

  // OUTPUT SYMBOLS
  logic   open_r;  // a symbol has started at the output and not ended
  chain_t open_chain_r;
  logic   out_open;  // the same after this cycle's output
  chain_t out_open_chain;
  logic   continues_right;
  logic   starts_right;
  logic   first_passing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      open_chain_r <= '0;
    end else begin
      open_r       <= out_open;
      open_chain_r <= out_open_chain;
    end
  end

  assign out_open = out.eq.valid ? !out.eq.last : open_r && !out.cut;
  assign out_open_chain = (out.eq.valid && out.eq.first) ? out.chain : open_chain_r;

  assign continues_right = !out.eq.valid || out.eq.first ||
      (open_r && !out.cut && out.chain == open_chain_r);
  assign starts_right = !out.eq.valid || !out.eq.first || !open_r || out.cut;
  assign first_passing = !out.eq.valid || !out.eq.first || out.eq.last ||
      (status.passing && status.passing_chain == out.chain);

  // WHOLE SYMBOLS OF A PASSED FRAME
  // A first data bin of the passed frame with demap set goes to the
  // equalizer, and so does every further bin of a symbol open there, unless
  // the chain's own cut or a third commit ends the frame
  logic  [CHAINS-1:0] deliver;
  logic  [CHAINS-1:0] deliver_r;
  eqin_t [CHAINS-1:0] eq_r;  // input bin one cycle after the selector took it
  logic  [CHAINS-1:0] whole_right;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      deliver[c] = eq_d[c].valid && !own_cut[c] && !pushed_out[c] &&
          (eq_d[c].first ? passed[c] && eq_d[c].tag.frame == passed_frame[c] &&
           eq_d[c].tag.symbol != '0 && eq_d[c].demap : out_open && out_open_chain == chain_t'(c));
      whole_right[c] = !deliver_r[c] ||
          (out.eq == eq_r[c] && out.chain == chain_t'(c) && (out.eq.first || !out.cut));
    end
  end

  // PROGRESS
  // The first data symbol of an open frame of the serving chain that starts
  // at or after T_h reaches the selector in TRACK, and the other chain holds
  // neither a passed frame nor an open one from before T_h that belongs: the
  // frame is passed, and with demap set its first bin is at the equalizer
  // input one cycle later. The other chain's cut, commit and HANDOVER of the
  // same cycle count first, as in the selector.
  logic    [CHAINS-1:0] found;  // the symbol's frame is in flight and open
  tstamp_t [CHAINS-1:0] found_t;
  logic    [CHAINS-1:0] held_passed;  // the other chain holds the stream
  logic    [CHAINS-1:0] held_open;
  logic    [CHAINS-1:0] ready;
  logic    [CHAINS-1:0] waits;
  logic    [CHAINS-1:0] ready_r;
  logic    [CHAINS-1:0] waits_r;
  count_t  [CHAINS-1:0] passed_count_r;
  logic    [CHAINS-1:0] progress_right;
  logic    [CHAINS-1:0] wait_right;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      int   o;
      logic older_match;
      logic newer_match;
      o = 1 - c;

      // matched as the selector matches a first bin
      older_match = u_select.flight_r[c][0].valid && !pushed_out[c] &&
          u_select.flight_r[c][0].frame == eq_d[c].tag.frame;
      newer_match = u_select.flight_r[c][1].valid && !older_match &&
          u_select.flight_r[c][1].frame == eq_d[c].tag.frame;
      found[c] = !own_cut[c] &&
          ((older_match && u_select.flight_r[c][0].decision == OPEN) ||
           (newer_match && u_select.flight_r[c][1].decision == OPEN));
      found_t[c] = older_match ? u_select.flight_r[c][0].t : u_select.flight_r[c][1].t;

      // frames of the other chain after its cut and commit
      held_passed[c] = 1'b0;
      held_open[c] = commit_taken[o] && chain_t'(o) == prior_nxt &&
          !after_handover(frame_d[o].t, handover_t_nxt);
      for (int s = 0; s < 2; s++) begin
        if (!own_cut[o] && !(s == 0 && pushed_out[o]) && u_select.flight_r[o][s].valid) begin
          if (u_select.flight_r[o][s].decision == PASSED) begin
            held_passed[c] = 1'b1;
          end
          if (u_select.flight_r[o][s].decision == OPEN && chain_t'(o) == prior_nxt &&
              !after_handover(
                  u_select.flight_r[o][s].t, handover_t_nxt
              )) begin
            held_open[c] = 1'b1;
          end
        end
      end

      ready[c] = eq_d[c].valid && eq_d[c].first && eq_d[c].tag.symbol != '0 && found[c] &&
          mode_d[c] == MODE_TRACK && serving_nxt == chain_t'(c) &&
          after_handover(found_t[c], handover_t_nxt) && !held_passed[c] && !held_open[c];

      // a first bin of the other chain in the same cycle may end or refuse
      // the frame that holds, which the rule of one-cycle decisions covers
      waits[c] = eq_d[c].valid && eq_d[c].first && eq_d[c].tag.symbol != '0 && found[c] &&
          (held_passed[c] || held_open[c]) && !(eq_d[o].valid && eq_d[o].first);

      progress_right[c] = !ready_r[c] ||
          ((passed_count[c] == passed_count_r[c] + 1'b1 || passed_count_r[c] == '1) &&
           (!eq_r[c].demap || (out.eq == eq_r[c] && out.chain == chain_t'(c))));
      wait_right[c] = !waits_r[c] || passed_count[c] == passed_count_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_r           <= '0;
      deliver_r      <= '0;
      ready_r        <= '0;
      waits_r        <= '0;
      passed_count_r <= '0;
    end else begin
      eq_r           <= eq_d;
      deliver_r      <= deliver;
      ready_r        <= ready;
      waits_r        <= waits;
      passed_count_r <= passed_count;
    end
  end

  // INVARIANTS
  // Registers of this wrapper and of the selector that hold the same facts,
  // and the after bit of every frame against the last T_h
  logic mirrors_right;
  logic after_right;
  logic open_right;
  logic [CHAINS-1:0] forward_q;  // open symbols of the selector, as the output shows them

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_q <= '0;
    end else begin
      forward_q <= u_select.forward_r;
    end
  end

  assign open_right = (open_r == (forward_q != '0)) && (!open_r || forward_q[open_chain_r]);

  // The selector's open symbol and its last-symbol mark belong to the older frame
  logic symbol_right;

  always_comb begin
    symbol_right = 1'b1;
    for (int c = 0; c < CHAINS; c++) begin
      if ((u_select.forward_r[c] || u_select.last_symbol_r[c]) &&
          !(u_select.flight_r[c][0].valid && u_select.flight_r[c][0].frame == in_frame_r[c])) begin
        symbol_right = 1'b0;
      end
      if (u_select.last_symbol_r[c] && in_symbol_r[c] != LAST) begin
        symbol_right = 1'b0;
      end
    end
  end

  always_comb begin
    mirrors_right = (eq_d == u_select.eq_in_r) && (frame_d == u_select.frame_in_r) &&
        (mode_d == u_select.mode_in_r) && (track_d == u_select.was_track_r) &&
        (handover_d == u_select.handover_in_r) && (serving_r == u_select.serving_r) &&
        (prior_r == u_select.prior_r) && (handover_t_r == u_select.handover_t_r);
    after_right = 1'b1;
    for (int c = 0; c < CHAINS; c++) begin
      for (int s = 0; s < 2; s++) begin
        if (u_select.flight_r[c][s].valid && u_select.flight_r[c][s].after != after_handover(
                u_select.flight_r[c][s].t, handover_t_r
            )) begin
          after_right = 1'b0;
        end
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Never two chains at the equalizer
  p_one_passing :
  assert property (@(posedge i_clk) !i_rst_n || !(passed[0] && passed[1]));
  p_one_chain :
  assert property (@(posedge i_clk) !i_rst_n || continues_right);
  p_finished_or_cut :
  assert property (@(posedge i_clk) !i_rst_n || starts_right);
  p_first_passing :
  assert property (@(posedge i_clk) !i_rst_n || first_passing);

  // A passed frame ends only at its last symbol or by its own chain
  p_end_own_0 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || ended_right[0]);
  p_end_own_1 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || ended_right[1]);
  p_whole_0 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || whole_right[0]);
  p_whole_1 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || whole_right[1]);

  // The next frame of the new chain is passed at its first data symbol
  p_progress_0 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || progress_right[0]);
  p_progress_1 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || progress_right[1]);

  // ... and not before the old frame ends, whichever first symbol comes first
  p_wait_old_0 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || wait_right[0]);
  p_wait_old_1 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || wait_right[1]);

  // Invariants of the frame slots, which the induction needs
  p_newer_needs_older :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_select.flight_r[0][1].valid || u_select.flight_r[0][0].valid) &&
                    (!u_select.flight_r[1][1].valid || u_select.flight_r[1][0].valid)));
  p_newer_open :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_select.flight_r[0][1].valid || u_select.flight_r[0][1].decision == OPEN) &&
                    (!u_select.flight_r[1][1].valid || u_select.flight_r[1][1].decision == OPEN)));
  p_forward_passed :
  assert property (@(posedge i_clk) !i_rst_n || ((u_select.forward_r & ~passed) == '0));
  p_mirrors :
  assert property (@(posedge i_clk) !i_rst_n || mirrors_right);
  p_after_bits :
  assert property (@(posedge i_clk) !i_rst_n || after_right);
  p_open :
  assert property (@(posedge i_clk) init_r || !i_rst_n || open_right);
  p_symbol :
  assert property (@(posedge i_clk) !i_rst_n || symbol_right);

  c_handover_pass :
  cover property (@(posedge i_clk) i_rst_n && ready_r[1] && passed_count[1] != '0);
  c_refused :
  cover property (@(posedge i_clk) i_rst_n && ev[1].refused);
  c_wait_open :
  cover property (@(posedge i_clk) i_rst_n && waits[1] && !held_passed[1]);
  c_progress_handover :
  cover property (@(posedge i_clk) i_rst_n && ready[1] && handover_moves);
  c_whole :
  cover property (@(posedge i_clk) i_rst_n && deliver[0] && !eq_d[0].first);
  c_cut :
  cover property (@(posedge i_clk) i_rst_n && ev[0].cut && out.cut);
  c_last_symbol_end :
  cover property (@(posedge i_clk) i_rst_n && passed_r[1] && !passed[1] && !own_cut[1] &&
                  out.eq.valid && out.eq.last && out.eq.tag.symbol == LAST);
`else
  p_one_passing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(passed[0] && passed[1]))
  else $error("fv_select: passed frames of both chains in flight");
  p_one_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out.eq.valid && !out.eq.first |-> open_r && !out.cut && out.chain == open_chain_r)
  else $error("fv_select: a symbol at the equalizer mixes chains");
  p_finished_or_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out.eq.valid && out.eq.first && open_r |-> out.cut)
  else $error("fv_select: a symbol started before the open one ended or was cut");
  p_first_passing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out.eq.valid && out.eq.first && !out.eq.last |-> status.passing && status.passing_chain == out.chain)
  else $error("fv_select: a symbol starts outside its chain's passed frame");

  for (genvar c = 0; c < CHAINS; c++) begin : g_chain
    p_end_own :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        passed[c] |=> (passed[c] && passed_frame[c] == $past(
        passed_frame[c]
    )) || $past(
        may_end[c]
    ))
    else $error("fv_select: a passed frame of chain %0d ended early", c);
    p_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deliver[c] |=> out.eq == $past(
        eq_d[c]
    ) && out.chain == chain_t'(c) && (out.eq.first || !out.cut))
    else $error("fv_select: a bin of a passed frame of chain %0d did not reach the equalizer", c);
    p_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ready[c] |=> (passed_count[c] == $past(
        passed_count[c]
    ) + 1'b1 || $past(
        passed_count[c]
    ) == '1) && (!$past(
        eq_d[c].demap
    ) || (out.eq == $past(
        eq_d[c]
    ) && out.chain == chain_t'(c))))
    else $error("fv_select: frame of chain %0d not passed after the old frame ended", c);
    p_wait_old :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waits[c] |=> passed_count[c] == $past(
        passed_count[c]
    ))
    else $error("fv_select: frame of chain %0d passed while the old frame holds the stream", c);
    p_newer_needs_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        newer_valid[c] |-> u_select.flight_r[c][0].valid)
    else $error("fv_select: newer frame of chain %0d without an older one", c);
    p_newer_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        newer_valid[c] |-> u_select.flight_r[c][1].decision == OPEN)
    else $error("fv_select: newer frame of chain %0d decided", c);
  end

  p_forward_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (u_select.forward_r & ~passed) == '0)
  else $error("fv_select: open symbol without a passed frame");
  p_mirrors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mirrors_right)
  else $error("fv_select: serving chain, T_h or inputs differ from the selector's");
  p_after_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) after_right)
  else $error("fv_select: after bit of a frame differs from C - T_h");
  p_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> open_right)
  else $error("fv_select: open output symbol differs from the selector's");
  p_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) symbol_right)
  else $error("fv_select: open symbol outside the older frame");
`endif

endmodule
