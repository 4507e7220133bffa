rtl/timebase/cup_timebase_pkg.sv
rtl/timebase/cup_timebase_mul.sv
rtl/timebase/cup_timebase_counter.sv
rtl/timebase/cup_timebase.sv
