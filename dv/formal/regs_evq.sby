[tasks]
prove small
cover small
full

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 12
full: mode bmc
full: depth 9

[engines]
prove: abc pdr
cover: smtbmc yices
full: abc bmc3

[script]
small: read_slang -D FORMAL small/cup_pkg.sv small/cup_reg_pkg.sv cup_regs_evq.sv fv_regs_evq.sv --top fv_regs_evq -G DEPTH=4 -G RANK_GROUP=4
full: read_slang -D FORMAL cup_pkg.sv cup_reg_pkg.sv cup_regs_evq.sv fv_regs_evq.sv --top fv_regs_evq -G RX_CHAINS=1
prep -top fv_regs_evq
memory_map

[files]
src/small
src/cup_pkg.sv
src/cup_reg_pkg.sv
src/cup_regs_evq.sv
src/fv_regs_evq.sv
