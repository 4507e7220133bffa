[tasks]
table lead
table_cover lead
table_full
table_first first
table_first_cover first
mode

[options]
timeout 900
table: mode bmc
table: depth 9
table_cover: mode cover
table_cover: depth 10
table_full: mode bmc
table_full: depth 9
table_first: mode bmc
table_first: depth 8
table_first_cover: mode cover
table_first_cover: depth 8
mode: mode prove

[engines]
table: abc bmc3
table_cover: smtbmc yices
table_full: abc bmc3
table_first: abc bmc3
table_first_cover: smtbmc yices
mode: abc pdr

[script]
lead: read_slang -D FORMAL lead/cup_pkg.sv cup_switch_due.sv cup_switch_arm.sv cup_switch_lane.sv cup_switch_mode.sv cup_switch.sv fv_switch.sv --top fv_switch
table_full: read_slang -D FORMAL cup_pkg.sv cup_switch_due.sv cup_switch_arm.sv cup_switch_lane.sv cup_switch_mode.sv cup_switch.sv fv_switch.sv --top fv_switch
first: read_slang -D FORMAL lead/cup_pkg.sv cup_switch_due.sv cup_switch_arm.sv cup_switch_lane.sv cup_switch_mode.sv cup_switch.sv fv_switch.sv --top fv_switch -G FIRST_CMD=1
mode: read_slang -D FORMAL cup_pkg.sv cup_switch_due.sv cup_switch_arm.sv cup_switch_lane.sv cup_switch_mode.sv cup_switch.sv fv_switch.sv --top fv_switch -G TABLE_CHECKS=0
prep -top fv_switch
memory_map

[files]
src/cup_pkg.sv
src/lead
src/cup_switch_due.sv
src/cup_switch_arm.sv
src/cup_switch_lane.sv
src/cup_switch_mode.sv
src/cup_switch.sv
src/fv_switch.sv
