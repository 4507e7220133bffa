// Receiver-mode machine with the SYNC and holdover frame counts.
module cup_switch_mode
  import cup_pkg::*;
#(
    parameter int unsigned SYNC_FRAMES = 3  // frame starts in SYNC before falling back to ACQUIRE
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_enable,
    input  logic         i_acq_bypass,
    input  logic         i_comb_init,
    input  logic         i_acq_applied,
    input  logic         i_lol,
    input  logic         i_frame_start,
    input  logic  [15:0] i_holdover_timeout,
    input  logic         i_apply,
    output mode_e        o_mode,
    output logic         o_anchor,
    output logic         o_ev_mode,
    output logic         o_ev_lock_lost,
    output logic         o_ev_holdover_timeout
);

  localparam int unsigned SYNC_COUNT_W = $clog2(SYNC_FRAMES + 1);

  mode_e                    mode_r;
  mode_e                    mode_nxt;
  logic                     anchor_nxt;
  logic                     sync_expired;
  logic  [SYNC_COUNT_W-1:0] sync_frames_r;
  logic  [            15:0] holdover_frames_r;
  logic  [            15:0] holdover_frames_nxt;
  logic                     timeout_fired_r;
  logic                     timeout_now;
  logic                     anchor_r;
  logic                     ev_mode_r;
  logic                     lock_lost_r;
  logic                     timeout_r;

  // SYNC BOUND
  assign sync_expired = i_frame_start && (sync_frames_r == SYNC_COUNT_W'(SYNC_FRAMES - 1));

  // NEXT MODE
  always_comb begin
    mode_nxt   = mode_r;
    anchor_nxt = 1'b0;
    if (!i_enable) begin
      mode_nxt = MODE_DISABLED;
    end else if (i_apply) begin
      mode_nxt = MODE_ACQUIRE;
    end else begin
      case (mode_r)
        MODE_DISABLED: begin
          if (i_acq_bypass) begin
            mode_nxt   = MODE_SYNC;
            anchor_nxt = 1'b1;
          end else begin
            mode_nxt = MODE_ACQUIRE;
          end
        end
        MODE_ACQUIRE, MODE_HOLDOVER: begin
          if (i_acq_applied) begin
            mode_nxt   = MODE_SYNC;
            anchor_nxt = 1'b1;
          end
        end
        MODE_SYNC: begin
          if (i_comb_init) begin
            mode_nxt = MODE_TRACK;
          end else if (sync_expired) begin
            mode_nxt = MODE_ACQUIRE;
          end
        end
        MODE_TRACK: begin
          if (i_lol) begin
            mode_nxt = MODE_HOLDOVER;
          end
        end
        default: mode_nxt = MODE_DISABLED;
      endcase
    end
  end

  // HOLDOVER TIMEOUT
  always_comb begin
    holdover_frames_nxt = holdover_frames_r;
    if (i_frame_start && (holdover_frames_r != '1)) begin
      holdover_frames_nxt = holdover_frames_r + 1'b1;
    end
  end

  assign timeout_now = (mode_r == MODE_HOLDOVER) && i_frame_start && !timeout_fired_r &&
      (i_holdover_timeout != '0) && (holdover_frames_nxt >= i_holdover_timeout);

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r      <= MODE_DISABLED;
      anchor_r    <= 1'b0;
      ev_mode_r   <= 1'b0;
      lock_lost_r <= 1'b0;
      timeout_r   <= 1'b0;
    end else begin
      mode_r      <= mode_nxt;
      anchor_r    <= anchor_nxt;
      ev_mode_r   <= (mode_nxt != mode_r);
      lock_lost_r <= (mode_r == MODE_TRACK) && (mode_nxt == MODE_HOLDOVER);
      timeout_r   <= timeout_now;
    end
  end

  // frame counts restart on entry to their mode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_frames_r     <= '0;
      holdover_frames_r <= '0;
      timeout_fired_r   <= 1'b0;
    end else begin
      if ((mode_r != MODE_SYNC) || (mode_nxt != MODE_SYNC)) begin
        sync_frames_r <= '0;
      end else if (i_frame_start) begin
        sync_frames_r <= sync_frames_r + 1'b1;
      end
      if (mode_r != MODE_HOLDOVER) begin
        holdover_frames_r <= '0;
        timeout_fired_r   <= 1'b0;
      end else begin
        holdover_frames_r <= holdover_frames_nxt;
        if (timeout_now) timeout_fired_r <= 1'b1;
      end
    end
  end

  assign o_mode                = mode_r;
  assign o_anchor              = anchor_r;
  assign o_ev_mode             = ev_mode_r;
  assign o_ev_lock_lost        = lock_lost_r;
  assign o_ev_holdover_timeout = timeout_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_r inside {MODE_DISABLED, MODE_ACQUIRE, MODE_SYNC, MODE_TRACK, MODE_HOLDOVER});

  a_event_on_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (mode_r != $past(
      mode_r
  )) |-> ev_mode_r);

  a_event_only_on_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_mode_r |-> $past(
      i_rst_n
  ) && (mode_r != $past(
      mode_r
  )));

  a_anchor_enters_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      anchor_r |-> (mode_r == MODE_SYNC) && ($past(
      mode_r
  ) != MODE_SYNC));

  a_disable_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> (mode_r == MODE_DISABLED));

  a_apply_acquires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_apply |=> (mode_r == MODE_ACQUIRE));

  a_lock_lost_from_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_lost_r |-> (mode_r == MODE_HOLDOVER) && ($past(
      mode_r
  ) == MODE_TRACK));

  a_timeout_in_holdover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timeout_r |-> $past(
      mode_r
  ) == MODE_HOLDOVER);

  a_sync_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sync_frames_r < SYNC_COUNT_W'(SYNC_FRAMES));
`endif

endmodule
