// Judgement of a switch ARM against T, a loaded T and the armed entries.
module cup_switch_arm
  import cup_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2,
    parameter int unsigned ENTRIES   = SW_ENTRIES_PER_CHAIN * RX_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,
    input tstamp_t i_t,
    input logic i_load_ahead,
    input logic i_load_ahead_q,  // i_load_ahead of the cycle before
    input tstamp_t i_load_t,
    input sw_cfg_t i_cfg,
    // A switch segment starts at its switch time, so the staged start is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input eph_seg_t i_eph_seg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_arm,
    input logic [ENTRIES-1:0] i_armed,
    // Only the time, chain and kind of an entry are judged
    /* verilator lint_off UNUSEDSIGNAL */
    input sw_cfg_t i_entry_cfg[ENTRIES],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_judge,  // an ARM is judged in this cycle
    output sw_cfg_t o_cfg,
    output coef_t [3:0] o_doppler,
    output coef_t [3:0] o_delay,
    output logic [ENTRIES-1:0] o_fill,  // free entry that the ARM would take
    output logic [ENTRIES-1:0] o_write,  // accepted into o_fill
    output logic [ENTRIES-1:0] o_fresh,  // accepted, short of the loaded T
    output logic [3:0] o_reason,  // absent, full, conflict, late
    output logic [SW_INDEX_W-1:0] o_index  // entry taken or lowest conflict
);

  localparam int unsigned HALF_W = T_W / 2;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam tstamp_t LEAD_Q = tstamp_t'(MIN_LEAD) << T_FRAC_W;
  localparam tstamp_t FRAME_Q = tstamp_t'(FRAME_LEN) << T_FRAC_W;
  localparam tstamp_t FRAME_NEG_Q = -FRAME_Q;
  localparam tstamp_t FRAME_NEG_NEXT_Q = FRAME_NEG_Q + 1'b1;

  typedef logic [ENTRIES-1:0] mask_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [HALF_W:0] low_t;
  typedef logic [HALF_W-1:0] high_t;

  function automatic index_t lowest(mask_t mask);
    index_t index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (mask[e]) index = index_t'(e);
    end
    return index;
  endfunction

  // The differences of stage A start at input ports, so each is taken as two
  // 16-bit parts with the upper part formed for both borrows.
  localparam int unsigned PART_W = HALF_W / 2;

  typedef logic [PART_W:0] part_t;

  function automatic low_t sub_parts(high_t a, high_t b, logic borrow);
    part_t low;
    part_t high_plain;
    part_t high_borrow;
    part_t high;
    low = {1'b0, a[PART_W-1:0]} - {1'b0, b[PART_W-1:0]} - {{PART_W{1'b0}}, borrow};
    high_plain = {1'b0, a[HALF_W-1:PART_W]} - {1'b0, b[HALF_W-1:PART_W]};
    high_borrow = {1'b0, a[HALF_W-1:PART_W]} - {1'b0, b[HALF_W-1:PART_W]} - 1'b1;
    high = low[PART_W] ? high_borrow : high_plain;
    return {high, low[PART_W-1:0]};
  endfunction

  function automatic low_t sub_low(high_t a, high_t b);
    return sub_parts(a, b, 1'b0);
  endfunction

  function automatic high_t sub_high(high_t a, high_t b, logic borrow);
    return high_t'(sub_parts(a, b, borrow));
  endfunction

  // {high, low} >= bound, signed
  function automatic logic at_least(high_t high, high_t low, tstamp_t bound);
    return ($signed(high) > $signed(bound[T_W-1:HALF_W])) ||
        ((high == bound[T_W-1:HALF_W]) && (low >= bound[HALF_W-1:0]));
  endfunction

  // Entries of one chain, and HANDOVER entries among themselves, keep a frame apart
  function automatic logic peers(chain_t a_chain, sw_kind_e a_kind, chain_t b_chain,
                                 sw_kind_e b_kind);
    return (a_chain == b_chain) || ((a_kind == SW_HANDOVER) && (b_kind == SW_HANDOVER));
  endfunction

  // STAGE A: copy and split differences
  logic          arm_a_r;
  sw_cfg_t       cfg_a_r;
  coef_t   [3:0] doppler_a_r;
  coef_t   [3:0] delay_a_r;
  low_t          lead_low_a_r;
  high_t         lead_high_a_r;
  high_t         lead_high_borrow_a_r;
  low_t          gap_low_a_r             [ENTRIES];
  high_t         gap_high_a_r            [ENTRIES];
  high_t         gap_high_borrow_a_r     [ENTRIES];
  mask_t         peer_a_r;
  low_t          prior_low_a_r;
  high_t         prior_high_a_r;
  high_t         prior_high_borrow_a_r;
  logic          prior_peer_a_r;
  logic          load_check_a_r;
  low_t          load_low_a_r;
  high_t         load_high_a_r;
  high_t         load_high_borrow_a_r;
  low_t          preview_low_a_r;
  high_t         preview_high_a_r;
  high_t         preview_high_borrow_a_r;
  mask_t         written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_a_r        <= 1'b0;
      load_check_a_r <= 1'b0;
    end else begin
      arm_a_r        <= i_arm;
      load_check_a_r <= i_load_ahead || i_load_ahead_q;
    end
  end

  // The command pulse comes one cycle after its APB write, so the lead is
  // measured from T of the write cycle, as the ephemeris measures its own.
  tstamp_t t_write_r;

  always_ff @(posedge i_clk) begin
    t_write_r <= i_t;
  end

  always_ff @(posedge i_clk) begin
    cfg_a_r <= i_cfg;
    doppler_a_r <= i_eph_seg.doppler;
    delay_a_r <= i_eph_seg.delay;
    lead_low_a_r <= sub_low(i_cfg.apply_time[HALF_W-1:0], t_write_r[HALF_W-1:0]);
    lead_high_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], t_write_r[T_W-1:HALF_W], 1'b0);
    lead_high_borrow_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], t_write_r[T_W-1:HALF_W], 1'b1);
    // The lead is taken against T and against the previewed T, and the
    // preview picks one in stage B, because i_load_ahead arrives late.
    load_low_a_r <= sub_low(i_cfg.apply_time[HALF_W-1:0], i_t[HALF_W-1:0]);
    load_high_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], i_t[T_W-1:HALF_W], 1'b0);
    load_high_borrow_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], i_t[T_W-1:HALF_W], 1'b1);
    preview_low_a_r <= sub_low(i_cfg.apply_time[HALF_W-1:0], i_load_t[HALF_W-1:0]);
    preview_high_a_r <= sub_high(i_cfg.apply_time[T_W-1:HALF_W], i_load_t[T_W-1:HALF_W], 1'b0);
    preview_high_borrow_a_r <= sub_high(
        i_cfg.apply_time[T_W-1:HALF_W], i_load_t[T_W-1:HALF_W], 1'b1
    );
    prior_low_a_r <= sub_low(i_cfg.apply_time[HALF_W-1:0], cfg_a_r.apply_time[HALF_W-1:0]);
    prior_high_a_r <= sub_high(
        i_cfg.apply_time[T_W-1:HALF_W], cfg_a_r.apply_time[T_W-1:HALF_W], 1'b0
    );
    prior_high_borrow_a_r <= sub_high(
        i_cfg.apply_time[T_W-1:HALF_W], cfg_a_r.apply_time[T_W-1:HALF_W], 1'b1
    );
    prior_peer_a_r <= peers(i_cfg.chain, i_cfg.kind, cfg_a_r.chain, cfg_a_r.kind);
    for (int e = 0; e < ENTRIES; e++) begin
      gap_low_a_r[e] <= sub_low(
          i_cfg.apply_time[HALF_W-1:0], i_entry_cfg[e].apply_time[HALF_W-1:0]
      );
      gap_high_a_r[e] <= sub_high(
          i_cfg.apply_time[T_W-1:HALF_W], i_entry_cfg[e].apply_time[T_W-1:HALF_W], 1'b0
      );
      gap_high_borrow_a_r[e] <= sub_high(
          i_cfg.apply_time[T_W-1:HALF_W], i_entry_cfg[e].apply_time[T_W-1:HALF_W], 1'b1
      );
      peer_a_r[e] <= peers(i_cfg.chain, i_cfg.kind, i_entry_cfg[e].chain, i_entry_cfg[e].kind);
    end
  end

  // STAGE B: decision
  // An entry written by the command one cycle ahead was compared with its
  // old time in stage A, so the difference to that command is used instead.
  high_t  lead_high;
  high_t  load_low;
  high_t  load_high;
  logic   load_short;
  logic   load_taken;
  logic   late;
  mask_t  conflict_mask;
  logic   conflict;
  logic   full;
  logic   absent;
  logic   accept;
  mask_t  free_first;
  index_t free_index;
  mask_t  write_mask;

  // An ARM written in the four cycles before a load is also judged against
  // the loaded T. Judged before the load cycle, it fills its entry as usual
  // and the load rejects the entry. Judged in the load cycle or after it,
  // the ARM itself is late. Such an ARM is judged in L - 2 to L + 1, and
  // the preview is over from L on, so a low i_load_ahead tells the two apart.
  assign lead_high = lead_low_a_r[HALF_W] ? lead_high_borrow_a_r : lead_high_a_r;
  always_comb begin
    if (i_load_ahead_q) begin
      load_low  = preview_low_a_r[HALF_W-1:0];
      load_high = preview_low_a_r[HALF_W] ? preview_high_borrow_a_r : preview_high_a_r;
    end else begin
      load_low  = load_low_a_r[HALF_W-1:0];
      load_high = load_low_a_r[HALF_W] ? load_high_borrow_a_r : load_high_a_r;
    end
  end

  assign load_short = load_check_a_r && !at_least(load_high, load_low, LEAD_Q);
  assign load_taken = !i_load_ahead;
  assign late = !at_least(
      lead_high, lead_low_a_r[HALF_W-1:0], LEAD_Q
  ) || (load_short && load_taken);

  always_comb begin
    high_t gap_low;
    high_t gap_high;
    logic  peer;
    for (int e = 0; e < ENTRIES; e++) begin
      if (written_r[e]) begin
        gap_low  = prior_low_a_r[HALF_W-1:0];
        gap_high = prior_low_a_r[HALF_W] ? prior_high_borrow_a_r : prior_high_a_r;
        peer     = prior_peer_a_r;
      end else begin
        gap_low  = gap_low_a_r[e][HALF_W-1:0];
        gap_high = gap_low_a_r[e][HALF_W] ? gap_high_borrow_a_r[e] : gap_high_a_r[e];
        peer     = peer_a_r[e];
      end
      conflict_mask[e] = i_armed[e] && peer && !at_least(gap_high, gap_low, FRAME_Q) &&
          at_least(gap_high, gap_low, FRAME_NEG_NEXT_Q);
    end
  end

  // The first free entry as a one-hot AND of the armed bits below it, which
  // keeps an encoder off the due pipeline's time select
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      free_first[e] = !i_armed[e];
      for (int below = 0; below < e; below++) free_first[e] = free_first[e] && i_armed[below];
    end
  end

  assign conflict = |conflict_mask;
  assign full = &i_armed;
  assign absent = int'(cfg_a_r.chain) >= int'(RX_CHAINS);
  assign accept = arm_a_r && !late && !conflict && !full && !absent;
  assign free_index = lowest(~i_armed);
  assign write_mask = accept ? free_first : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      written_r <= write_mask;
    end
  end

  // OUTPUTS
  assign o_judge   = arm_a_r;
  assign o_cfg     = cfg_a_r;
  assign o_doppler = doppler_a_r;
  assign o_delay   = delay_a_r;
  assign o_fill    = arm_a_r ? free_first : '0;
  assign o_write   = write_mask;
  assign o_fresh   = (load_short && !load_taken) ? write_mask : '0;
  assign o_reason  = {absent, full, conflict, late};
  assign o_index   = SW_INDEX_W'(accept ? free_index : lowest(conflict_mask));

  // ASSERTIONS
`ifndef SYNTHESIS
  tstamp_t               t_q             [1:2];
  tstamp_t               t_due_q;
  logic signed [T_W-1:0] lead_exact;
  logic signed [T_W-1:0] load_lead_exact;
  mask_t                 near_exact;

  always_ff @(posedge i_clk) begin
    t_q[1]  <= i_t;
    t_q[2]  <= t_q[1];
    t_due_q <= i_load_ahead ? i_load_t : i_t;
  end

  assign lead_exact      = $signed(cfg_a_r.apply_time - t_q[2]);
  assign load_lead_exact = $signed(cfg_a_r.apply_time - t_due_q);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      near_exact[e] = peers(cfg_a_r.chain, cfg_a_r.kind, i_entry_cfg[e].chain, i_entry_cfg[e].kind)
          && ($signed(cfg_a_r.apply_time - i_entry_cfg[e].apply_time) < $signed(FRAME_Q)) &&
          ($signed(cfg_a_r.apply_time - i_entry_cfg[e].apply_time) > $signed(FRAME_NEG_Q));
    end
  end

  // The lead on the loaded T counts for an ARM judged in or after the load cycle
  a_load_short_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_a_r && $past(
      i_rst_n
  ) |-> load_short == (load_check_a_r && (load_lead_exact < $signed(
      LEAD_Q
  ))));

  a_late_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_a_r && $past(
      i_rst_n
  ) |-> late == ((lead_exact < $signed(
      LEAD_Q
  )) || (load_short && load_taken)));

  a_conflict_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arm_a_r && $past(
      i_rst_n
  ) |-> conflict_mask == (i_armed & near_exact));

  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_mask & i_armed) == '0);

  a_write_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_mask));

  a_absent_never_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_mask != '0) |-> int'(cfg_a_r.chain) < int'(RX_CHAINS));
`endif

endmodule
