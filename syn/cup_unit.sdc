# CLOCK
# Times are in picoseconds, the unit of the ASAP7 libraries
set clock_period 2500
set clock_port [get_ports i_clk]
create_clock -name clk -period $clock_period $clock_port
# Jitter takes from setup. Hold sees only the skew, which the layout times itself,
# so it keeps a small margin and short paths are not padded with buffers.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORTS
set async_inputs [get_ports -quiet {i_pps}]
set reset_inputs [get_ports -quiet {i_rst_n i_dp_rst_n}]
set data_inputs [all_inputs]
foreach excluded [concat $clock_port $async_inputs] {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $excluded]
}

# Each neighbour unit launches from a register, so 30 % of the period goes outside
set_input_delay -max 750 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 750 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# EXCEPTIONS
# The PPS input enters through the two-flop synchronizer.
if {[llength $async_inputs] > 0} {
  set_input_delay -max 0 -clock clk $async_inputs
  set_input_delay -min 0 -clock clk $async_inputs
  set_false_path -from $async_inputs
}

# Resets reach every register on one unbuffered net until placement buffers them,
# so only data pins are timed before it. The floorplan hook lifts this exception.
if {[llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}
