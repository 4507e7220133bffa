// Output selector cover points of the handover cases.
module cup_select_cover
  import cup_pkg::*;
#(
    parameter  int unsigned RX_CHAINS = 2,
    localparam int unsigned SLOT_W    = 1 + FRAME_W + T_W + 1 + 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input eqin_t [RX_CHAINS-1:0] eq_in_r,
    input sel_frame_t [RX_CHAINS-1:0] frame_in_r,
    input mode_e [RX_CHAINS-1:0] mode_in_r,
    input logic [RX_CHAINS-1:0] was_track_r,
    input chain_t serving_nxt,
    input chain_t prior_nxt,
    input logic handover_moves,
    input tstamp_t handover_t_nxt,
    input logic [RX_CHAINS-1:0] commit,
    input logic [RX_CHAINS-1:0] passed_cut,
    input logic [RX_CHAINS-1:0] pass,
    input logic [RX_CHAINS-1:0] refused,
    input logic [RX_CHAINS-1:0] not_ready,
    input logic [RX_CHAINS-1:0] frame_end,
    input logic [RX_CHAINS-1:0][1:0][SLOT_W-1:0] i_flight  // frame slots after the symbol match
);
  localparam logic [1:0] DECISION_OPEN = 2'd0;
  localparam logic [1:0] DECISION_PASSED = 2'd1;

  // Same field order as the selector's frame slot
  typedef struct packed {
    logic               valid;
    logic [FRAME_W-1:0] frame;
    tstamp_t            t;
    logic               after;
    logic [1:0]         decision;
  } slot_t;

  slot_t [RX_CHAINS-1:0] older;
  logic  [RX_CHAINS-1:0] open_before;  // an undecided frame committed before T_h

  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      slot_t slot;
      older[c] = i_flight[c][0];
      open_before[c] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        slot = i_flight[c][s];
        open_before[c] |= slot.valid && slot.decision == DECISION_OPEN && !slot.after;
      end
    end
  end

  // OLD AND NEW CHAIN
  // The serving chain has moved once prior differs from it.
  logic moved;
  logic old_passed;  // the old chain's passed frame is still in flight
  logic old_ends;  // the old chain's passed frame ends at its last bin
  logic new_commit_after;  // the new chain commits a frame at or after T_h
  logic new_pass;
  logic loss;

  assign moved = serving_nxt != prior_nxt;
  assign old_passed = older[prior_nxt].valid && older[prior_nxt].decision == DECISION_PASSED;
  assign old_ends = old_passed && frame_end[prior_nxt];
  assign new_commit_after = commit[serving_nxt] && ($signed(
      frame_in_r[serving_nxt].t - handover_t_nxt
  ) >= 0);
  assign new_pass = pass[serving_nxt];
  assign loss = (refused != '0) || (passed_cut != '0);

  // HANDOVER WITHOUT OVERLAP
  // Tracked from the HANDOVER that moved the serving chain: any frame refused
  // or cut, the end of the old chain's passed frame, the new chain's first
  // frame at or after T_h and its first pass.
  logic               loss_r;
  logic               old_end_r;
  logic               first_valid_r;
  logic [FRAME_W-1:0] first_frame_r;
  logic               new_passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_r        <= 1'b0;
      old_end_r     <= 1'b0;
      first_valid_r <= 1'b0;
      first_frame_r <= '0;
      new_passed_r  <= 1'b0;
    end else begin
      if (handover_moves) begin
        loss_r        <= loss;
        old_end_r     <= old_ends;
        first_valid_r <= new_commit_after;
        first_frame_r <= frame_in_r[serving_nxt].frame;
        new_passed_r  <= 1'b0;
      end else begin
        loss_r    <= loss_r || loss;
        old_end_r <= old_end_r || old_ends;
        if (!first_valid_r && new_commit_after) begin
          first_valid_r <= 1'b1;
          first_frame_r <= frame_in_r[serving_nxt].frame;
        end
        new_passed_r <= new_passed_r || new_pass;
      end
    end
  end

  // OLD FRAME CUT
  // The selector sees a switch and a datapath reset as the same cut input.
  // They differ in the next cycle: only a switch takes a chain from TRACK to
  // ACQUIRE, and a datapath reset holds the cut for a second cycle with the
  // chain DISABLED.
  logic [RX_CHAINS-1:0] old_cut;
  logic [RX_CHAINS-1:0] reanchor;
  logic [RX_CHAINS-1:0] cut_by_input_r;
  logic [RX_CHAINS-1:0] cut_switch;
  logic [RX_CHAINS-1:0] cut_dp_reset;
  logic [RX_CHAINS-1:0] cut_disable;
  logic [RX_CHAINS-1:0] cut_lock_lost;
  logic [RX_CHAINS-1:0] cut_reanchor;

  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      old_cut[c] = passed_cut[c] && moved && (chain_t'(c) == prior_nxt);
      reanchor[c] = frame_in_r[c].commit && frame_in_r[c].reanchor;
      cut_switch[c] = cut_by_input_r[c] && (mode_in_r[c] == MODE_ACQUIRE);
      cut_dp_reset[c] = cut_by_input_r[c] && (mode_in_r[c] == MODE_DISABLED) && frame_in_r[c].cut;
      cut_disable[c] = old_cut[c] && !frame_in_r[c].cut && !reanchor[c] && was_track_r[c] &&
          (mode_in_r[c] == MODE_DISABLED);
      cut_lock_lost[c] = old_cut[c] && !frame_in_r[c].cut && !reanchor[c] && was_track_r[c] &&
          (mode_in_r[c] == MODE_HOLDOVER);
      cut_reanchor[c] = old_cut[c] && !frame_in_r[c].cut && reanchor[c] &&
          (mode_in_r[c] == MODE_TRACK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_by_input_r <= '0;
    end else begin
      for (int c = 0; c < RX_CHAINS; c++) begin
        cut_by_input_r[c] <= old_cut[c] && frame_in_r[c].cut && (mode_in_r[c] == MODE_TRACK);
      end
    end
  end

  // COVER POINTS
  // The single-chain build has no handover to cover
  if (RX_CHAINS > 1) begin : g_chains
    c_ho_no_overlap :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        moved && !handover_moves && new_pass && !new_passed_r && first_valid_r &&
        eq_in_r[serving_nxt].tag.frame == first_frame_r && old_end_r && !loss_r && !loss);
    c_ho_overlap_refused :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        moved && refused[serving_nxt] && old_passed);
    c_ho_overlap_open :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        moved && refused[serving_nxt] && !old_passed && open_before[prior_nxt]);
    c_ho_cut_switch :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_switch != '0);
    c_ho_cut_dp_reset :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_dp_reset != '0);
    c_ho_cut_disable :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_disable != '0);
    c_ho_cut_lock_lost :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_lock_lost != '0);
    c_ho_cut_reanchor :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cut_reanchor != '0);
    c_ho_not_ready :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) not_ready != '0);
  end
endmodule

bind cup_select cup_select_cover #(
    .RX_CHAINS(RX_CHAINS)
) u_cover (
    .*,
    .i_flight(flight_shift)
);
