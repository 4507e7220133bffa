[tasks]
depth3
depth4

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL cup_fifo.sv fv_fifo.sv --top fv_fifo -G WIDTH=4 -G DEPTH=3
depth4: read_slang -D FORMAL cup_fifo.sv fv_fifo.sv --top fv_fifo -G WIDTH=4 -G DEPTH=4
prep -top fv_fifo

[files]
src/cup_fifo.sv
src/fv_fifo.sv
