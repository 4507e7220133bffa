[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL cup_pkg.sv cup_reg_pkg.sv cup_regs_frame.sv fv_regs_frame.sv --top fv_regs_frame
prep -top fv_regs_frame

[files]
src/cup_pkg.sv
src/cup_reg_pkg.sv
src/cup_regs_frame.sv
src/fv_regs_frame.sv
