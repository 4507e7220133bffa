// Formal and simulation checks of the LLR output against an input symbol model and two tracked symbols.
module fv_llr_out
  import cup_pkg::*;
#(
    parameter int unsigned SHORT_BINS = 2933,  // data bins of pilot phases 0 to 2
    parameter int unsigned LONG_BINS  = 2934   // data bins of pilot phase 3
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic    [1:0] i_flush,
    input llrbin_t       i_llr,
    input logic          i_tready,
    input logic          i_pick
);

  localparam int unsigned CHAINS = 2;
  localparam int unsigned BINS_W = $clog2(LONG_BINS + 1);
  localparam int unsigned LLRS_W = BINS_W + 4;

  typedef struct packed {
    logic [FRAME_W-1:0]  frame;
    logic [SYMBOL_W-1:0] symbol;
  } tag_t;

  logic                  tvalid;
  logic     [      47:0] tdata;
  logic                  tlast;
  logic     [      31:0] tuser;
  count_t   [CHAINS-1:0] drop_count;
  count_t   [CHAINS-1:0] symbol_count;
  sym_tag_t              drop_tag;
  chain_t                drop_chain;

  cup_llr_out #(
      .RX_CHAINS(CHAINS)
  ) u_llr_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_llr         (i_llr),
      .o_tvalid      (tvalid),
      .i_tready      (i_tready),
      .o_tdata       (tdata),
      .o_tlast       (tlast),
      .o_tuser       (tuser),
      .o_drop_count  (drop_count),
      .o_drop_tag    (drop_tag),
      .o_drop_chain  (drop_chain),
      .o_symbol_count(symbol_count)
  );

  // SYMBOL SIZES
  function automatic logic [BINS_W-1:0] due_bins(logic [SYMBOL_W-1:0] symbol);
    return (symbol[1:0] == 2'd0) ? BINS_W'(LONG_BINS) : BINS_W'(SHORT_BINS);
  endfunction

  function automatic logic [LLRS_W-1:0] symbol_llrs(logic [1:0] modulation,
                                                    logic [SYMBOL_W-1:0] symbol);
    return LLRS_W'(due_bins(symbol)) * LLRS_W'({modulation, 1'b0} + 3'd2);
  endfunction

  function automatic logic [LLRS_W-1:0] beats_of(logic [1:0] modulation,
                                                 logic [SYMBOL_W-1:0] symbol);
    return (symbol_llrs(modulation, symbol) + LLRS_W'(7)) >> 3;
  endfunction

  // PORT FIELDS
  tag_t         out_tag;
  chain_t       out_chain;
  logic   [1:0] out_mod;
  logic         out_drop;
  logic   [2:0] out_count;
  tag_t         in_tag;
  logic         handshake;

  assign out_tag.symbol = tuser[6:0];
  assign out_tag.frame = tuser[22:7];
  assign out_mod = tuser[24:23];
  assign out_drop = tuser[25];
  assign out_count = tuser[28:26];
  assign out_chain = tuser[29];
  assign in_tag.symbol = i_llr.tag.symbol;
  assign in_tag.frame = i_llr.tag.frame;
  assign handshake = tvalid && i_tready;

  // INPUT SYMBOL MODEL
  // A symbol ends with its last due bin; a new first bin, an early last flag
  // or a bin of another chain makes it malformed. Bins of a flushed chain are
  // ignored, and a cut or a flush of its chain ends an admitted symbol quietly.
  logic                bin;
  logic                first;
  logic                in_active_r;
  logic                in_admitted_r;
  chain_t              in_chain_r;
  logic   [BINS_W-1:0] in_left_r;  // bins still due, this one included
  logic                quiet;
  logic                live;
  logic                sym_done;
  logic                malformed;
  logic                admit;
  logic                model_drop;
  logic                model_abort;
  tag_t                last_tag_r;  // tag of the latest first bin
  logic   [       1:0] in_mod_r;
  logic                tag_rises;
  logic                mod_kept;
  logic                disturbed;  // a flush or a cut in this cycle

  assign admit = u_llr_out.admit;
  assign bin = i_rst_n && i_llr.valid && !i_flush[i_llr.chain];
  assign first = bin && i_llr.first;
  assign quiet = i_rst_n && in_active_r && (i_llr.cut || i_flush[in_chain_r]);
  assign live = in_active_r && !quiet;
  assign malformed = bin && live &&
      (i_llr.first || (i_llr.last && in_left_r != BINS_W'(1)) || i_llr.chain != in_chain_r);
  assign sym_done = bin && !i_llr.first && live && !malformed && (in_left_r == BINS_W'(1));
  assign model_drop = first && !admit;
  assign model_abort = malformed && in_admitted_r;
  assign tag_rises = !first || (in_tag > last_tag_r);
  assign mod_kept = !bin || i_llr.first || !in_active_r || (i_llr.modulation == in_mod_r);
  assign disturbed = (i_flush != '0) || i_llr.cut;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_tag_r <= '0;
    end else if (first) begin
      last_tag_r <= in_tag;
    end
    if (first) begin
      in_mod_r <= i_llr.modulation;
    end
  end

  // A refused symbol is followed too, so that its bins are classified, but
  // only an admitted one can be cut quietly or aborted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_active_r   <= 1'b0;
      in_admitted_r <= 1'b0;
      in_chain_r    <= '0;
      in_left_r     <= '0;
    end else if (first) begin
      in_active_r   <= 1'b1;
      in_admitted_r <= admit;
      in_chain_r    <= i_llr.chain;
      in_left_r     <= due_bins(i_llr.tag.symbol) - 1'b1;
    end else if (malformed || sym_done || (in_active_r && !in_admitted_r && disturbed) ||
                 (quiet && in_admitted_r)) begin
      in_active_r   <= 1'b0;
      in_admitted_r <= 1'b0;
    end else if (bin && live) begin
      in_left_r <= in_left_r - 1'b1;
    end
  end

  // DROPS
  // Without flushes and cuts, the next admitted symbol is owed the drop flag
  // after a refused or aborted symbol, as in a single chain.
  count_t [CHAINS-1:0] drops_r;
  logic                flag_owed_r;
  logic                calm_r;  // no flush or cut since the last admission

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_r <= '0;
      flag_owed_r <= 1'b0;
      calm_r <= 1'b1;
    end else begin
      for (int c = 0; c < CHAINS; c++) begin
        drops_r[c] <= drops_r[c] + count_t'(model_drop && i_llr.chain == chain_t'(c)) +
            count_t'(model_abort && in_chain_r == chain_t'(c));
      end
      if (admit) begin
        flag_owed_r <= 1'b0;
        calm_r <= !disturbed;
      end else begin
        flag_owed_r <= flag_owed_r || model_drop || model_abort;
        calm_r <= calm_r && !disturbed;
      end
    end
  end

  // TRACKED SYMBOLS
  // Symbol A and a later symbol B are picked at admission and followed to
  // the port. Killed means lawfully lost: malformed, cut, or flushed before
  // its packet was shown.
  logic   a_valid_r;
  tag_t   a_tag_r;
  chain_t a_chain_r;
  logic   a_current_r;
  logic   a_complete_r;
  logic   a_killed_r;
  logic   a_shown_r;
  logic   a_sent_r;
  logic   a_flag_r;
  logic   a_calm_r;  // no flush or cut from the admission before A to its packet
  logic   a_out;
  logic   b_valid_r;
  tag_t   b_tag_r;
  chain_t b_chain_r;
  logic   b_out;
  logic   pick_a;
  logic   pick_b;
  logic   a_settled;
  logic   rearm;

  assign pick_a = i_pick && admit && !a_valid_r;
  assign pick_b = i_pick && admit && a_valid_r && !b_valid_r;
  assign a_out = a_valid_r && tvalid && (out_tag == a_tag_r) && (out_chain == a_chain_r);
  assign b_out = b_valid_r && tvalid && (out_tag == b_tag_r) && (out_chain == b_chain_r);
  assign a_settled = a_valid_r && (a_sent_r || a_killed_r);
  assign rearm = a_settled && (!b_valid_r || (b_out && i_tready && tlast) || disturbed);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r    <= 1'b0;
      a_tag_r      <= '0;
      a_chain_r    <= '0;
      a_current_r  <= 1'b0;
      a_complete_r <= 1'b0;
      a_killed_r   <= 1'b0;
      a_shown_r    <= 1'b0;
      a_sent_r     <= 1'b0;
      a_flag_r     <= 1'b0;
      a_calm_r     <= 1'b0;
      b_valid_r    <= 1'b0;
      b_tag_r      <= '0;
      b_chain_r    <= '0;
    end else begin
      if (pick_a) begin
        a_valid_r   <= 1'b1;
        a_tag_r     <= in_tag;
        a_chain_r   <= i_llr.chain;
        a_current_r <= 1'b1;
        a_flag_r    <= flag_owed_r || model_abort;
        a_calm_r    <= calm_r && !disturbed;
      end else begin
        if (a_current_r && (malformed || sym_done || quiet)) begin
          a_current_r <= 1'b0;
        end
        if (a_valid_r && disturbed && !a_shown_r && !a_out) begin
          a_calm_r <= 1'b0;
        end
      end
      if (a_current_r && sym_done) begin
        a_complete_r <= 1'b1;
      end
      if ((a_current_r && (malformed || quiet)) ||
          (a_valid_r && i_flush[a_chain_r] && !a_shown_r && !a_out)) begin
        a_killed_r <= 1'b1;
      end
      if (a_out) begin
        a_shown_r <= 1'b1;
      end
      if (a_out && i_tready && tlast) begin
        a_sent_r <= 1'b1;
      end
      if (pick_b) begin
        b_valid_r <= 1'b1;
        b_tag_r   <= in_tag;
        b_chain_r <= i_llr.chain;
      end
      // Free the trackers for new picks once their symbols are settled
      if (rearm) begin
        a_valid_r    <= 1'b0;
        a_current_r  <= 1'b0;
        a_complete_r <= 1'b0;
        a_killed_r   <= 1'b0;
        a_shown_r    <= 1'b0;
        a_sent_r     <= 1'b0;
        b_valid_r    <= 1'b0;
      end
    end
  end

  // PACKET STATE AT THE PORT
  logic [LLRS_W-1:0] beat_r;
  logic [LLRS_W-1:0] beats;
  logic [LLRS_W-1:0] last_llrs;
  logic [      31:0] first_user_r;
  logic              stall_r;
  logic [      47:0] tdata_r;
  logic [      31:0] tuser_r;
  logic              tlast_r;
  logic              last_due;
  logic              fields_kept;
  logic              count_right;
  logic              kept;
  logic              counts_right;

  assign beats = beats_of(out_mod, out_tag.symbol);
  assign last_llrs = symbol_llrs(out_mod, out_tag.symbol) - 1'b1;
  assign last_due = (beat_r + 1'b1 == beats);
  // symbol, frame, modulation, flag and chain stay over the packet
  assign fields_kept = (beat_r == '0) ||
      ((tuser[25:0] == first_user_r[25:0]) && (tuser[31:29] == first_user_r[31:29]));
  assign count_right = out_count == (last_due ? last_llrs[2:0] : 3'd7) && tuser[31:30] == 2'b00;
  assign kept = tvalid && (tdata == tdata_r) && (tuser == tuser_r) && (tlast == tlast_r);
  assign counts_right = (drop_count[0] == drops_r[0]) && (drop_count[1] == drops_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r  <= '0;
      stall_r <= 1'b0;
    end else begin
      if (handshake) begin
        beat_r <= tlast ? '0 : beat_r + 1'b1;
      end
      stall_r <= tvalid && !i_tready;
    end
    if (handshake && beat_r == '0) begin
      first_user_r <= tuser;
    end
    tdata_r <= tdata;
    tuser_r <= tuser;
    tlast_r <= tlast;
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

  // Symbols arrive in tag order and keep their modulation
  m_tag_rises :
  assume property (@(posedge i_clk) tag_rises);
  m_mod_kept :
  assume property (@(posedge i_clk) mod_kept);

  // LLR values are not checked here, so they are held at zero for speed
  m_llr_zero :
  assume property (@(posedge i_clk) i_llr.llr == '0);

  p_whole :
  assert property (@(posedge i_clk) !i_rst_n || !a_out || a_complete_r);
  p_not_killed :
  assert property (@(posedge i_clk) !i_rst_n || !a_out || !a_killed_r);
  p_no_duplicate :
  assert property (@(posedge i_clk) !i_rst_n || !a_out || !a_sent_r);
  p_order :
  assert property (@(posedge i_clk) !i_rst_n || !b_out || a_sent_r || a_killed_r);
  p_drop_flag :
  assert property (@(posedge i_clk) !i_rst_n || !a_out || !a_calm_r || (out_drop == a_flag_r));
  p_drop_count :
  assert property (@(posedge i_clk) !i_rst_n || counts_right);
  p_tlast :
  assert property (@(posedge i_clk) !i_rst_n || !handshake || (tlast == last_due));
  p_fields :
  assert property (@(posedge i_clk) !i_rst_n || !tvalid || (fields_kept && count_right));
  p_stable :
  assert property (@(posedge i_clk) init_r || !i_rst_n || !stall_r || kept);
  p_reset_idle :
  assert property (@(posedge i_clk) i_rst_n || !tvalid);

  c_packet_a :
  cover property (@(posedge i_clk) i_rst_n && a_sent_r);
  c_flag :
  cover property (@(posedge i_clk) i_rst_n && a_out && out_drop);
  c_flush_other :
  cover property (@(posedge i_clk) i_rst_n && a_sent_r && a_chain_r == 1'b0 && b_chain_r == 1'b1 &&
                  !a_killed_r);
`else
  m_tag_rises :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) first |-> in_tag > last_tag_r);
  m_mod_kept :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      bin && !i_llr.first && in_active_r |-> i_llr.modulation == in_mod_r);

  p_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_out |-> a_complete_r);
  p_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_out |-> !a_killed_r);
  p_no_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_out |-> !a_sent_r);
  p_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_out |-> a_sent_r || a_killed_r);
  p_drop_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_out && a_calm_r |-> out_drop == a_flag_r);
  p_drop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_right);
  p_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handshake |-> tlast == last_due);
  p_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tvalid |-> fields_kept && count_right);
  p_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tvalid && !i_tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));
  p_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |-> !tvalid);

  c_packet_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) a_sent_r);
  c_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_out && a_sent_r);
  c_flag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) a_out && out_drop);
`endif

endmodule
