# Timing constraints of cup_rx_top, times in picoseconds

create_clock -name clk -period 2500 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every synchronous port, with separate maximum and minimum delays
set sync_inputs [get_ports {i_rst_n i_rx_* i_llr_tready i_apb_*}]
set_input_delay -max 750 -clock clk $sync_inputs
set_input_delay -min 50 -clock clk $sync_inputs
set_output_delay -max 750 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# The PPS input is asynchronous and enters through the two-flop synchronizer
set_input_delay -max 0 -clock clk [get_ports i_pps]
set_input_delay -min 0 -clock clk [get_ports i_pps]
set_false_path -from [get_ports i_pps]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $sync_inputs
