// Formal and simulation checks of the receiver-mode machine.
module fv_switch
  import cup_pkg::*;
#(
    parameter int unsigned EXIT_BOUND = 1  // cycles from disable to DISABLED
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_acq_bypass,
    input logic i_comb_init
);

  localparam int unsigned LOW_W = $clog2(EXIT_BOUND + 1);

  mode_e mode;
  logic  anchor;
  logic  ev_mode;

  cup_switch u_switch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_acq_bypass(i_acq_bypass),
      .i_comb_init (i_comb_init),
      .o_mode      (mode),
      .o_anchor    (anchor),
      .o_ev_mode   (ev_mode)
  );

  // HISTORY
  mode_e             mode_r;
  logic              run_r;  // previous cycle out of reset
  logic  [LOW_W-1:0] low_r;  // cycles with enable low, saturating
  logic              mode_legal;
  logic              changed;
  logic              entered_sync;
  logic              step_legal;

  always_ff @(posedge i_clk) begin
    mode_r <= mode;
    run_r  <= i_rst_n;
    if (!i_rst_n || i_enable) begin
      low_r <= '0;
    end else if (low_r != LOW_W'(EXIT_BOUND)) begin
      low_r <= low_r + 1'b1;
    end
  end

  assign mode_legal = (mode == MODE_DISABLED) || (mode == MODE_ACQUIRE) ||
      (mode == MODE_SYNC) || (mode == MODE_TRACK) || (mode == MODE_HOLDOVER);
  assign changed = run_r && (mode != mode_r);
  assign entered_sync = changed && (mode == MODE_SYNC);

  // Changes of the transition table, disable from any mode included
  assign step_legal = !changed || (mode == MODE_DISABLED) ||
      ((mode_r == MODE_DISABLED) && ((mode == MODE_SYNC) || (mode == MODE_ACQUIRE))) ||
      ((mode_r == MODE_SYNC) && (mode == MODE_TRACK));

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

  p_mode_legal :
  assert property (@(posedge i_clk) !i_rst_n || mode_legal);
  p_step_legal :
  assert property (@(posedge i_clk) !i_rst_n || step_legal);
  p_exit :
  assert property (@(posedge i_clk)
      !i_rst_n || (low_r != LOW_W'(EXIT_BOUND)) || (mode == MODE_DISABLED));
  p_anchor :
  assert property (@(posedge i_clk)
      !i_rst_n || (anchor == (entered_sync && (mode_r == MODE_DISABLED))));
  p_event :
  assert property (@(posedge i_clk) !i_rst_n || (ev_mode == changed));

  c_acquire :
  cover property (@(posedge i_clk) i_rst_n && (mode == MODE_ACQUIRE));
  c_sync :
  cover property (@(posedge i_clk) i_rst_n && entered_sync);
  c_track :
  cover property (@(posedge i_clk) i_rst_n && (mode == MODE_TRACK));
  c_track_exit :
  cover property (@(posedge i_clk) i_rst_n && changed && (mode_r == MODE_TRACK));
`else
  p_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode inside {MODE_DISABLED, MODE_ACQUIRE, MODE_SYNC, MODE_TRACK, MODE_HOLDOVER});
  p_step_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && mode != $past(
      mode
  ) && mode != MODE_DISABLED |-> ($past(
      mode
  ) == MODE_DISABLED && mode inside {MODE_SYNC, MODE_ACQUIRE}) || ($past(
      mode
  ) == MODE_SYNC && mode == MODE_TRACK));
  p_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable [* EXIT_BOUND] |=> mode == MODE_DISABLED);
  p_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) anchor |-> mode == MODE_SYNC && $past(
      mode
  ) == MODE_DISABLED && $past(
      i_rst_n
  ));
  p_anchor_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && mode == MODE_SYNC && $past(
      mode
  ) != MODE_SYNC |-> anchor);
  p_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_mode |-> $past(
      i_rst_n
  ) && mode != $past(
      mode
  ));
  p_event_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && mode != $past(
      mode
  ) |-> ev_mode);

  c_acquire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode == MODE_ACQUIRE);
  c_sync :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) entered_sync);
  c_track :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode == MODE_TRACK);
  c_track_exit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) changed && mode_r == MODE_TRACK);
`endif

endmodule
