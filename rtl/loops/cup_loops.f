rtl/loops/cup_loops_snr.sv
rtl/loops/cup_loops_gear.sv
rtl/loops/cup_loops_lock.sv
rtl/loops/cup_loops_offset.sv
rtl/loops/cup_loops.sv
