// Receiver-mode machine of the switch controller.
module cup_switch
  import cup_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_enable,
    input  logic  i_acq_bypass,
    input  logic  i_comb_init,
    output mode_e o_mode,
    output logic  o_anchor,
    output logic  o_ev_mode
);

  mode_e mode_r;
  mode_e mode_nxt;
  logic  anchor_r;
  logic  anchor_nxt;
  logic  ev_mode_r;

  // NEXT MODE
  // HOLDOVER has no entry yet; disable is its exit
  always_comb begin
    mode_nxt   = mode_r;
    anchor_nxt = 1'b0;
    if (!i_enable) begin
      mode_nxt = MODE_DISABLED;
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
        MODE_SYNC: begin
          if (i_comb_init) begin
            mode_nxt = MODE_TRACK;
          end
        end
        MODE_ACQUIRE, MODE_TRACK, MODE_HOLDOVER: mode_nxt = mode_r;
        default: mode_nxt = MODE_DISABLED;
      endcase
    end
  end

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r    <= MODE_DISABLED;
      anchor_r  <= 1'b0;
      ev_mode_r <= 1'b0;
    end else begin
      mode_r    <= mode_nxt;
      anchor_r  <= anchor_nxt;
      ev_mode_r <= (mode_nxt != mode_r);
    end
  end

  assign o_mode    = mode_r;
  assign o_anchor  = anchor_r;
  assign o_ev_mode = ev_mode_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mode_r inside {MODE_DISABLED, MODE_ACQUIRE, MODE_SYNC, MODE_TRACK, MODE_HOLDOVER})
  else $error("illegal receiver mode");

  a_event_on_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (mode_r != $past(
      mode_r
  )) |-> o_ev_mode)
  else $error("mode change without event");

  a_event_only_on_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_mode |-> (mode_r != $past(mode_r)))
  else $error("mode event without change");

  a_anchor_enters_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_anchor |-> (mode_r == MODE_SYNC) && ($past(
      mode_r
  ) == MODE_DISABLED))
  else $error("anchor pulse outside the entry to SYNC");

  a_disable_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> (mode_r == MODE_DISABLED))
  else $error("mode not DISABLED after disable");
`endif

endmodule
