[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL small/cup_pkg.sv small/cup_reg_pkg.sv cup_regs_evq.sv fv_regs_evq.sv --top fv_regs_evq -G DEPTH=4
prep -top fv_regs_evq
memory_map

[files]
src/small
src/cup_regs_evq.sv
src/fv_regs_evq.sv
