rtl/pkg/cup_pkg.sv
rtl/common/cup_sync.sv
rtl/common/cup_mul_split.sv
rtl/timebase/cup_timebase_pkg.sv
rtl/timebase/cup_timebase_mul.sv
rtl/timebase/cup_timebase_counter.sv
rtl/timebase/cup_timebase.sv
dv/timebase/tb_timebase.sv
