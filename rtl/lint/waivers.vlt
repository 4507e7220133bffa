`verilator_config
// Package constants are shared by all units and not all of them are used by every build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cup_pkg.sv"
// The rounded CORDIC outputs keep guard and sign-extension bits above the sample width, dropped on purpose
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/cup_sincos.sv" -match "*_round*"
// The generated CORDIC table records its amplitude for the unit note, not for the logic
lint_off -rule UNUSEDPARAM -file "*rtl/common/cup_cordic_pkg.sv" -match "*CORDIC_AMPLITUDE*"
// The status bank reports the saturated timing; the wrapped one is for the timing loop alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/cup_regs_stat.sv" -match "*'i_disc'*"
