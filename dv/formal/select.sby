[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL select/cup_pkg.sv cup_select.sv fv_select.sv --top fv_select
prep -top fv_select

[files]
src/select
src/cup_select.sv
src/fv_select.sv
