// Switch table shared by the receive chains: arming, cancel, chain clear and application on the commanded sample.
module cup_switch
  import cup_pkg::*;
#(
    parameter int unsigned RX_CHAINS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [RX_CHAINS-1:0] i_chain_clear,  // datapath reset of chain c in effect
    input tstamp_t i_t,
    input logic i_load_ahead,  // T takes i_load_t in the cycle after this
    input tstamp_t i_load_t,
    input sw_cfg_t i_cfg,
    input eph_seg_t i_eph_seg,
    input sw_cmd_t i_cmd,
    output logic [RX_CHAINS-1:0] o_mark,
    output logic [RX_CHAINS-1:0][SW_INDEX_W-1:0] o_mark_index,  // entry of the mark, valid with it
    output logic [RX_CHAINS-1:0] o_sw_load,
    output eph_seg_t [RX_CHAINS-1:0] o_sw_seg,
    output sw_apply_t [RX_CHAINS-1:0] o_apply,
    output handover_t o_handover,
    output logic [RX_CHAINS-1:0] o_ev_applied,
    output logic [RX_CHAINS-1:0][SW_INDEX_W-1:0] o_ev_applied_index,
    output sw_status_t o_status,
    output sw_ev_t o_ev
);

  localparam int unsigned ENTRIES = SW_ENTRIES_PER_CHAIN * RX_CHAINS;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned HALF_W = T_W / 2;
  localparam int unsigned STEP_LOG2 = 19;  // largest T step with an exact mark
  // The mark in the cycle before a load uses flags three cycles old
  localparam int unsigned WINDOW_LOG2 = STEP_LOG2 + 2;
  localparam int unsigned SOON_LOG2 = 28;
  localparam int unsigned LOW_W = 4;  // counter bits behind the small add

  typedef logic [ENTRIES-1:0] mask_t;
  typedef logic [INDEX_W-1:0] index_t;

  if ((RX_CHAINS < 1) || (RX_CHAINS > MAX_CHAINS)) begin : g_chains_check
    $error("cup_switch: RX_CHAINS must be 1 to MAX_CHAINS");
  end

  // A saturating counter takes a step of at most 2^LOW_W - 1. The upper part
  // is incremented from the register alone, so only a LOW_W-bit add follows
  // the step, which comes late from the marks and the load rejections.
  function automatic count_t count_up(count_t count, logic [CNT_W-LOW_W-1:0] upper_plus,
                                      logic [LOW_W-1:0] step);
    logic [LOW_W:0] low;
    low = {1'b0, count[LOW_W-1:0]} + {1'b0, step};
    if (!low[LOW_W]) return {count[CNT_W-1:LOW_W], low[LOW_W-1:0]};
    if (count[CNT_W-1:LOW_W] == '1) return '1;
    return {upper_plus, low[LOW_W-1:0]};
  endfunction

  // ENTRIES
  mask_t armed_r;
  mask_t armed_nxt;
  mask_t fresh_r;  // filled before a load and short of the loaded T
  mask_t fresh_nxt;
  sw_cfg_t entry_cfg_r[ENTRIES];
  coef_t [3:0] entry_doppler_r[ENTRIES];
  coef_t [3:0] entry_delay_r[ENTRIES];
  mask_t satellite_mask;
  mask_t handover_mask;
  mask_t chain_mask[RX_CHAINS];
  mask_t clear_chain;  // BEAM and SATELLITE entries of a chain in datapath reset
  logic [MAX_CHAINS-1:0] clear_any;

  always_comb begin
    clear_any                = '0;
    clear_any[RX_CHAINS-1:0] = i_chain_clear;
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      satellite_mask[e] = entry_cfg_r[e].kind == SW_SATELLITE;
      handover_mask[e]  = entry_cfg_r[e].kind == SW_HANDOVER;
      clear_chain[e]    = !handover_mask[e] && clear_any[entry_cfg_r[e].chain];
      for (int c = 0; c < RX_CHAINS; c++) begin
        chain_mask[c][e] = entry_cfg_r[e].chain == chain_t'(c);
      end
    end
  end

  // EPOCH LOAD
  // While the time base offers a loaded value, the due flags are formed from
  // it, so that they describe the new T from the cycle it arrives in. Flags
  // of cycle n come from the T of cycle n - 2.
  tstamp_t       t_due;
  logic    [3:1] ahead_q;
  logic          preview;
  logic          preview_first;
  logic          load_cycle;

  assign t_due = i_load_ahead ? i_load_t : i_t;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= {ahead_q[2:1], i_load_ahead};
    end
  end

  assign preview       = ahead_q[2];
  assign preview_first = ahead_q[2] && !ahead_q[3];  // T not loaded yet
  assign load_cycle    = ahead_q[1] && !i_load_ahead;  // first cycle with the loaded T

  // ARM JUDGEMENT
  logic                     judge;
  sw_cfg_t                  judge_cfg;
  coef_t   [           3:0] judge_doppler;
  coef_t   [           3:0] judge_delay;
  mask_t                    fill_mask;
  mask_t                    write_mask;
  mask_t                    fresh_write;
  logic    [           3:0] judge_reason;
  logic    [SW_INDEX_W-1:0] judge_index;
  logic                     judge_reject;

  cup_switch_arm #(
      .RX_CHAINS(RX_CHAINS),
      .ENTRIES  (ENTRIES)
  ) u_arm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_t           (i_t),
      .i_load_ahead  (i_load_ahead),
      .i_load_ahead_q(ahead_q[1]),
      .i_load_t      (i_load_t),
      .i_cfg         (i_cfg),
      .i_eph_seg     (i_eph_seg),
      .i_arm         (i_cmd.arm),
      .i_armed       (armed_r),
      .i_entry_cfg   (entry_cfg_r),
      .o_judge       (judge),
      .o_cfg         (judge_cfg),
      .o_doppler     (judge_doppler),
      .o_delay       (judge_delay),
      .o_fill        (fill_mask),
      .o_write       (write_mask),
      .o_fresh       (fresh_write),
      .o_reason      (judge_reason),
      .o_index       (judge_index)
  );

  assign judge_reject = judge && (write_mask == '0);

  // DUE TIMES
  // The entry that an ARM may fill already feeds its own time into the due
  // pipeline in the fill cycle, and the flags follow the next armed state,
  // so a new entry has flags two cycles after its fill instead of three.
  // A load in the fifth cycle after the ARM write needs that.
  mask_t   soon;
  mask_t   window;
  mask_t   late;
  mask_t   past;
  mask_t   window_q;
  mask_t   late_q;
  tstamp_t due_time [ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      due_time[e] = fill_mask[e] ? judge_cfg.apply_time : entry_cfg_r[e].apply_time;
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_due
    cup_switch_due #(
        .WINDOW_LOG2(WINDOW_LOG2),
        .SOON_LOG2  (SOON_LOG2)
    ) u_due (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_t     (t_due),
        .i_armed (armed_nxt[e]),
        .i_time  (due_time[e]),
        .o_soon  (soon[e]),
        .o_window(window[e]),
        .o_late  (late[e]),
        .o_past  (past[e])
    );
  end

  // The cycle before the load still marks on the old T, from flags one cycle older
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_q <= '0;
      late_q   <= '0;
    end else begin
      window_q <= window;
      late_q   <= late;
    end
  end

  // NEXT SWITCH OF EACH CHAIN
  // Entries that a load leaves behind the new T are rejected, never marked.
  // A HANDOVER entry goes with the chain that it names.
  mask_t                                soon_armed;
  mask_t                                mark_late;
  mask_t                                mark_window;
  logic    [RX_CHAINS-1:0]              mark;
  logic    [RX_CHAINS-1:0]              switch_mark;
  logic    [RX_CHAINS-1:0][INDEX_W-1:0] mark_index;
  logic    [RX_CHAINS-1:0]              handover_next;
  tstamp_t [RX_CHAINS-1:0]              next_time;
  mask_t                                mark_mask;

  assign soon_armed  = soon & armed_r & ~(preview ? (past | fresh_r) : '0);
  assign mark_late   = preview_first ? late_q : late;
  assign mark_window = preview_first ? window_q : window;

  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_lane
    cup_switch_lane #(
        .ENTRIES(ENTRIES)
    ) u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_t_low        (i_t[HALF_W-1:0]),
        .i_soon         (soon_armed & chain_mask[c]),
        .i_armed        (armed_r),
        .i_late         (mark_late),
        .i_window       (mark_window),
        .i_entry_cfg    (entry_cfg_r),
        .i_entry_doppler(entry_doppler_r),
        .i_entry_delay  (entry_delay_r),
        .i_clear        (i_chain_clear[c]),
        .o_mark         (mark[c]),
        .o_index        (mark_index[c]),
        .o_handover_next(handover_next[c]),
        .o_time         (next_time[c]),
        .o_switch       (switch_mark[c]),
        .o_sw_load      (o_sw_load[c]),
        .o_sw_seg       (o_sw_seg[c]),
        .o_apply        (o_apply[c])
    );
  end

  always_comb begin
    mark_mask = '0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (mark[c]) mark_mask[mark_index[c]] = 1'b1;
    end
  end

  // CANCEL AND CLEAR
  // Both act in the cycle of the command. An entry that marks in that cycle
  // is applied instead. A chain's datapath reset takes its BEAM and
  // SATELLITE entries in every cycle of the reset, and a cancel in the same
  // cycle takes its entry first.
  mask_t cancel_request;
  mask_t cancel_mask;
  mask_t clear_mask;

  always_comb begin
    cancel_request = '0;
    if (i_cmd.cancel && (int'(i_cmd.cancel_index) < int'(ENTRIES))) begin
      cancel_request[i_cmd.cancel_index[INDEX_W-1:0]] = 1'b1;
    end
    if (i_cmd.clear_all) cancel_request = '1;
  end

  assign cancel_mask = cancel_request & armed_r & ~mark_mask;
  assign clear_mask  = clear_chain & armed_r & ~cancel_request;

  // LATE AT A LOAD
  // A cancel or a chain clear in the load cycle takes its entry first. The
  // marked entry was chosen among entries not behind the new T, so the mask
  // leaves the mark out of its path. Entries filled by an ARM written in the
  // four cycles before the load are rejected as well when they lead the new
  // T by less than the minimum.
  mask_t reject_candidates;
  mask_t reject_mask;

  assign reject_candidates = armed_r & (past | fresh_r) & ~cancel_request & ~clear_chain;
  assign reject_mask = load_cycle ? reject_candidates : '0;

  // TABLE STATE
  assign armed_nxt = (armed_r & ~cancel_mask & ~mark_mask & ~reject_mask & ~clear_mask) |
      write_mask;
  assign fresh_nxt = (load_cycle ? '0 : fresh_r & armed_nxt) | fresh_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
      fresh_r <= '0;
    end else begin
      armed_r <= armed_nxt;
      fresh_r <= fresh_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (write_mask[e]) begin
        entry_cfg_r[e]     <= judge_cfg;
        entry_doppler_r[e] <= judge_doppler;
        entry_delay_r[e]   <= judge_delay;
      end
    end
  end

  // EVENTS AND STATUS
  sw_ev_t                   ev_r;
  logic   [ SW_INDEX_W-1:0] last_index_r;
  logic                     last_rejected_r;
  logic                     last_late_r;
  logic                     last_conflict_r;
  logic                     last_absent_r;
  count_t                   applied_count_r;
  count_t                   rejected_count_r;
  logic   [CNT_W-LOW_W-1:0] applied_upper_plus;
  logic   [CNT_W-LOW_W-1:0] rejected_upper_plus;
  logic   [      LOW_W-1:0] applied_step;
  logic   [      LOW_W-1:0] rejected_step;
  mask_t                    discard_mask;

  assign applied_upper_plus = applied_count_r[CNT_W-1:LOW_W] + 1'b1;
  assign rejected_upper_plus = rejected_count_r[CNT_W-1:LOW_W] + 1'b1;
  assign applied_step = LOW_W'($countones(mark));
  assign rejected_step = LOW_W'($countones(reject_mask)) + LOW_W'(judge_reject);
  assign discard_mask = (cancel_mask | reject_mask | clear_mask) & satellite_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r <= '0;
    end else begin
      ev_r               <= '0;
      ev_r.rejected      <= judge_reject || (reject_mask != '0);
      ev_r.reject_reason <= (judge ? judge_reason : '0) | {3'b000, reject_mask != '0};
      ev_r.reject_mask   <= SW_ENTRIES'(reject_mask);
      ev_r.cancelled     <= |cancel_mask;
      ev_r.cancel_mask   <= SW_ENTRIES'(cancel_mask);
      ev_r.discarded     <= |discard_mask;
      ev_r.discard_mask  <= SW_ENTRIES'(discard_mask);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_index_r     <= '0;
      last_rejected_r  <= 1'b0;
      last_late_r      <= 1'b0;
      last_conflict_r  <= 1'b0;
      last_absent_r    <= 1'b0;
      applied_count_r  <= '0;
      rejected_count_r <= '0;
    end else begin
      if (judge) begin
        last_index_r    <= judge_index;
        last_rejected_r <= judge_reject;
        last_late_r     <= judge_reason[0];
        last_conflict_r <= judge_reason[1];
        last_absent_r   <= judge_reason[3];
      end
      applied_count_r  <= count_up(applied_count_r, applied_upper_plus, applied_step);
      rejected_count_r <= count_up(rejected_count_r, rejected_upper_plus, rejected_step);
    end
  end

  // OUTPUTS
  // A HANDOVER soon is unique, because HANDOVER entries keep a frame apart,
  // so its chain and time come from the lane registers ahead of the mark.
  always_comb begin
    o_handover = '0;
    for (int c = 0; c < RX_CHAINS; c++) begin
      if (handover_next[c]) begin
        o_handover.chain = chain_t'(c);
        o_handover.apply_time = next_time[c];
      end
    end
    o_handover.apply = |(mark & ~switch_mark);
  end

  always_comb begin
    for (int c = 0; c < RX_CHAINS; c++) begin
      o_mark_index[c]                    = '0;
      o_mark_index[c][INDEX_W-1:0]       = mark_index[c];
      o_ev_applied_index[c]              = '0;
      o_ev_applied_index[c][INDEX_W-1:0] = mark_index[c];
    end
  end

  assign o_mark       = switch_mark;
  assign o_ev_applied = mark;
  assign o_ev         = ev_r;

  always_comb begin
    o_status                = '0;
    o_status.armed          = SW_ENTRIES'(armed_r);
    o_status.last_index     = last_index_r;
    o_status.last_rejected  = last_rejected_r;
    o_status.last_late      = last_late_r;
    o_status.last_conflict  = last_conflict_r;
    o_status.last_absent    = last_absent_r;
    o_status.applied_count  = applied_count_r;
    o_status.rejected_count = rejected_count_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic signed [T_W-1:0] MAX_STEP = 64'sd1 <<< STEP_LOG2;

  tstamp_t       t_q         [1:5];
  logic    [5:1] rst_n_q;
  mask_t         armed_q3;
  mask_t         armed_q2;
  mask_t         armed_q1;
  mask_t         write_q1;
  logic    [5:1] step_small;
  logic          steps_small;
  mask_t         crossing;
  mask_t         reached;

  always_ff @(posedge i_clk) begin
    t_q[1]   <= i_t;
    rst_n_q  <= {rst_n_q[4:1], i_rst_n};
    armed_q1 <= armed_r;
    armed_q2 <= armed_q1;
    armed_q3 <= armed_q2;
    write_q1 <= write_mask;
    for (int i = 2; i <= 5; i++) t_q[i] <= t_q[i-1];
  end

  // The exact-mark claim holds while the last five T steps stayed below 2^19
  always_comb begin
    step_small[1] = ($signed(i_t - t_q[1]) >= 0) && ($signed(i_t - t_q[1]) < MAX_STEP);
    for (int i = 2; i <= 5; i++) begin
      step_small[i] = ($signed(t_q[i-1] - t_q[i]) >= 0) && ($signed(t_q[i-1] - t_q[i]) < MAX_STEP);
    end
  end

  assign steps_small = (&step_small) && (&rst_n_q);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      reached[e]  = armed_r[e] && ($signed(i_t - entry_cfg_r[e].apply_time) >= 0);
      crossing[e] = reached[e] && ($signed(t_q[1] - entry_cfg_r[e].apply_time) < 0);
    end
  end

  // Times of one chain, and HANDOVER times, are at least a frame apart, so
  // one chain never has two entries due together
  for (genvar c = 0; c < RX_CHAINS; c++) begin : g_chain_checks
    a_one_reached :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) steps_small |-> $onehot0(
        reached & chain_mask[c]
    ));

    // One apply per chain and sample, always of an entry that names the chain
    a_one_apply :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        mark_mask & chain_mask[c]
    ) && (!mark[c] || chain_mask[c][mark_index[c]]));

    a_mark_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mark[c] && steps_small |-> crossing[mark_index[c]]);

    // The datapath reset of a chain keeps its BEAM and SATELLITE entries clear
    a_clear_keeps_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chain_clear[c] |=>
        (armed_r & chain_mask[c] & ~handover_mask & ~write_q1) == '0);
  end

  a_one_handover_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(soon_armed & handover_mask));

  a_crossing_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      steps_small |-> (crossing & armed_q1 & armed_q2 & armed_q3 & ~clear_chain & ~mark_mask) == '0);

  // A chain clear never takes a HANDOVER entry, which stays armed until it
  // applies, is cancelled or is rejected at a load
  a_handover_not_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (clear_mask & handover_mask) == '0);

  a_handover_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((armed_r & handover_mask & ~mark_mask & ~cancel_request & ~reject_mask) & ~armed_nxt) == '0);

  // Two APB writes complete two cycles apart, and an ARM fills one cycle after its pulse
  a_reject_not_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (reject_mask & mark_mask) == '0)
  else $error("entry rejected and marked in one cycle");

  a_cancel_not_on_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cancel_request & write_mask) == '0)
  else $error("CANCEL met the fill of an ARM");

  a_clear_not_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (clear_chain & mark_mask) == '0);

  // In the load cycle every armed entry behind the new T is rejected, and one at T applies
  mask_t behind;
  mask_t at_t;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      behind[e] = armed_r[e] && armed_q1[e] && armed_q2[e] &&
          ($signed(i_t - entry_cfg_r[e].apply_time) > 0);
      at_t[e] = armed_r[e] && armed_q1[e] && armed_q2[e] && (i_t == entry_cfg_r[e].apply_time);
    end
  end

  a_load_rejects_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_cycle && $past(
      i_rst_n, 4
  ) |-> reject_mask == ((behind | (armed_r & fresh_r)) & ~cancel_request & ~clear_chain))
  else $error("load rejected the wrong entries");

  // A fresh entry never outlives the load that it was judged against
  a_fresh_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fresh_r != '0) |-> preview && (i_load_ahead || load_cycle))
  else $error("fresh entry without a load");

  // No switch applies late: an armed entry that T has reached is marked,
  // rejected, cancelled or cleared in that cycle, across epoch loads as well
  logic [5:1] load_q;
  logic [5:1] step_fine;
  logic       steps_fine;

  always_ff @(posedge i_clk) begin
    load_q <= {load_q[4:1], load_cycle};
  end

  always_comb begin
    step_fine[1] = step_small[1] || load_cycle;
    for (int i = 2; i <= 5; i++) step_fine[i] = step_small[i] || load_q[i-1];
  end

  assign steps_fine = (&step_fine) && (&rst_n_q);

  a_never_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      steps_fine |-> (reached & ~mark_mask & ~reject_mask & ~cancel_mask & ~clear_mask) == '0)
  else $error("armed entry behind T neither applied nor rejected");

  a_load_marks_at_t :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_cycle && $past(
      i_rst_n, 4
  ) |-> (at_t & ~clear_chain & ~mark_mask) == '0)
  else $error("entry at the loaded T not applied in the load cycle");

  // The applied count moves only with the marks, and an applied entry is freed
  a_count_with_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (applied_count_r != $past(
      applied_count_r
  )) |-> $past(
      mark != '0
  ));

  a_applied_entry_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mark_mask & armed_nxt) == '0);

  // The event of a chain's apply comes with its mark, and a HANDOVER marks no slot
  a_applied_with_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mark & ~o_ev_applied) == '0);

  a_handover_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_handover.apply |-> o_ev_applied[o_handover.chain] && !o_mark[o_handover.chain]);
`endif

endmodule
