[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL cup_pkg.sv cup_switch.sv fv_switch.sv --top fv_switch
prep -top fv_switch

[files]
src/cup_pkg.sv
src/cup_switch.sv
src/fv_switch.sv
