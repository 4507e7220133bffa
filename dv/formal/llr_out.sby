[tasks]
reduced small
reduced_cover small
full

[options]
timeout 900
reduced: mode bmc
reduced: depth 12
reduced_cover: mode cover
reduced_cover: depth 12
full: mode bmc
full: depth 12

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL cup_pkg.sv reduced/cup_llr_out_pkg.sv cup_ram_sp.sv cup_fifo.sv cup_llr_out_pack.sv cup_llr_out.sv fv_llr_out.sv --top fv_llr_out -G SHORT_BINS=3 -G LONG_BINS=4
full: read_slang -D FORMAL cup_pkg.sv cup_llr_out_pkg.sv fakeram7_2048x39.sv cup_ram_sp.sv cup_fifo.sv cup_llr_out_pack.sv cup_llr_out.sv fv_llr_out.sv --top fv_llr_out
prep -top fv_llr_out

[files]
src/cup_pkg.sv
src/cup_llr_out_pkg.sv
src/reduced
src/fakeram7_2048x39.sv
src/cup_ram_sp.sv
src/cup_fifo.sv
src/cup_llr_out_pack.sv
src/cup_llr_out.sv
src/fv_llr_out.sv
