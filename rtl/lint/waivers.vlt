`verilator_config
// Package constants are shared by all units and not all of them are used by every build
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cup_pkg.sv"
