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
  // Kept here from the HANDOVER inputs, with a full 64-bit signed difference
  chain_t  serving_r;
  chain_t  prior_r;
  tstamp_t handover_t_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serving_r    <= '0;
      prior_r      <= '0;
      handover_t_r <= '0;
    end else if (handover_d.apply && handover_d.chain != serving_r) begin
      serving_r    <= handover_d.chain;
      prior_r      <= serving_r;
      handover_t_r <= handover_d.apply_time;
    end
  end

  function automatic logic after_handover(tstamp_t t, tstamp_t reference);
    return $signed(t - reference) >= 0;
  endfunction

  // FRAMES IN FLIGHT, AS THE SELECTOR HOLDS THEM
  logic [CHAINS-1:0]              passed;
  logic [CHAINS-1:0][FRAME_W-1:0] passed_frame;
  logic [CHAINS-1:0]              newer_valid;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      passed[c] = u_select.flight_r[c][0].valid && u_select.flight_r[c][0].decision == 2'd1;
      passed_frame[c] = u_select.flight_r[c][0].frame;
      newer_valid[c] = u_select.flight_r[c][1].valid;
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
  // Its own chain's cut, the last bin of its last symbol, a symbol of another
  // frame of its chain, or a commit of its chain with two frames in flight
  logic [CHAINS-1:0] own_cut;
  logic [CHAINS-1:0] may_end;
  logic [CHAINS-1:0] passed_r;
  logic [CHAINS-1:0][FRAME_W-1:0] passed_frame_r;
  logic [CHAINS-1:0] may_end_r;
  logic [CHAINS-1:0] ended_right;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      own_cut[c] = frame_d[c].cut || (frame_d[c].commit && frame_d[c].reanchor) ||
          mode_d[c] == MODE_DISABLED || (track_d[c] && mode_d[c] != MODE_TRACK);
      may_end[c] = own_cut[c] ||
          (eq_d[c].valid && eq_d[c].last && in_frame[c] == passed_frame[c] && in_symbol[c] == LAST) ||
          (eq_d[c].valid && eq_d[c].first && eq_d[c].tag.frame != passed_frame[c]) ||
          (frame_d[c].commit && newer_valid[c]);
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

  // PROGRESS
  // The first data symbol of an open frame of the serving chain that starts at
  // or after T_h reaches the selector in TRACK, and no frame of the other
  // chain is passed or open and belonging from before T_h: the frame is
  // passed and its first bin is at the equalizer input one cycle later.
  logic [CHAINS-1:0] ready;
  logic [CHAINS-1:0] waits;  // the same symbol while the other chain still holds the stream
  logic [CHAINS-1:0] waits_r;
  logic [CHAINS-1:0] wait_right;
  logic [CHAINS-1:0][FRAME_W-1:0] ready_frame;
  logic [CHAINS-1:0] ready_r;
  logic [CHAINS-1:0][FRAME_W-1:0] ready_frame_r;
  count_t [CHAINS-1:0] passed_count_r;
  logic [CHAINS-1:0] progress_right;

  always_comb begin
    for (int c = 0; c < CHAINS; c++) begin
      int o;
      logic found;
      logic clear_other;
      tstamp_t found_t;
      o = 1 - c;
      found = 1'b0;
      found_t = '0;
      for (int s = 0; s < 2; s++) begin
        if (!found && u_select.flight_r[c][s].valid &&
            u_select.flight_r[c][s].frame == eq_d[c].tag.frame &&
            u_select.flight_r[c][s].decision == 2'd0 &&
            (s == 0 || u_select.flight_r[c][0].frame != eq_d[c].tag.frame)) begin
          found   = 1'b1;
          found_t = u_select.flight_r[c][s].t;
        end
      end
      // a frame that the other chain commits in this cycle is in flight too
      clear_other = !frame_d[o].commit || after_handover(frame_d[o].t, handover_t_r) ||
          chain_t'(o) != prior_r;
      for (int s = 0; s < 2; s++) begin
        if (u_select.flight_r[o][s].valid) begin
          if (u_select.flight_r[o][s].decision == 2'd1) begin
            clear_other = 1'b0;
          end
          if (u_select.flight_r[o][s].decision == 2'd0 && !after_handover(
                  u_select.flight_r[o][s].t, handover_t_r
              ) && chain_t'(o) == prior_r) begin
            clear_other = 1'b0;
          end
        end
      end
      ready[c] = eq_d[c].valid && eq_d[c].first && eq_d[c].demap && eq_d[c].tag.symbol != '0 &&
          found && mode_d[c] == MODE_TRACK && !own_cut[c] && !frame_d[c].commit &&
          !handover_d.apply && serving_r == chain_t'(c) && after_handover(found_t, handover_t_r) &&
          clear_other;
      waits[c] = eq_d[c].valid && eq_d[c].first && eq_d[c].tag.symbol != '0 && found &&
          !clear_other && !frame_d[c].commit && !frame_d[o].commit && !handover_d.apply && !own_cut[o] &&
          !(eq_d[o].valid && eq_d[o].first);
      wait_right[c] = !waits_r[c] || passed_count[c] == passed_count_r[c];
      ready_frame[c] = eq_d[c].tag.frame;
      progress_right[c] = !ready_r[c] ||
          (out.eq.valid && out.eq.first && out.chain == chain_t'(c) &&
           out.eq.tag.frame == ready_frame_r[c] &&
           (passed_count[c] == passed_count_r[c] + 1'b1 || passed_count_r[c] == '1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r        <= '0;
      waits_r        <= '0;
      ready_frame_r  <= '0;
      passed_count_r <= '0;
    end else begin
      ready_r        <= ready;
      waits_r        <= waits;
      ready_frame_r  <= ready_frame;
      passed_count_r <= passed_count;
    end
  end

  // OUTPUT SYMBOLS
  logic   open_r;  // a symbol has started at the output and not ended
  chain_t open_chain_r;
  logic   continues_right;
  logic   starts_right;
  logic   first_passing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      open_chain_r <= '0;
    end else if (out.eq.valid) begin
      open_r <= !out.eq.last;
      if (out.eq.first) begin
        open_chain_r <= out.chain;
      end
    end else if (out.cut) begin
      open_r <= 1'b0;
    end
  end

  assign continues_right = !out.eq.valid || out.eq.first ||
      (open_r && !out.cut && out.chain == open_chain_r);
  assign starts_right = !out.eq.valid || !out.eq.first || !open_r || out.cut;
  assign first_passing = !out.eq.valid || !out.eq.first || out.eq.last ||
      (status.passing && status.passing_chain == out.chain);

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

  // The next frame of the new chain is passed one cycle after its first data symbol
  p_progress_0 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || progress_right[0]);
  p_progress_1 :
  assert property (@(posedge i_clk) init_r || !i_rst_n || progress_right[1]);

  // ... and not before: an old frame from before T_h, in flight and not
  // refused, holds the stream whichever first symbol comes first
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
                   ((!u_select.flight_r[0][1].valid || u_select.flight_r[0][1].decision == 2'd0) &&
                    (!u_select.flight_r[1][1].valid || u_select.flight_r[1][1].decision == 2'd0)));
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
    else $error("fv_select: a passed frame of chain %0d ended by another chain's event", c);
    p_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ready[c] |=> out.eq.valid && out.eq.first && out.chain == chain_t'(c) &&
        out.eq.tag.frame == $past(
        ready_frame[c]
    ) && (passed_count[c] == $past(
        passed_count[c]
    ) + 1'b1 || $past(
        passed_count[c]
    ) == '1))
    else $error("fv_select: frame of chain %0d not passed after the old frame ended", c);
    p_wait_old :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waits[c] |=> passed_count[c] == $past(
        passed_count[c]
    ))
    else $error("fv_select: frame of chain %0d passed while the old frame holds the stream", c);
  end

  p_newer_needs_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      newer_valid[0] |-> u_select.flight_r[0][0].valid);
  p_forward_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (u_select.forward_r & ~passed) == '0);
`endif

endmodule
