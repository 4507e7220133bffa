`verilator_config
// Coverage exclusions, each with its reason. Lines are those of the default arm.

// Full case over an 8-bit index, every value listed
coverage_off -file "*rtl/eq/cup_eq_llr_table.sv" -lines 1038-1041
// Full case over a 7-bit index, every value listed
coverage_off -file "*rtl/eq/cup_eq_recip_seed.sv" -lines 137
// Four states in a 2-bit state register, every state listed
coverage_off -file "*rtl/chest/cup_chest_pass.sv" -lines 92
coverage_off -file "*rtl/chest/cup_chest_pilot.sv" -lines 104
coverage_off -file "*rtl/regs/cup_regs_apb.sv" -lines 105
// The mode register is reset and loaded with listed modes only, so the
// three unused encodings never occur
coverage_off -file "*rtl/switch/cup_switch_mode.sv" -lines 79
// Named property declarations, which Verilator counts as lines that never
// run; the assertions that use them are checked in every test
coverage_off -file "*rtl/regs/cup_regs_apb.sv" -lines 156-183
